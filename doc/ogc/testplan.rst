=============================================
ogc: offset and gain correction, test plan
=============================================

.. contents::
   :local:
   :depth: 1

Every test is self-checking and runs under ``pytest -q tests/ogc``.
Simulations use Verilator with the bound checkers of ``rtl/ogc/checkers/``
(and those of the common cells they instantiate) and ``--assert`` on, start
from random register values (``+verilator+rand+reset+2``), use fixed named
seeds and carry a cycle watchdog. Expected values come from the bit-true
model ``tests/ogc/model/ogc_model.py``, written from the specification, or
from an independent reference (numpy), never from the design.

Model tests
===========

``tests/ogc/model/test_ogc_model.py`` checks the model against references
that do not share its code:

==========================================  ===========================================================
test                                        checks
==========================================  ===========================================================
test_correction_against_float               the correction against (x - OFFSET) * GAIN in double
                                            precision at eight parameter sets (SH > 0, SH = 0, SH < 0,
                                            the smallest and the widest set): error in (-1/2, 1/2] LSB
                                            (zero where SH <= 0), saturation exactly where the
                                            reference leaves the output range
test_rounding_ties_go_up                    products exactly half an output LSB above an integer round
                                            toward plus infinity (-1.5 to -1, 1.5 to 2)
test_worked_numbers                         every row of the specification's worked-numbers table and
                                            the derived-value table (defaults, NCH=8 BIN=24 BGAIN=24
                                            BOUT=32)
test_bypass_is_the_contract_pass_through    BYPASS (OFFSET 0, GAIN UNITY through the datapath) equals
                                            the contract's pass-through (shift left, or round half up
                                            and saturate), exhaustively for BIN <= 12
test_gain_extremes_full_scale               gain -2 and the largest gain below 2 at both full scales
test_frame_counter_table                    the framing table: early TLAST, missing TLAST held at
                                            NCH-1, restart, NCH = 1
test_cal_mean_exact                         the calibration mean against numpy's exact integer floor
                                            division, 2^0 .. 2^16 samples, at the extremes; the
                                            specification's pre-shifted BIN+16-bit accumulator never
                                            wraps and gives the same value
test_reg_model_rules                        field widths, sign extension, partial strobes, the lock,
                                            CAL_LOG2 range, CAL_START refusal, W1C by byte
test_illegal_sets                           the range rules and the array rule of the specification
==========================================  ===========================================================

Tolerance of the float reference
--------------------------------

The only rounding point of the correction is the alignment step: d = x -
OFFSET and p = d * GAIN are exact integers (BIN+2 and BIN+2+BGAIN bits, at
most 50 bits at the widest set, so also exact in a double), and SH fraction
bits are dropped once, by adding half an output LSB and shifting. The error
of y against the exact value (x - OFFSET) * GAIN / UNITY * 2^(BOUT-BIN) is
therefore in (-1/2, 1/2] output LSB when SH > 0, and zero when SH <= 0 (the
shift is exact). Where the exact value lies outside the output range, y is
the rail. The top-level float check also requires a mean error below 0.1
LSB over its stream (round half up has a bias of 2^-(SH+1) LSB, negligible
for SH >= 8).

Elaboration tests
=================

``tests/ogc/elab/test_illegal_params.py``: NCH 0 and 9, BIN 1 and 25, BGAIN 3
and 25, BOUT 1 and 33 stop Verilator, slang, Yosys and Icarus with the
missing module of that rule and no other range rule; the array rule, which
no set inside the ranges reaches, is reached with NCH = 103, BIN = 24
(4,120 bits), which breaks the NCH range as well: Verilator, slang and
Icarus name the array module, Yosys stops at the first missing module and
may name only the NCH one. The defaults, NCH=8 BIN=24 BGAIN=24 BOUT=32 and
NCH=1 BIN=2 BGAIN=4 BOUT=2 build in all four tools.

Unit tests
==========

One file per unit in ``tests/ogc/unit/``, checked every cycle against a
cycle model of the specification's unit description, a reset in operation in
every file. Units whose behaviour does not change shape with the parameters
run at the widest set only (the defaults run at the top level); ogc_frame
and ogc_datapath run two sets because NCH = 1 and SH <= 0 take other paths.

