=========================================================
dovetail-fir: polyphase half-band decimator, test plan
=========================================================

.. contents::
   :local:
   :depth: 1

Every test is self-checking and runs under ``make test`` (``pytest -q
tests/hbd``). Simulations use Verilator through the shared runner
``tests/lib/dspsim.py`` with the bound checkers of ``rtl/hbd/checkers/`` and
of the shared cells in ``rtl/common/checkers/`` and ``--assert`` on, start
from random register values, use fixed named seeds (one constant per test,
mixed with the parameter set's name) and carry a cycle watchdog. Expected
values come from the bit-true model ``tests/hbd/model/hbd_model.py``, written
from the specification, or from numpy and scipy; never from the design.

Model tests
===========

``tests/hbd/model/test_hbd_model.py`` holds the model to independent
references:

* the derived values of the specification's table (K, P, R, T, latency,
  cycles per output, the widths) at several sets, the adder-tree stage count
  for 1 to 64 addends, the array sizes of the largest sets;
* every elaboration rule and the module it names, the legal range ends;
* the accumulator against an exact full-rate convolution with the NT
  integer taps kept at even n (numpy object integers) at seven sets from
  NT = 7 to the widest; the swap keeping the history, the phase kept across
  chunks of any length, reset clearing history and bank;
* hand-computed corners: y(0) = C_0 x(0) rounded, the centre as the odd
  sample delayed by K, the even impulse response, the specification's worked
  numbers, round half up and the one-bit-wider rounding add, saturation at
  the DC edges;
* the commit check: the bound unreachable at the defaults, the largest
  accepted sum and one LSB more at BACC = BIN + BCOEFF + 1, the worst-case
  accumulator of an accepted set fitting in BACC bits and a rejected set
  that could overflow;
* full-scale alternating input: the fs/2 null of a half-band design, and
  saturation with loud taps;
* the lane schedule serving every tap once, the even-buffer addresses of the
  specification's formulas, the tree grouping;
* the register model: reset values, accesses, the verdict setting and
  clearing REJECTED;
* the SQNR of the model on three remez half-band designs against the
  expression below (``tests/hbd/model/hbd_sqnr.py``, which the top-level SQNR
  test uses too).

Elaboration tests
=================

``tests/hbd/elab/test_illegal_params.py``: each illegal set (both ends of
every range, NT not 4K-1, BACC one below BIN + BCOEFF + 1 at the defaults
and at the widest formats, BOUT over BACC, L over K, and NT = 3 with L = 3,
which breaks two rules) stops Verilator, slang, Yosys and Icarus with the
missing module of its rule. The legal corners build in all four: the
defaults, NT = 7 with L = 1 and 2, the widest set (NT = 127, L = 16, BIN =
BCOEFF = 24, BACC = 56, BOUT = 32), NT = 127 with L = 1, L = K, NT = 19 with
L = 2, BACC at its minimum, and the narrowest formats.

Unit tests
==========

One file per hbd unit in ``tests/hbd/unit/`` (shared bench routines in
``tests/hbd/common/hbdunit.py``), each with its unit's bound checker, a
cycle watchdog and a reset in operation:

========================  ====================  ==============================================
file                      sets                  checks
========================  ====================  ==============================================
test_hbd_stream_ctl.py    defaults;             cycle model of the sequencer: admission one
                          NT=19 L=2 BIN=12      edge after the handshake, passes a+1..a+P with
                                                lane masks and read addresses, centre enables
                                                with pass 0, sum valid at a+P+3; full load
                                                (one even admission every max(2, P) cycles);
                                                phase across bursts of every length, gaps and
                                                stalls; a stall at each pass index; Qout token
                                                on swap edges; idle quiet; random profiles
test_hbd_regs.py          defaults              register map against a model, edge by edge:
                                                reset values, full and partial strobes, sign
                                                extension, QOUT range, unmapped offsets,
                                                WSTRB = 0, W before AW; lock while BUSY; SAT
                                                set only by a saturated result moving on,
                                                sticky, W1C with byte 0 only, a saturation on
                                                the clearing edge wins; commit pulse timing;
                                                random traffic
