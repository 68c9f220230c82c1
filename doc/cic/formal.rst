==========================================
dovetail-fir: CIC decimator, formal proofs
==========================================

.. contents::
   :local:
   :depth: 1

SymbiYosys proves the key control properties of two units of the CIC
decimator, without a bound: the stream control ``cic_frame`` (the
IDLE / CLEAR / RUN sequence, ``s_axis_tready``, admission, the channel and
decimation counters with FRAME_ERR, the snapshot strobe, the hold under a
stall) and the register map ``cic_regs``. The shared cells they are built on
have their own proofs in ``formal/common/`` ("dovetail common cells:
specification", section "Formal proofs"): the two-entry skid buffer (the
input buffer inside ``cic_frame``) and the AXI4-Lite slave's channel logic at
OUTSTANDING = 2, the value ``cic_regs`` instantiates. ``make formal`` runs
every task of ``formal/cic/*.sby`` (``formal/common/*.sby`` too unless
``BLOCK`` leaves the shared cells out) and fails unless every task ends PASS.

Method
======

Each unit has one harness, ``formal/cic/<unit>_formal.sv``, that instantiates
it with the block's six parameters, leaves its inputs free apart from the
assumptions below, and rebuilds what the unit's checker rebuilds: for
``cic_frame`` a reference of the input buffer (the s_axis handshakes in,
admissions out), a reference snapshot pipeline that moves on advance, and the
cycles since the last strobe; for ``cic_regs`` the map's rules written from
the register table (the byte merge, the range and lock checks, the W1C
clears, the read images). Every property is an immediate assertion in an
``always @(*)`` block, guarded by ``if``; ``$past`` is a registered copy
(``f_prev_*``), and a property over two cycles is checked only when reset was
released in both (the checkers use ``chk_was_live`` for the same guard).
Reset is assumed asserted in the first cycle and is free afterwards, so
resets in the middle of operation are explored too. The sources are read
with ``read_slang``; the harnesses read the unit's internal registers (the
sequence state, the counters, the buffer's head, the register port between
the slave and the map, the sticky bits) by hierarchical reference, the same
signals the checkers are bound to.

Engine: ``abc pdr`` (property-directed reachability, which finds its own
inductive invariant) for every proof; no lemma is needed. Times are wall
clock on one core, from ``build/formal/summary.txt``.

=========  ========================================================  ========  =========  ====
harness    parameter set (task)                                      engine    PDR        time
                                                                               frames
=========  ========================================================  ========  =========  ====
cic_frame  defaults: ORDER=5 RMAX=64 BIN=4 NCH=1 (defaults_pdr)      abc pdr   70         4 s
cic_frame  ORDER=2 RMAX=5 BIN=5 BOUT=8 NCH=3 (nch3_pdr)              abc pdr   12         1 s
cic_frame  ORDER=4 RMAX=32 BIN=12 BOUT=20 NCH=8 (nch8_pdr)           abc pdr   28         4 s
cic_frame  ORDER=1 RMAX=2 BIN=1 BOUT=2 NCH=8 (bin1_nch8_pdr)         abc pdr   18         2 s
cic_frame  as nch3_pdr (nch3_cover, depth 24)                        smtbmc    --         1 s
cic_regs   defaults: RMAX=64, BREG=34 (defaults_pdr)                 abc pdr   3          1 s
cic_regs   ORDER=3 RMAX=100 BIN=16 BOUT=16 (rmax100_pdr)             abc pdr   3          1 s
cic_regs   ORDER=1 RMAX=2 BIN=1 BOUT=2 (smallest_pdr)                abc pdr   3          1 s
cic_regs   ORDER=6 RMAX=4096 D=2 BIN=16 NCH=8 BOUT=32 (widest_pdr)   abc pdr   3          1 s
cic_regs   defaults (defaults_cover, depth 12)                       smtbmc    --         1 s
=========  ========================================================  ========  =========  ====

The block's ten tasks take 17 s; with the shared cells' eight, 25 s.

The sets: NCH = 3 is a channel count that is not a power of two (channel
index 3 representable), with early TLAST and the snapshot hold-off; NCH = 8
fills the channel field; the one-bit set has a one-stage snapshot pipeline,
R = 2 only and the -1/+1 mapping. For the register map, RMAX = 100 leaves
RATE values above RMAX representable in the field, the smallest set has RATE
legal only at 2 and SHIFT 0..2 in a 2-bit field, the widest set a 13-bit RATE
and SHIFT 0..93.

Each cover task must reach every ``c_*`` point of its harness, so that no
proof passes because its antecedents cannot happen: RUN with tready, a
framing error, an early TLAST, a snapshot strobe, a decimating frame held by
the hold-off, a start waiting for the drain, a stall with a sample waiting,
a full input buffer while enabled, a disable with samples left in the
buffer, and a second start (cic_frame); a RATE written, a RATE write while
enabled answered SLVERR on the bus, a SHIFT range error, SAT cleared, an
event winning over its clear, ENABLE set, and an unmapped read (cic_regs).

Assumptions
===========

Only what the other unit guarantees, and each of those is itself proved:

* cic_frame: ``regs_enable`` is the flop of ``regs_enable_nxt`` (the harness
  drives it so; ``cic_regs``' ``f_enable_follows_nxt``), and ``regs_rate``
  is in 2..RMAX (``cic_regs``' ``f_rate_legal``). Everything else is free: any
  s_axis traffic (no AXI4-Stream rule of the master side is assumed), any
  ``rnd_valid_r2`` and ``outbuf_ready``, any RATE at any time (the unit reads
  it only in the CLEAR cycle);
* cic_regs: none. The AXI4-Lite master, ``frm_enabled``, ``frm_frame_err``
  and ``rnd_sat`` are free.

The register map's proof assumes nothing of the stream control, so the two
do not lean on each other in a circle.

Properties and their checker assertions
=======================================

Each formal property ``f_x`` is the same condition as the concurrent
assertion ``a_x`` of the unit's checker, which every Verilator test runs.

cic_frame (``cic_frame_chk``)
-----------------------------

==============================  ================================================================
property                        meaning
==============================  ================================================================
f_state_legal                   the state is IDLE, CLEAR or RUN
f_enabled_is_run                ENABLED == RUN and ENABLE
f_seq_idle                      IDLE goes to CLEAR exactly with ENABLE and drained (buffer
                                empty, drain count 0), else stays
f_seq_clear                     CLEAR goes to RUN with ENABLE, else to IDLE
f_seq_run                       RUN stays with ENABLE, else goes to IDLE
f_clear_from_drained_idle       CLEAR only after a drained IDLE with ENABLE
f_clear_one_cycle               CLEAR lasts one cycle
f_clear_resets                  after CLEAR: channel, decimation count and hold-off at 0
f_rate_latch                    R-1 = RATE-1 latched at CLEAR, held otherwise
f_rate_latched_legal            latched R-1 in 1..RMAX-1
f_no_admit_in_clear             CLEAR with an empty buffer and no sample in flight
f_drain_range                   drain count <= 2*ORDER+NCH+4
f_drain_load, f_drain_step      drain count loaded by an admission, down by one per advancing
                                cycle to 0
f_idle_at_release               IDLE, tready low, counters 0, nothing valid at reset release
f_enable_nxt_contract           ENABLE == the last regs_enable_nxt (by construction here;
                                the check that matters is cic_regs' f_enable_follows_nxt)
f_ready_only_enabled            tready only with ENABLED and ENABLE
f_tready_is_room_and_enabled    tready == buffer in_ready AND ENABLED, in every cycle
f_tready_off                    after a cycle with regs_enable_nxt = 0: tready and ENABLED low
f_in_count_range                the buffer holds 0..2 samples
f_tready_not_full               no tready with two samples held
f_room                          buffer in_ready == fewer than two samples held
f_head_valid, f_head_data       head valid == a sample held; head == the oldest accepted
                                {TLAST, sample}
f_admit_with_advance            admission only with advance and a sample
f_admit_no_idle                 admission == sample, advance and not (decimating end and
                                hold-off running)
f_no_snap_under_holdoff         a decimating frame ends only with the hold-off at 0
f_holdoff_range                 hold-off <= NCH-1
f_chan_range                    channel counter < NCH
f_chan_steps, f_chan_restarts,  channel +1 within a frame; 0 after TLAST or channel NCH-1;
f_chan_holds                    unchanged without an admission (or CLEAR)
f_dec_range                     decimation count <= R-1
f_dec_steps, f_dec_wraps,       +1 at the end of a frame, 0 after a decimating frame's end,
f_dec_holds                     unchanged otherwise (or CLEAR)
f_frame_err_exact               FRAME_ERR pulses exactly after an admitted sample whose TLAST
                                differs from (channel == NCH-1); the checker's
                                a_frame_err_pulse is its one direction
f_admit_data                    after an admission: valid, its channel, its word
                                sign-extended (BIN = 1: -1 or +1)
f_no_admit_no_valid             an advancing cycle without admission leaves nothing valid
f_stall_holds                   after a cycle with advance low (and no CLEAR): counters,
                                hold-off, drain, the admitted sample and its channel held,
                                no FRAME_ERR
f_snap_aligned                  snapshot strobe == an admitted decimating end ORDER advancing
                                edges earlier, with advance
f_snap_with_advance             strobe only with advance
f_snap_spacing                  strobes at least NCH cycles apart
==============================  ================================================================

cic_regs (``cic_regs_chk``)
---------------------------

The channel properties (handshakes, one response per request, response
timing, the readies) are the common slave's, proved in ``formal/common/``.
These are the map's, on the register port of the slave inside the unit:

==============================  ================================================================
property                        meaning
==============================  ================================================================
f_wr_err                        write answer: SLVERR exactly for an unmapped offset, STATUS
                                with bit 0 written as 1, RATE while ENABLE = 1 or with a merged
                                value outside 2..RMAX, SHIFT with a merged value above BREG-1
f_rd_err, f_rd_data             read error exactly for unmapped offsets; read data the register
                                image (STATUS with ENABLED, SAT, FRAME_ERR), 0 otherwise
f_rate_legal, f_shift_legal     RATE in 2..RMAX, SHIFT in 0..BREG-1, always
f_reset_values                  reset values at release (ENABLE 0, RATE = RMAX, SHIFT = BREG-BOUT
                                or 0, sticky bits 0)
f_enable_nxt_decode             regs_enable_nxt = bit 0 of a CTRL write with byte 0 strobed in
                                its strobe cycle, else ENABLE
f_enable_follows_nxt            ENABLE takes regs_enable_nxt on every edge
f_enable_next                   ENABLE == the expected next value of the last cycle
f_rate_next, f_shift_next       RATE, SHIFT == the merged image of an accepted write to them,
                                else unchanged
f_sat_next, f_frame_err_next    sticky bit set by its event, cleared by an accepted STATUS write
                                of 1 (byte 0 strobed), the event winning over the clear
f_rate_only_disabled            RATE changes only after a cycle with ENABLE = 0 and an accepted
                                write
f_shift_only_by_write,          SHIFT, ENABLE change only with an accepted write
f_enable_only_by_write
f_refused_no_change             after a refused write: ENABLE, RATE, SHIFT unchanged, no sticky
                                bit cleared
f_sat_set_by_event,             SAT rises only after rnd_sat, falls only after an accepted
f_sat_cleared_by_write,         write without rnd_sat, and rnd_sat always sets it
f_sat_event_sticks
f_frame_err_set_by_event,       the same for FRAME_ERR and frm_frame_err
f_frame_err_cleared_by_write,
f_frame_err_event_sticks
==============================  ================================================================

Not proved
==========

* cic_frame at the widest sets (ORDER = 6, RMAX = 4096, D = 2, BIN = 16,
  NCH = 8 or NCH = 2): PDR did not close within 300 s and 400 s (at RMAX =
  4096 it walks the 12-bit decimation count frame by frame, past 360 frames
  after 75 s). The unit's control depends on RMAX only through the counter
  widths and on ORDER through the snapshot pipeline and the drain length,
  which the proved sets take from 1 to 5 stages and RATE fields of 2 to 7
  bits; the widest set runs with the checker in the top-level tests.
* That ``s_axis_tready`` comes from one flop is structural (an ``output reg``
  loaded only on the clock edge); the proof shows its value in every cycle.
  The unit test checks that no input moves it between edges.
* Liveness (a requested start is eventually taken, a waiting sample is
  eventually admitted): only safety is proved; the cover points show the
  states are reached, and ``f_admit_no_idle`` shows no sample waits while
  advance is high outside the hold-off.
* The datapath units (``cic_integrator``, ``cic_decim``, ``cic_comb``,
  ``cic_round``) and the top's end-to-end numbers: their checkers and the
  bit-true model comparisons in simulation ("dovetail-fir: CIC test plan").