=========================  =====================================================  ====================
file                       checks                                                 sets
=========================  =====================================================  ====================
test_ogc_regs.py           the register map through the common AXI4-Lite slave    NCH=8 BIN=24
                           (AxiLiteMaster): reset values, fields, sign            BGAIN=24 BOUT=32
                           extension, every byte strobe, unmapped and read-only
                           errors, the lock while bank_busy, CAL_LOG2 range,
                           CAL_START refused while cal_busy (CTRL unchanged),
                           W1C by byte, CAL_DONE cleared by CAL_START, an event
                           in the cycle of the clearing write wins (hand-driven
                           bus); regs_commit and regs_cal_start one-cycle
                           strobes in the cycle the write executes, the shadow
                           and regs_bypass changing only then; random traffic
                           against the model
test_ogc_coeff_bank.py     BUSY from the edge after regs_commit until the swap;   NCH=8 BIN=24
                           a boundary in the commit cycle does not swap; the      BGAIN=24 BOUT=32
                           swap at the first boundary after; bank_swap; BYPASS
                           loaded on every boundary edge only; the active pair
                           of frm_chan in the same cycle; random commits
test_ogc_frame.py          frm_admit, frm_chan, frm_last, frm_err_set,            defaults, NCH=1
                           frm_swap_ok and frm_open against the framing table
                           and the boundary equation, stalls, random beats
test_ogc_datapath.py       each sample with its own random OFFSET, GAIN and       NCH=8 BIN=24
                           BYPASS (every extreme combination, rounding ties) at   BGAIN=24 BOUT=32;
                           full rate; random admissions and output-buffer         NCH=2 BIN=8
                           stalls: dp_advance, dp_valid_s3, dp_res_s3 sign-       BGAIN=4 BOUT=32
                           extended, dp_last_s3, dp_sat_set, nothing lost or      (SH = -22: the
                           duplicated                                             left shift)
test_ogc_cal.py            IDLE/ARMED/RUN, ARMED waiting for a boundary (frame    NCH=8 BIN=24
                           held open), counts per channel, extra samples of a     BGAIN=24 BOUT=32
                           missing TLAST ignored, cal_done_set in the cycle
                           ending at edge a+2 and CAL_RESULT loading there,
                           2^0 .. 2^6 samples, full-scale sums, random runs
=========================  =====================================================  ====================

dp_sat_set is taken as high in the one cycle whose edge loads the clamped
result into _s3 ("one cycle, at the edge that loads _s3"), so that SAT[c]
is set at that edge.

Top-level tests
===============

``tests/ogc/top/test_top.py`` (library ``tests/ogc/top/ogc_tb.py``) drives
``ogc_top`` with cocotbext-axi: an AXI4-Lite master, an AXI4-Stream source
whose pad bits above BIN carry random junk, and a sink. A monitor records
every handshake of the five AXI4-Lite channels and both streams with its
edge number, the edge each write executes (BVALID rises), and the
observation points ``u_coeff_bank.bank_swap``, ``bank_busy``,
``u_datapath.dp_advance`` and ``u_cal.cal_state``. The scoreboard compares
every m_axis beat with the model (value, sign extension to MW bits,
m_axis_tlast) under the configuration segments the test set, and checks
input and output counts, so a dropped or duplicated sample fails. Every test
resets asynchronously; the reset routine checks that the outputs go idle at
once and that the ready outputs rise on the third edge after ``aresetn``.

Parameter sets (``test_top_sim[<name>]``):

===============  ================================  =========================================
name             parameters                        why
===============  ================================  =========================================
defaults         NCH=4 BIN=16 BGAIN=18 BOUT=16     SH = 16
nch1             NCH=1, other defaults             TLAST on every sample; 2^16 calibration
bout_above_bin   NCH=4 BIN=12 BGAIN=18 BOUT=20     BOUT > BIN (SH = 8), pad bits on both
                                                   buses (12 in 16, 20 in 24)
bout_below_bin   NCH=4 BIN=16 BGAIN=18 BOUT=10     BOUT < BIN (SH = 22), BYPASS saturates
nch8_wide        NCH=8 BIN=24 BGAIN=24 BOUT=32     every width at its maximum
===============  ================================  =========================================