test_hbd_sample_buf.py    NT=19 L=2             both arrays reset to zero without an edge,
                                                written only on their enables; 2L reads and
                                                the centre from the registered addresses;
                                                driven as the sequencer drives it, every read
                                                the sample the formulas name
test_hbd_lane.py          defaults              pre-add, product and accumulator against a
                                                cycle model; first and later passes; the BACC
                                                limits; every register holds with its enable
                                                low
test_hbd_final_add.py     NT=23 L=6 BOUT=20     centre registers on their pass-0 enables, the
                                                centre shift, tree over L+1 addends (T = 2),
                                                rounding ties, saturation edges, Qout 0 and
                                                BACC-1, SAT flag; result T + 1 advancing
                                                edges after the sum; holds under stalls
========================  ====================  ==============================================

The shared cells ``dsp_commit_check``, ``dsp_final_add`` and ``dsp_coeff_bank``
have their own unit tests in ``tests/common/``, each at a half-band-like
configuration among others.

Top-level tests
===============

``tests/hbd/top/test_top.py`` (library ``tests/hbd/top/hbd_tb.py``, built on the
testbench routines every block shares, ``tests/lib/dsptb.py``) drives
``hbd_top`` with cocotbext-axi: an AXI4-Lite master (or a hand-driven bus for
channel orders and strobes with holes), an AXI4-Stream source whose pad bits
above BIN carry random junk, and a sink.

Monitor. Every handshake of the five AXI4-Lite channels and both streams is
recorded with its edge number (a write executes on the edge at which BVALID
rises; BRESP must hold until the B handshake), together with the
specification's observation points: ``ctl_advance``, ``ctl_phase``,
``ctl_valid_s1``, ``ctl_pass_idx_s1``, ``ctl_even_wr_en``, ``ctl_odd_wr_en`` and
``cc_swap``. On every edge it checks that an admission happens only with
advance high and a sample in the input buffer (accepted and not yet
admitted), even admissions only with phase 0 and odd ones only with phase 1,
that ``ctl_phase`` equals the parity of the admissions so far, that a swap
comes only with advance high, and that an issued pass index is below P.

