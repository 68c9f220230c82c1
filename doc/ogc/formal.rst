=======================================================
dovetail-fir: offset and gain correction, formal proofs
=======================================================

.. contents::
   :local:
   :depth: 1

SymbiYosys proves the key control properties of three units of the offset
and gain correction block, without a bound: the frame control
(``ogc_frame``), the register map (``ogc_regs``) and the control of the
offset calibration (``ogc_cal``). The shared cells the block is built on
have their own proofs in ``formal/common/`` ("dovetail common cells:
specification", section "Formal proofs"): the two-entry skid buffer and the
AXI4-Lite slave's channel logic at OUTSTANDING = 2, the value the block
uses. ``make formal`` runs every task of every ``formal/common/*.sby`` and
``formal/ogc/*.sby`` and fails unless every task ends PASS: a failed,
undecided (UNKNOWN), erroring or timed-out proof, or an unreached cover
point, fails the target. The block's 17 tasks take about 30 s on one core.

Method
======

Each unit has one harness, ``formal/ogc/<unit>_formal.sv``, that
instantiates it, leaves its inputs free apart from the assumptions below,
and states the specification's rules over the unit's ports and the
registers its checker is bound to (read by hierarchical reference). Every
property is an immediate assertion in an ``always @(*)`` block, guarded by
``if``; ``$past`` is a registered copy (``f_prev_*``), and a property over
two cycles is checked only when reset was released in both, as the
checkers' ``disable iff`` does. Reset is assumed asserted in the first cycle
and is free afterwards, so resets in the middle of operation are explored
too. The sources are read with ``read_slang``.

The register map is stated as the specification's next-state function:
for every register (shadow OFFSET and GAIN with the byte merge, CTRL,
CAL_DONE, FRAME_ERR, SAT) the harness computes, from the register and the
write of the cycle, the value it must hold after the edge, with the write's
acceptance taken from an independent decode of the byte offsets. That one
rule per register covers the lock, "SLVERR changes nothing", WSTRB = 0 and
"the event wins over its clear"; each of those is also asserted on its own.

Engines: ``abc pdr`` (property-directed reachability, which finds its own
inductive invariant) for the frame control and the register map;
``smtbmc yices`` k-induction for the calibration control, made inductive at
depth 2 by two of its own properties used as lemmas (every count at most
the target while a calibration runs; the target is 2^(16 - shift) with the
shift at most 16), and for the register map at the widest set, where it is
inductive at depth 2 and PDR takes six times longer.

===============  ===============================================  ===========  ==========
harness          parameter set (task)                             engine       time
===============  ===============================================  ===========  ==========
ogc_frame        defaults, NCH=4 (nch4_pdr)                       abc pdr      1 s
ogc_frame        NCH=3 (nch3_pdr)                                 abc pdr      1 s
ogc_frame        NCH=1 (nch1_pdr)                                 abc pdr      < 1 s
ogc_frame        NCH=8 (nch8_pdr)                                 abc pdr      1 s
ogc_regs         defaults, NCH=4 BIN=16 BGAIN=18 (defaults_pdr)   abc pdr      7 s
ogc_regs         NCH=1 (nch1_pdr)                                 abc pdr      1 s
ogc_regs         NCH=3 BIN=8 BGAIN=9 BOUT=8 (nch3_pdr)            abc pdr      3 s
ogc_regs         NCH=8 BIN=24 BGAIN=24 BOUT=32 (widest_kind)      k-induction  3 s
ogc_cal          defaults, NCH=4 BIN=16 (defaults_kind)           k-induction  < 1 s
ogc_cal          NCH=1 (nch1_kind)                                k-induction  1 s
ogc_cal          NCH=3 BIN=4 (nch3_kind)                          k-induction  1 s
ogc_cal          NCH=8 BIN=24 (widest_kind)                       k-induction  1 s
===============  ===============================================  ===========  ==========

NCH = 3 leaves a counter code (3) that must never be reached and, in the
register map, OFFSET and GAIN fields one bit into their second byte; NCH = 1
has the counter always at 0 and every channel index from 1 up unmapped. The
calibration sets cover every CAL_LOG2 from 0 to 16 (up to 2^16 samples per
channel).

One cover task per harness (``ogc_frame`` at NCH = 3 and at NCH = 1,
``ogc_regs`` at the defaults and at NCH = 3, ``ogc_cal`` at NCH = 3;
smtbmc, bounded, 1 to 2 s each) must reach every ``c_*`` cover point of the
harness, so that no proof passes because its antecedents cannot happen:
every row of the framing table (an early TLAST only with NCH > 1), both
kinds of boundary, a stalled head and a frame left open while idle; a
commit, a locked shadow write answered SLVERR on the bus, a refused
CAL_START and a refused CAL_LOG2, a partial GAIN write, a framing error
beating its clearing write, a SAT bit cleared, a CAL_START with the stored
CAL_LOG2, a CAL_RESULT read; a calibration waiting for its boundary, a
sample beyond its channel's count ignored, a posting (also after two
samples per channel) and a second calibration started after one.

Assumptions
===========

Only what another unit guarantees, and each of those is itself proved:

* frame control: none (any head, TLAST and advance);
* register map: none. The AXI4-Lite master, ``bank_busy``, ``cal_busy``
  and every event input (``cal_done_set``, ``frm_err_set``, ``dp_sat_set``,
  ``cal_result``) are free; the harness reads the register port between the
  common slave and the map by hierarchical reference;
* calibration control: CAL_START only while no calibration runs and with
  CAL_LOG2 at most 16 (the register map's ``f_cal_start_not_running``,
  proved with ``cal_busy`` free, and ``a_cal_start_not_running`` of
  ``ogc_regs_chk`` and ``a_no_start_while_busy``, ``a_log2_range`` of
  ``ogc_cal_chk`` in simulation); the channel tag below NCH (the frame
  control's ``f_chan_range``).

The two proofs the calibration leans on assume nothing, so no proof leans on
another in a circle.

Properties and their checker assertions
=======================================

Each formal property ``f_x`` is the same condition as the concurrent
assertion ``a_x`` in the unit's checker, which every Verilator test runs.

ogc_frame (``ogc_frame_chk``)
-----------------------------

=========================  ============================================================
formal / checker           property
=========================  ============================================================
f_chan_range               channel counter below NCH
f_admit                    admit == head valid and advance
f_last                     last-channel flag == counter at NCH-1
f_frame_err                FRAME_ERR event == admitted beat with TLAST != last channel
f_swap_ok                  boundary == admit ? TLAST : no frame open
f_open_is_off_chan0        NCH > 1: a frame is open exactly off channel 0
f_first_beat_not_boundary  the edge admitting a frame's first beat without TLAST is not
                           a boundary
f_restart_after_tlast      after a TLAST beat: channel 0, no frame open
f_step                     after a beat without TLAST below NCH-1: counter + 1
f_hold_missing_tlast       after a beat without TLAST on NCH-1: NCH-1, frame open
f_hold_idle                counter and open flag hold without an admission
f_stall_holds              counter and open flag hold while advance is low
f_boundary_closes          after a boundary edge: channel 0, no frame open
f_idle_at_release          channel 0, no frame open when reset releases
=========================  ============================================================

ogc_regs (``ogc_regs_chk``)
---------------------------

The channel properties (handshakes, one response per request, the response
timing, the readies) are the common slave's, proved in ``formal/common/``.
These are the map's, on the register port of the slave inside the unit:

==========================  ============================================================
formal / checker            property
==========================  ============================================================
f_wr_err                    write SLVERR exactly for unmapped offsets, CAL_RESULT,
                            OFFSET/GAIN/COMMIT while BUSY, CAL_START while a
                            calibration runs, a merged CAL_LOG2 above 16
f_rd_err                    read SLVERR exactly for unmapped offsets
f_rd_err_data_zero          a refused read answers 0
f_rd_status, f_rd_ctrl      STATUS and CTRL read their bits
f_rd_commit_zero            COMMIT reads 0
f_rd_offset, f_rd_gain      OFFSET[c], GAIN[c] read the sign-extended shadow field
f_rd_cal                    CAL_RESULT[c] reads the sign-extended result
f_shadow_offset_next,       shadow after the edge == old sign-extended image with the
f_shadow_gain_next          strobed bytes of an accepted write replaced, cut to the field
f_ctrl_next                 BYPASS and CAL_LOG2 likewise, from the CTRL image
f_cal_done_next,            sticky bit after the edge == event or (bit and no write of
f_frame_err_next,           one in its byte; CAL_DONE also no accepted CAL_START)
f_sat_next
f_refused_keeps             after a SLVERR write or WSTRB = 0: shadow and CTRL
                            unchanged, sticky bits only take the cycle's events
f_slverr_no_strobe          a refused write raises no commit or CAL_START strobe
f_shadow_only_by_write      shadow unchanged without an accepted OFFSET/GAIN write
f_shadow_locked_while_busy  shadow unchanged after a cycle with BUSY
f_commit_strobe             commit strobe == accepted COMMIT write, byte 0, START set
f_commit_not_busy           no commit strobe while BUSY
f_commit_pulse              the commit strobe is one cycle long
f_cal_start_strobe          CAL_START strobe == accepted CTRL write, byte 0, bit 1 set
f_cal_start_not_running     CAL_START: no calibration running, CAL_LOG2 the merged
                            field, at most 16
f_cal_log2_range            stored CAL_LOG2 at most 16
f_ctrl_only_by_write        CTRL unchanged without an accepted CTRL write
f_frame_err_set, _clear,    FRAME_ERR: set by its event, falls only by a write of one,
_rise                       rises only by its event
f_cal_done_set, _clear,     CAL_DONE likewise, also cleared by an accepted CAL_START
_rise
f_sat_set, _keep, _clear    SAT[c] likewise, per bit
f_idle_at_release           reset values (OFFSET 0, GAIN UNITY, CTRL 0, sticky bits 0),
                            no strobe when reset releases
==========================  ============================================================

ogc_cal control (``ogc_cal_chk``)
---------------------------------

=======================  ===============================  ====================================
formal                   checker                          property
=======================  ===============================  ====================================
f_state_legal            a_state_legal                    state IDLE, ARMED or RUN
f_busy                   a_busy                           busy == state != IDLE
f_start                  a_start                          CAL_START in IDLE arms with target
                                                          2^CAL_LOG2, shift 16-CAL_LOG2
f_idle_holds             a_idle_holds                     IDLE left only by CAL_START
f_armed_to_run           a_armed_to_run                   ARMED to RUN exactly at a boundary
f_run_holds              a_run_holds                      RUN left only by the posting
f_post_to_idle           a_post_to_idle                   IDLE after the posting
f_take                   a_take                           a sample is taken == RUN, admitted,
                                                          its channel's count below target
f_take_only_running      a_take_only_running              no sample taken outside a run
f_count_next             a_count_next                     counts cleared by CAL_START, + 1
                                                          for the taken channel, else held
f_count_max              g_chan[c].a_count_max            running: every count <= target
f_target_pow2            a_target_pow2                    running: target == 2^(16-shift),
                                                          shift <= 16
f_valid_s1               a_valid_s1                       stage 1 valid == last edge's take
f_post_exact             a_post_exact                     posting == RUN, every count
                                                          complete, nothing left to add
f_post_complete          g_chan[c].a_post_complete        posting only with every count
                                                          complete
f_acc_only_counted       a_acc_only_counted               accumulators load only with a
                                                          counted sample
f_result_only_posted     a_result_only_posted             CAL_RESULT changes only at a posting
f_idle_at_release        a_idle_at_release                IDLE, nothing to add at release
=======================  ===============================  ====================================

Not proved, and why
===================

* The posted mean (``a_post_mean`` of ``ogc_cal_chk``: CAL_RESULT[c] ==
  floor(sum / 2^CAL_LOG2)) and the checker's own count of the samples
  taken (``a_count_matches``, which ``f_count_next`` restates): the mean is
  arithmetic over up to 2^16 samples of up to 24 bits and has no small
  inductive form; the checker asserts it in every simulation and the unit
  and top-level tests compare it with the model.
* ``ogc_coeff_bank`` (the swap only at a boundary while pending) and
  ``ogc_datapath`` (the arithmetic and the stall), and how the units compose
  (a swap never inside a frame, the latency): their checkers and
  ``ogc_top_chk`` assert them in simulation.
* The register map's AXI4-Lite channel rules are not restated: they are the
  common slave's, proved in ``formal/common/`` at OUTSTANDING = 2.