==================================  ==========================================================  =======
test                                checks                                                      sets
==================================  ==========================================================  =======
test_program_and_stream             reset values of every register; program, commit, read       all
                                    back sign-extended; random gaps and backpressure; SAT
                                    bits as the model's clamps; reset mid-stream
test_throughput_latency             one sample per cycle in and out at full load; m_axis        all
                                    handshake 5 edges after s_axis (tvalid 4 after) for every
                                    sample, with and without source gaps; m_axis held: 7
                                    samples taken, then s_axis_tready low
test_reset_while_streaming          reset mid-stream (corrected and BYPASS): nothing stale      all
                                    comes out, registers and active set at reset values
test_commit_while_streaming         set B committed while set A streams, NCH (at least 3)       all
                                    rounds with the COMMIT delayed 0.. cycles: one switch
                                    index s, a frame start (no frame split), inside the
                                    window below; exactly one swap per commit; BYPASS set
                                    while streaming switches at a frame start as well
test_commit_while_m_axis_stalled    commit with the pipeline frozen inside a frame: BUSY        all
                                    stays 1 and no swap until m_axis is released, then a
                                    clean switch; frozen at a frame boundary (NCH <= 5): the
                                    swap happens at once while m_axis is still stalled;
                                    reset with the commit pending
test_gain_offset_extremes           per-channel pairs of gain -2, the largest gain below 2,     all
                                    UNITY, -UNITY and OFFSET at both extremes, with full-scale
                                    inputs of both signs; SAT[c] as the model's clamps
test_bypass                         BYPASS at a boundary: the width change only, SAT when       all
                                    rounding overflows (BOUT < BIN), the active set kept and
                                    used again; BYPASS written with m_axis held inside a
                                    frame switches at a frame start
test_framing_errors                 early TLAST (channel 1, channel 0), missing TLAST (held     all
                                    at NCH-1), channel restart; outputs per the counter's
                                    channel (distinct gains), m_axis_tlast, FRAME_ERR sticky,
                                    W1C only by bit 2 with byte 0; reset inside a broken frame
test_sat_w1c                        SAT[c] only for the channels that clamp, cleared one bit    all
                                    at a time by byte-1 W1C, not by 0 or byte 0
test_calibration                    2^0, 2^3 started idle, 2^2 and 2^4 started while            all
                                    streaming with random flow; CAL_DONE cleared by CAL_START,
                                    set at the end, W1C; CAL_START while running: SLVERR,
                                    CTRL unchanged; CAL_LOG2 17 and 31 refused, nothing
                                    starts; CAL_RESULT sign-extended and kept; outputs
                                    bit-exact and one sample per cycle during calibration;
                                    reset while calibrating
test_calibration_long               2^16 samples of full-scale-heavy input: exact mean,         nch1
                                    stream undisturbed at one sample per cycle
test_error_responses                SLVERR and data 0 on every gap of the map, CAL_RESULT       all
                                    writes, OFFSET/GAIN/COMMIT while BUSY (CTRL and STATUS
                                    writes still OKAY); STATUS writes OKAY; COMMIT reads 0;
                                    OFFSET and GAIN byte by byte; CTRL range and strobes;
                                    COMMIT without byte 0 or START; reset while BUSY
test_axil_channel_order             hand-driven AXI4-Lite: AW before W, W before AW, together,  all
                                    gaps; B and R held; WSTRB = 0 (OKAY, nothing changes, no
                                    commit); address bits 1:0 ignored; reset with B pending
test_zero_toggles_idle              every signal of the design (hierarchy walk, checkers and    all
                                    clocks excluded) over 200 idle cycles: zero toggles, also
                                    with a calibration left running; the walk finds and sees
                                    move dp_diff_s1, dp_gain_s1, dp_prod_s2, dp_res_s3,
                                    cal_x_s1, cal_acc_s2 while streaming
test_float_reference                a two-tone stream against numpy in double precision:        all
                                    error within the bound above, rails exact, mean error
                                    below 0.1 LSB
test_cover_summary                  every required cover point of the set was hit               all
==================================  ==========================================================  =======

Swap window
-----------