Scoreboard. Each reset epoch is replayed through the model with every swap
placed at its output index; every m_axis beat is compared bit for bit (the
sign extension to MW included), the output count must be ceil(inputs/2) (no
output without its even sample, none dropped or duplicated) and the sink's
count must equal the monitor's. A commit with the stream idle swaps at the
next output. For a commit while streaming the switch index s must satisfy
three things at once: the outputs match the old set before s and the new set
from s on; s lies in the port-event window
ceil(c_w/2) - 1 <= s <= ceil(c_r/2) (c_w: samples accepted up to the edge at
which BVALID rises for the COMMIT write; c_r: samples accepted before the AR
handshake of the first STATUS read with BUSY = 0 after it, which is the
specification's read-strobe edge when no other read is in flight and earlier
otherwise, so this window is never wider than the specification's); and s
equals ceil(A/2), A the admissions before the swap edge. STATUS.SAT is predicted
from the model's saturation flags since the last clear, read with the stream
idle.

Every test resets at its start and at least once mid-operation; the reset
routine checks that every output goes idle at once, that the ready outputs
stay low for the two edges of the reset synchroniser and rise on the third,
and that nothing stale comes out after.

Random tap sets scale K random values so that the full filter's L1 gain
sum abs(h_i) lies in 0.6 .. 1.6 (within 90 % of the commit bound), so that
outputs are mostly in range and some saturate.

Parameter sets (``test_top_sim[<name>]``), every test at every set:

========  ====================================  ==  ==  ==  ==  ======  =======  ==========
name      parameters                            K   P   R   T   cycles  latency  bound
                                                                per     (edges)  reachable
                                                                output
========  ====================================  ==  ==  ==  ==  ======  =======  ==========
defaults  NT=23 BIN=16 BCOEFF=18 BACC=40        6   2   3   1   2       9        no
          BOUT=16 L=3
nt19_l2   NT=19 L=2, default widths             5   3   1   1   3       10       no
l1        NT=23 L=1, default widths             6   6   1   1   6       13       no
p1        NT=23 L=6, default widths             6   1   6   2   2       9        no
tight     NT=27 BIN=20 BCOEFF=24 BACC=45        7   2   3   2   2       10       yes
          BOUT=30 L=4
========  ====================================  ==  ==  ==  ==  ======  =======  ==========

Why these: the defaults; K not a multiple of L with one lane busy in the
ragged pass (nt19_l2); one lane, where the stall cannot reach pass 5 (l1);
one pass, an idle issue stage on odd edges and two tree stages (p1);
BACC = BIN + BCOEFF + 1, where the commit bound can be reached, with pad
bits on both streams (BIN 20 in 24, BOUT 30 in 32), a ragged pass (R = 3 of
L = 4) and T = 2 (tight). Qout reset is 17 at the first four and 13 at
tight.

================================ ==========  ======================================================
test                             seed        checks
================================ ==========  ======================================================
test_program_and_stream          0x4BD0001   reset value of every register; program, read back
                                             (sign-extended), commit, STATUS; stream 150 and 151
                                             samples with random gaps and backpressure (the odd
                                             count gives no output for its last sample), random
                                             Qout 0..BACC-1 in the second round; reset mid-stream
test_throughput_latency          0x4BD0002   full load: every output max(2, P) cycles after the
                                             last, every even sample max(2, P) cycles after the
                                             previous one; for P <= 2 one input sample every
                                             cycle and the latency P + 6 + T for every output;
                                             reset mid-stream; with even samples spaced max(2, P)
                                             cycles or more (the closest spacing first) the
                                             latency is P + 6 + T edges from the even sample's
                                             s_axis handshake for every output
test_stall_every_pass            0x4BD0003   a delay sweep with m_axis held (six samples fill the
                                             output buffer and the round stage, six more follow
                                             after the delay) until the issue stage has frozen at
                                             every reachable pass index 0..min(P-1, 3+T); random
                                             long m_axis stalls and source gaps; no stall at a
                                             pass the specification excludes; reset while frozen
test_phase_across_stalls_gaps    0x4BD0004   1, then 2, 4, 6 more samples, each followed by a gap
                                             of 5 to 30 cycles with an odd count admitted (an
                                             idle cycle with an odd sample due); with m_axis
                                             held, 5 or 6 samples so that the engine freezes
                                             after an odd count, then more samples, release;
                                             random flows with long bursts; bit-exact throughout
test_reset_while_streaming       0x4BD0005   two resets mid-stream: outputs idle, nothing stale
                                             for latency + 20 cycles, registers at reset, history
                                             and phase zero after (a fresh model matches)
test_commit_while_streaming      0x4BD0006   three rounds, set B (taps and Qout) committed 0, 1
                                             and 2 cycles later while set A streams (random flow,
                                             then full load): the switch index checked as above;
                                             two swaps per epoch
test_commit_while_m_axis_stalled 0x4BD0007   commit with a full, frozen pipeline: BUSY read back
                                             K + 8 times, no swap and advance low until m_axis
                                             moves, then a switch inside the window; reset while
                                             frozen
test_commit_bound                0x4BD0008   tight: all-positive taps at the largest accepted sum
                                             (S = 2^(BACC-BIN) - 2) accepted and one LSB more
                                             (S = 2^(BACC-BIN)) rejected; streams of
                                             -2^(BIN-1) and 2^(BIN-1)-1 reach
                                             acc = -S * 2^(BIN-1) bit-exact; after the rejection
                                             REJECTED = 1, the shadow reads the rejected set, the
                                             active set keeps streaming, writes to bits 0 and 1
                                             change nothing; the next good commit reads BUSY and
                                             REJECTED together, then clears REJECTED; after a
                                             reset a rejected commit leaves the zero bank. Other
                                             sets: the largest set (every tap -2^(BCOEFF-1)) is
                                             accepted and streams the full-scale extremes
test_full_scale_alternating      0x4BD0009   -2^(BIN-1), 2^(BIN-1)-1, ... into a remez half-band
                                             design: bit-exact, within half an LSB of the exact
                                             lfilter-then-decimate result, SAT stays 0; into loud
                                             taps (all -M, M the largest the bound allows) in both
                                             phase orders: saturation high and low, SAT set,
                                             sticky through a quiet stream, kept by SAT writes
                                             without byte 0 (strobes 0x2, 0x4, 0x8, 0xE) and by a
                                             write without bit 2, cleared by the W1C write with
                                             byte 0, not set again by a quiet stream; reset
                                             mid-saturation clears it
test_error_responses             0x4BD000A   SLVERR and read data 0 at unmapped offsets (0x00C,
                                             0x010, 0x100, 0x3FC, 0x400+4K, the same with address
                                             bits 1:0 set, 0x480, 0x800, 0xFFC); COMMIT reads 0;
                                             STATUS bits 0 and 1 ignore writes (OKAY); QOUT every
                                             field value BACC .. 2^QW-1 SLVERR and unchanged, bits
                                             above the field ignored; COEFF unused bits ignored,
                                             read sign-extended; contiguous partial strobes on
                                             COEFF and QOUT (merged field range checked); COMMIT
                                             without byte 0 or START does nothing; locked while
                                             BUSY (m_axis held): a COEFF write queued right
                                             behind the COMMIT, COEFF, QOUT and COMMIT with full
                                             and partial strobes all SLVERR, STATUS writes OKAY,
                                             unmapped still SLVERR, reads OKAY, shadow unchanged;
                                             then a clean switch; reset while BUSY. Every response
                                             and read against the register model
test_axil_channel_order          0x4BD000B   hand-driven AXI4-Lite: AW before W, W before AW,
                                             together, with gaps; B and R held until READY with
                                             stable payload; strobes with holes (0x5, 0xA, 0x9)
                                             and WSTRB = 0 on COEFF and QOUT; COMMIT with
                                             WSTRB = 0 or without byte 0; unmapped and QOUT = BACC
                                             SLVERR in every order, also with WSTRB = 0; address
                                             bits 1:0 ignored; reset with a B response waiting
test_ragged_lanes_held           0x4BD000C   every pass followed through fetch, multiply and
                                             accumulate from the observation points (three stage
                                             moves per output, counted exactly): on the edges that
                                             move the last pass into a stage, lanes R..L-1 do not
                                             change lane_x_s2, lane_c_s2, lane_prod_s3 or
                                             lane_acc_s4, while working lanes do; random flow,
                                             long stalls, full load; bit-exact
test_zero_toggles_idle           0x4BD000D   every signal of the design (hierarchy walk, checkers
                                             and clocks excluded; the walk must find the even
                                             buffer, the odd line, lane_x_s2, lane_c_s2,
                                             lane_prod_s3, lane_acc_s4 and the three centre
                                             registers, and see each of them change while
                                             streaming) for 200 idle cycles after a drained
                                             stream: zero toggles, twice, with a reset between
test_sqnr_remez                  0x4BD000E   three remez half-band designs (two built half-band,
                                             one plain remez forced half-band), 2,400 samples each
                                             at full load: bit-exact, no saturation, every output
                                             within the deterministic bound of the float
                                             reference, SQNR within 1 dB of the prediction; reset
                                             mid-stream before the second design
test_cover_summary               none        every required cover point of the set was hit;
                                             counts and measurements written to
                                             top_results.json in the build folder
================================ ==========  ======================================================

SQNR
====

Reference: ``scipy.signal.lfilter`` with the quantized full tap set as floats
(h_2k = h_(NT-1-2k) = C_k / 2^(BCOEFF-1), the centre exactly 1/2, the other
odd taps 0) on the unquantized input x, kept at samples 0, 2, 4, ... The
design's output is y * q_out with q_out = 2^(Qout - (BIN+BCOEFF-2)), the
weight of one output LSB in [-1, 1) units (2^-(BOUT-1) at the Qout reset
value). Coefficient quantization is in both paths and the pre-adds, products
and sums are exact (the commit check keeps them inside BACC bits), so the
error e(m) has two sources:

* input quantization: x is rounded to BIN bits, an error uniform in
  [-q_in/2, q_in/2], q_in = 2^-(BIN-1), variance q_in^2/12, white; the
  filter takes it to the output with gain S = sum h_i^2 = 2 sum (C_k/2^(BCOEFF-1))^2 + 1/4;
  keeping every other output does not change the variance of each kept one;
* the output rounding, which drops D = Qout accumulator bits: uniform over
  2^D points of (-q_out/2, q_out/2], variance q_out^2/12 (1 - 2^-2D), mean
  q_out 2^-(D+1) (round half up).

This is the expression of "Behavioral IP Specification and Integration
Framework for High-Level Design Reuse", section 4.3, per output sample, with
the document's Bacc - Bout replaced by the bits this block actually drops::

   SQNR = sigma_x^2 S / (sigma_e^2 S + (q_out^2 / 12) (1 - 2^(-2D))),
   sigma_e^2 = q_in^2 / 12.

The input is uniform white noise in [-0.5, 0.5) from a fixed seed (sigma_x^2
measured on it), so the peak output, at most 0.5 sum abs(h_i), stays below
full scale; the test fails if the model sees a saturation. The first K
outputs are skipped.

Tolerance. The measured SQNR must lie within 1 dB of the prediction, about
four standard deviations of the estimate:

* bias: the squared mean of the rounding error over its variance is about
  3 * 2^-2D, below 10^-7 at D = 13 and 17; neglected, as the document does;
* spread: with N = 1,200 - K outputs the error power is a mean of N squares
  of a sum of a uniform and a near-Gaussian term, relative standard
  deviation between sqrt(0.8/N) and sqrt(2/N), 2.6 % to 4.1 %, 0.11 to
  0.18 dB; the signal power mean(y_ref^2) against sigma_x^2 S spreads by
  about sqrt(2/N) more, partly cancelled since sigma_x^2 is measured on the
  same input; together about 0.25 dB;
* assumptions: the input and output rounding errors are uniform and
  independent of the signal and of each other, which a busy random input
  with 2^BIN levels and D of 13 or more meets.

Independently of the statistics every output must satisfy abs(e(m)) <=
sum abs(h_i) * q_in/2 + q_out/2.

At the four sets with BIN = BOUT = 16 the two noise terms are of the same
size (q_in = q_out = 2^-15) and the prediction is about 85.3 dB; at tight
(q_in = 2^-19, q_out = 2^-29) input quantization dominates and the test shows
that the datapath adds no noise of its own (about 114.3 dB).

Cover points
============

Counted by the monitor from the ports and the observation points, or by the
test that creates the situation; ``test_cover_summary`` fails if a required
one is zero in its set.

================================  =================================================================
cover point                       hit when
================================  =================================================================
stall at pass p                   ctl_advance low, ctl_valid_s1 high and ctl_pass_idx_s1 = p, for
                                  every p in 0..min(P-1, 3+T)
ragged pass stalled               stall at pass P-1 with R < L (when P-1 is reachable)
ragged lanes held                 the lane-hold watch ran with R < L and saw no held lane change
stall with an odd sample due      ctl_advance low with ctl_phase 1
stall with an even sample due     ctl_advance low with ctl_phase 0
gap with an odd sample due        ctl_advance high, ctl_phase 1, the input buffer empty, no
                                  admission
odd count before a gap            the phase test's gap after an odd number of admissions
odd count before a stall          the engine frozen after an odd number of admissions
swap with an even sample waiting  the swap edge also admits an even sample (it uses the new set)
swap with no sample waiting       a swap with the input buffer empty
swap while streaming              a swap with samples in the input buffer or in the pipeline
swap while m_axis stalled         a swap after m_axis stalled with advance low, the commit open
reset while streaming             aresetn falls with samples in flight or queued
output saturation high, low       a checked output clamped to 2^(BOUT-1)-1, to -2^(BOUT-1)
SAT cleared                       SAT cleared by its W1C write and checked
accept at bound                   the largest accepted sum accepted (tight)
reject at bound+1                 one LSB more rejected (tight)
largest set accepted              every tap -2^(BCOEFF-1) accepted (sets where the bound cannot
                                  be reached)
================================  =================================================================

``swap with an odd sample admitted`` (the swap edge admits an odd sample,
possible when P = 1) is counted and reported, not required.

Measurements
============

``test_cover_summary`` writes, per set, ``top_results.json`` with the cover
counts and: the cycles between outputs at full load, the input gaps at full
rate (P <= 2), the latencies measured, the stall cycles per pass index, the
commit windows (c_w, c_r, the switch index and the range the outputs allow),
the S values at the bound, the alternating-input peak and error, the
lane-hold counts, the number of signals walked and the idle toggles, and
the measured and predicted SQNR with the largest error against its bound.

Coverage
========

``make coverage BLOCK=hbd`` reads the coverage data that ``make test`` left
(it runs no simulation and fails when the data are older than a source) and
merges, per source file, every point of ``rtl/hbd/*.v`` from every hbd
simulation: the six unit builds and the five top-level sets. Verilator counts
the statement blocks and ``case`` items of procedural code (line points) and
both outcomes of every ``if`` and of every ``?:``, in continuous assignments
too (branch points); generate alternatives that a set does not elaborate are
not points.
``hbd_top.v`` has no procedural code and no point. The check fails below 90 %
of the line or of the branch points, on an exclusion without a reason
(``tests/hbd/coverage/exclusions.txt``), when an hbd pytest case did not
pass, or unless ``test_cover_summary`` ran and passed with every required
cover point hit in each top-level set.

=======================  ===========  =============
file                     line points  branch points
=======================  ===========  =============
hbd_final_add.v          3/3          6/6
hbd_lane.v               3/3          8/8
hbd_regs.v               11/11        8/8
hbd_sample_buf.v         6/6          10/10
hbd_stream_ctl.v         28/28        56/56
total                    51/51        88/88
=======================  ===========  =============

No point is excluded. Three of the branch points are reached only while the
design evaluates from its random power-up state, before the first reset
edge: the zero outcome of the guarded even-buffer reads (``?:`` on the a and b
read addresses) and of the guarded centre read in ``hbd_sample_buf.v``, which
elaborate only where 2K or K is not a power of two. After reset the stream
control never presents an even address at or above 2K or an odd pointer at or
above K (the bound checker of the sample buffer asserts both on every edge),
so no stimulus reaches them; they are defensive guards. The exclusion rule
cannot take them out, because the top-level simulations hit them at power-up.
Counted as not hit, the branch figure is 85/88 (96.6 %).

Not tested, and why
===================

* The widest set (NT = 127, L = 16, BIN = BCOEFF = 24, BACC = 56, BOUT = 32)
  is not simulated at the top level: the suite's time budget holds five
  sets. It is linted, elaborated (the elaboration tests' legal corners) and
  held to the exact convolution in the model tests; tight carries the wide
  features that sets apart from the defaults (T = 2, pad bits on both
  streams, a ragged pass, the bound).
* REJECTED = 1 and the bound + 1 rejection exist only where the bound can be
  reached, which among the top-level sets is tight; at the others every
  representable set is accepted, and the largest one is streamed instead.
* A stall at a pass index above 3+T cannot happen by the specification's
  advance equation; at l1 (P = 6, T = 1) the tests check that pass 5 never
  stalls.
* A saturation on the same edge as a SAT-clearing write, BUSY read in the
  cycle right after the COMMIT write executes, and the exact cycle counts of
  the commit walk are single-edge timings that the ports do not steer; they
  are checked in the unit tests of hbd_regs and of the shared commit check.
  At the top level the switch index is bounded by the port-event window and
  tied to the admissions before the swap edge.
* Qout = 0 and Qout = BACC-1 are checked in the final adder's unit test; the
  top level uses the reset value and random values.
* The specification has no state-array rule (every array is under the limit
  over the whole range), so there is none to test.
* Coverage (section "Coverage" above) and the formal proofs ("dovetail-fir:
  polyphase half-band decimator, formal proofs") are separate targets of the block's
  sign-off; gate-level and mutant runs are not yet set up for the block.