For a COMMIT write that executes at edge E (BVALID rises), the first sample
processed with the new set is s. The samples admitted up to E use the old
set and at most two accepted samples wait in the input buffer, so s >=
accepted(E) - 2; the STATUS read that first sees BUSY = 0 was answered after
the swap, so s <= accepted(R), R its R handshake edge. The observed swap
edge W (bank_swap) tightens both: accepted(W) - 2 <= s <= accepted(W). s must
also be a frame start of the framing model. For BYPASS, with no BUSY to
read, the window is [accepted(E) - 2, accepted(E) + NCH]. A calibration's
first counted sample is a frame start in [accepted(E) - 2, accepted(run)],
run the edge cal_state enters RUN; CAL_RESULT must equal the exact mean of
2^k samples per channel from one such start.

Cover points
============

Counted by the monitor and the tests; ``test_cover_summary`` fails if a
required one is zero.

==========================================  ==============================================
cover point                                 required
==========================================  ==============================================
reset while streaming                       all sets
reset while calibrating                     all sets
gain -2 at full scale, gain below 2 at      all sets
full scale, offset at minimum, offset at
maximum
frame error missing tlast, cal 2^0, cal     all sets
start refused
frame error early tlast                     NCH > 1
commit pending while m_axis stalled         NCH > 1 (a stall can hold a frame open)
swap after a stall with the commit pending  NCH > 1
locked while busy                           NCH > 1
swap while m_axis stalled                   NCH <= 5 (a whole frame fits the five
                                            pipeline places behind the input buffer)
cal 2^16                                    NCH = 1
bypass saturation                           BOUT < BIN
==========================================  ==============================================

Unit tests count their own cover points (ARMED waiting, extra samples
ignored, stalls with _s3 full, admission while _s3 leaves, bypass, clamps,
early and missing TLAST, idle inside an open frame, commit waiting, BYPASS
change) and fail if one is zero.

Coverage
========

``make coverage BLOCK=ogc`` reads the line and branch points that Verilator
recorded in every simulation of ``make test`` under ``tests/ogc`` (unit and
top-level sets), keeps those of ``rtl/ogc/*.v``, merges each source line over
instances, parameter sets and tests, and fails below 90 % of the lines or of
the branches, when a pytest case of ``tests/ogc`` did not pass, or when
``test_cover_summary`` did not run and pass in every top-level simulation.
Verilator counts statement blocks and branches of procedural code; continuous
assignments and generate alternatives are not measured (``ogc_top`` has no
point of its own).

Measured: 46/46 lines and 80/80 branches (100 %) over ``ogc_cal``,
``ogc_coeff_bank``, ``ogc_datapath``, ``ogc_frame`` and ``ogc_regs``, from the
existing unit and top-level tests with no test added.
The unit sets reach every point of their own builds; the sign extension of
``dp_res_s3`` (``g_sign_ext``, BOUT not a multiple of 8) is built only at the
top-level sets bout_above_bin and bout_below_bin, which reach it.
``tests/ogc/coverage/exclusions.txt`` holds no exclusion.

Run time
========

Measured with fresh builds, four pytest workers, on a shared machine under
load (CPU seconds, user + system): model 6, elaboration 12, unit tests 331
(7 builds), top level 351 (5 builds; the NCH = 1 simulation, with the
2^16-sample calibration, 63 s of it): about 11.7 CPU-minutes in all. Each
Verilator build costs about 45 s of CPU there; the builds are most of it.

Not tested, and why
===================

* The 4,096-bit array rule inside the ranges: no legal set reaches it (the
  largest array is 320 bits); it is checked only together with an
  out-of-range NCH.
* 2^16-sample calibration at NCH > 1: 2^16 x NCH cycles per run; the
  accumulator width is the same per channel and is exercised at NCH = 1.
* An event in the same cycle as a clearing write is checked at the unit
  level (ogc_regs) only; at the top level the cycle cannot be aimed at from
  the ports.
* A stream whose TLAST never comes keeping BUSY set forever: covered in
  bounded form (BUSY held while no frame boundary comes in the ogc_coeff_bank
  unit test, and while a stall holds a frame open at the top level); an
  unbounded run is not simulated.
