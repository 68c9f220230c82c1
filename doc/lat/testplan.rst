===================================
dovetail-fir: lattice FIR test plan
===================================

.. contents::
   :local:
   :depth: 1

Every test is self-checking and runs under ``pytest -q tests/lat``.
Simulations use Verilator with the bound checkers of ``rtl/lat/checkers/``
(and the shared cells' own) and ``--assert`` on, start from random register
values (``+verilator+rand+reset+2``), use fixed named seeds and carry a cycle
watchdog. Expected values come from the bit-true model
``tests/lat/model/lat_model.py`` and the control model
``tests/lat/model/lat_sched.py``, both written from the specification, or
from SciPy; never from the design.

Models and their tests
======================

``lat_model.py``
   The arithmetic of the specification's "Arithmetic" section in integers:
   rnd() of each product, the exact sum saturated to W bits, g_M computed and
   saturating like every other g, the output shift or half-up rounding and
   saturation to BOUT, the sticky SAT over all 2M + 1 saturation points; the
   register images (sign extension, partial strobes cut to BK bits, address
   decode); the float side (step-up recursion, float lattice, predicted error
   power).

``lat_sched.py``
   The control of "Wavefront schedule", "Equalization and full load", "Flow
   control" and "Commit and swap" cycle by cycle: both two-entry buffers, the
   admission rule, the issue rule of every engine, the waited flag and the
   equalizing register, advance, and the coefficient wave. Samples carry
   tags, so the model tells which sample issues which stage in which cycle.

``test_lat_model.py``
   Hand-computed corners (k = -1 times -2^(W-1), ties of rnd, every
   saturation of a stage, output shift, rounding and saturation, k = 0 gives
   y = x, M = 1 in closed form, k = -1 growth), the model against a second,
   sequence-wise integer implementation of the recursion on eight parameter
   sets, the register images, step-up against hand values and against
   step-down, the float lattice against ``scipy.signal.lfilter``, the error
   power against the prediction on ten parameter sets and three coefficient
   sets each (below), and a check that truncating the products instead of
   rounding them leaves the tolerance.

``test_lat_sched.py``
   The two worked schedules of the specification (M = 8, E = 1 and M = 5,
   E = 2) cycle by cycle: every issue, admission and push; every stage of
   every sample issues once, in order, two advancing cycles apart; latency
   2M + 5 for samples at least S cycles apart; one output every S cycles at
   full load; every wavefront phase reachable by an exhaustive search over
   all input patterns (sets small enough to search); the wave's load timing.

Float reference and its tolerance
=================================

The reference is ``scipy.signal.lfilter(a, 1, x)`` with a = the direct-form
taps that the step-up recursion makes from the quantized k (a_0 = 1,
a_m[i] = a_(m-1)[i] + k_m a_(m-1)[m-i]) on the unquantized input x. The
bit-true output, scaled by 2^-(BOUT-1), differs from it by the rounding
points alone; with q = 2^-(BIN-1), the LSB of the input and of the internal
word:

* input quantization (round to nearest): variance q^2/12, white, through
  A_M(z): q^2/12 times the sum of a_i^2;
* two product roundings per stage. rnd() drops D_m = BK - 1 - t_m bits, t_m
  the trailing zero bits of k_m (no error for k_m = 0 or -1). Half-up
  rounding of D uniform bits has mean q 2^-(D+1) and variance
  q^2/12 (1 - 2^-2D). The error of k_m g_(m-1)(n-1) enters f_m, that of
  k_m f_(m-1)(n) enters g_m; each reaches y through the float stages m+1..M
  (impulse responses h_f,m and h_g,m; g_M reaches nothing). While k_1 ..
  k_(m-1) are all zero, f_(m-1)(n) = x(n) and g_(m-1)(n-1) = x(n-m), so the
  two errors are one sequence m samples apart and count once, through
  h_g,m + z^-m h_f,m;
* the output rounding for BOUT < BIN: D = BIN - BOUT bits of LSB
  2^-(BOUT-1), at gain one.

The predicted error power is the sum of the variances times the energies of
their responses, plus the square of the sum of the means times the DC gains.
The measured figure is the mean square of the difference from sample M + 2
on. The check asks ``|10 log10(measured / predicted)| <= 1 dB``.

Why 1 dB: over 30 seeds per set and three coefficient sets, with 2,000
samples, the ratio's standard deviation is at most 0.28 dB (M = 32) and its
largest deviation 0.84 dB; with 4,000 samples (the model tests) at most
0.2 dB. Seeds are fixed, so each run is deterministic. Replacing rnd() by a
truncation moves the defaults' ratio above 1 dB (a model test checks it).

The figure holds only where the assumptions hold: no saturation and
rounding residues that are uniform. The input is uniform noise in [-A, A)
with A chosen from the float lattice's node peaks on the same input, so no
node comes within 20 % of the W-bit range and the output stays within 80 %
of full scale; A must span at least 64 input LSBs (the check fails
otherwise). Coefficient sets: random k (``|k| < 0.95``, none zero); the
minimum-phase half of ``scipy.signal.firwin(2M+1, 0.3)`` scaled to a_0 = 1,
stepped down to k; alternating k = +c, -c with (1 + c)^M = 16, c <= 0.7.

Elaboration tests
=================

``tests/lat/elab/test_illegal_params.py``: every rule of the specification's
table stops Verilator, slang, Yosys and Icarus with the missing module named
after it, both ends of every range; a set names only its own rule. M = 0 also
breaks E <= M, and the array rule cannot be broken alone (the ranges keep
M x W and M x BK at or below 1,024 bits): its set, M = 130 with W = 32,
also breaks the range of M, and Verilator and slang must name both. The
defaults, the largest set (M = E = 32, every width at its maximum), the
smallest, M = 7 E = 3 and M = 5 E = 4 (an engine that owns no stage) build
in all four tools.

``tests/lat/elab/test_spec_names.py``: every register and signal that the
specification's unit list and observation points name (``seq_advance``,
``seq_inbuf_pop``, ``bank_k_load``, ``eng_fq_s1`` ... ``out_valid_s4``,
``regs_shadow_k``; 34 names) exists under that name in the design that
Yosys elaborates and flattens at M = 5, E = 2. The top-level monitor and
the idle-toggle walk rely on them.

Unit tests
==========

One file per unit in ``tests/lat/unit/``, each built with the unit, the
common cells it instantiates, the generic checkers and the unit's bound
checker; each has a watchdog and an asynchronous reset in the middle of
its traffic. Each runs at one parameter set, chosen for what the top-level
sets do not exercise (BOUT < BIN, a ragged engine with no guard bits, three
engines), which keeps the suite within its CPU budget (below).

===========================  ======================================================  ==============================
file                         checks                                                  sets
===========================  ======================================================  ==============================
``test_lat_regs.py``         reset values; K field, sign extension, all 16 WSTRB     M=5 E=2 BK=12
                             patterns; SLVERR and data 0 on unmapped offsets;
                             STATUS write OKAY with BUSY and bit 1 ignored; COMMIT
                             without START or byte 0; the start pulse in the BVALID
                             cycle; lock (K, COMMIT) while BUSY, STATUS still
                             writable; BUSY from the start pulse alone (read on the
                             BVALID edge); SAT visible to a read one cycle after a
                             pulse of each source; W1C needs byte 0 and bit 2; a
                             pulse in the clearing write's strobe cycle wins; reset
                             clears shadow and SAT. Hand-driven AXI4-Lite, exact
                             edges.
``test_lat_coeff_bank.py``   wave timing (K[1] at the first advancing cycle from     M=5 E=2
                             t+2, K[m] two advancing cycles apart), busy, the load
                             enables, the per-engine read of k by stage index,
                             under random advance; reset mid-wave
``test_lat_seq.py``          every cycle: admission, advance, valid and stage of     M=7 E=3 (three engines,
                             each engine's issue, issue and add enables, output      the last with one stage)
                             enable and waited flag, the admission register; closed
                             loop with models of both buffers and lat_out, random
                             gaps and m_axis stalls
``test_lat_engine.py``       operand select, state read-then-write, both rounded     the last (ragged) engine of
                             products, saturating adds, the saturation pulse,        M=5 E=2 with BIN=12 BK=10
                             holds; issue pattern from the control model, random     GUARD=0
                             operands with full-scale corners
``test_lat_out.py``          shift or rounding and saturation to BOUT, the SAT       BIN=16 BOUT=12 GUARD=2
                             pulse, the equalizing register, push valid and sign-
                             extended data, holds without advance
===========================  ======================================================  ==============================

Top-level tests
===============

``tests/lat/top/test_top.py`` (library ``tests/lat/top/lat_tb.py``) drives
``lat_top`` with cocotbext-axi: an AXI4-Lite master, an AXI4-Stream source
whose pad bits above BIN carry random junk, and a sink. A monitor records
every handshake with its edge number, the BVALID edge of every write, and
the observation points of the specification (``u_seq.seq_advance``,
``u_seq.seq_inbuf_pop`` with the input buffer's valid, ``seq_valid_s0``,
``seq_stage_s0``, ``u_coeff_bank.bank_busy``, ``bank_k_load``). The
scoreboard compares every m_axis beat bit for bit with the model (sign
extension included) with the sets that were active, checks that input and
output counts agree, and compares STATUS.SAT with the model's sticky flag.
Each test resets asynchronously at its start and at least once in
operation; the reset routine checks that the outputs go idle at once and
that the ready outputs rise on the third edge after ``aresetn`` rises.

Parameter sets (``test_top_sim[<name>]``), one build each:

==========  ==============================================  ============================
name        parameters                                      why
==========  ==============================================  ============================
defaults    M=8 BIN=16 BK=16 GUARD=3 BOUT=16 E=1            S = 8, one engine
e_eq_m      M=8, E=8, other defaults                        S = 1, one stage per engine
ragged      M=5, E=2, other defaults                        S = 3, last engine R = 2
m1          M=1, E=1, other defaults                        one stage, one a cycle
wide        M=32 BIN=24 BK=24 GUARD=8 BOUT=32 E=4           widest words, output shifted
                                                            up by 8, four engines
==========  ==============================================  ============================

=================================  =============================================================
test                               checks
=================================  =============================================================
test_program_and_stream            reset values; k = 0 gives y = x at the output alignment;
                                   program, read back sign-extended, commit; random gaps and
                                   backpressure; reset mid-stream; a second set
test_throughput_latency            full load: every two outputs span exactly 2S cycles (one
                                   output every S cycles, delivered in pairs as the
                                   specification states); samples exactly S apart: outputs
                                   exactly S apart; samples S or more apart: every latency
                                   2M + 5 edges
test_stall_every_phase             directed sweep (m_axis held, three samples back to back,
                                   a fourth after 0, 1, 2 ... cycles) and random long stalls
                                   until every wavefront phase has stalled; a stall with an
                                   issue due at a stage the engine does not own fails; reset
                                   with the engines frozen
test_reset_while_streaming         reset mid-stream three times: outputs idle, nothing stale
                                   comes out, STATUS, K and SAT at reset values, fresh state
test_commit_while_streaming        set B committed while set A streams, the COMMIT delayed over
                                   the rounds to land at different wavefront phases: one wave
                                   (K[1..M] one at a time, two advancing cycles apart); one
                                   switch index s with c_w - 2 <= s <= c_r from port events
                                   (c_r counted to the AR handshake, at or before the
                                   specification's read-strobe edge: never a wider window);
                                   s equal to the samples admitted before the swap edge
test_commit_while_m_axis_stalled   commit with the engines frozen: no load, BUSY held, K and
                                   COMMIT writes SLVERR, STATUS writes OKAY, shadow unchanged;
                                   clean switch after the release; without stalls K[M] loads
                                   2M edges after BVALID and every STATUS read shows BUSY
                                   exactly before it; reset while a wave waits
test_register_errors               SLVERR with data 0 on unmapped offsets (0x008 .. 0x0FF,
                                   0x100 + 4M and above); STATUS write OKAY, BUSY and bit 1
                                   ignored; COMMIT reads 0; K unused bits and partial WSTRB;
                                   COMMIT without byte 0 or START starts nothing
test_sat_sticky_w1c                SAT stays 0 without saturation; set by saturation; kept by
                                   writes without bit 2 or byte 0; cleared by W1C; set again by
                                   a saturation after a clear mid-stream; cleared by reset
test_k_minus_one_full_scale        k = -1 on every stage: matched-sign full-scale input (the
                                   largest growth: stage saturation where the growth exceeds
                                   the guard bits, output saturation), a full-scale negative
                                   step, alternating and random full scale; bit-exact, SAT as
                                   modelled
test_random_k_sets                 four random sets with 0 %, 30 %, 60 %, 100 % of the
                                   coefficients at -1, 1 - LSB, 0, +-1 LSB, one after another
test_axil_channel_order            hand-driven AXI4-Lite: AW before W, W before AW, together;
                                   B and R held until READY; WSTRB = 0 and 0101; address bits
                                   1:0 ignored; the lock with WSTRB = 0; reset with a B pending
test_zero_toggles_idle             every signal of the design (hierarchy walk, checkers and
                                   clocks excluded) sampled for 120 idle cycles: zero toggles;
                                   the counter must see the named datapath registers move
                                   while streaming, and the walk must find every register the
                                   specification's unit list names
test_float_reference               the minimum-phase lowpass set (the random and alternating
                                   sets run in the model tests), 2,000 samples at full load:
                                   outputs bit-exact, SAT = 0, error power within 1 dB of the
                                   prediction
test_cover_summary                 every required cover point of the set was hit
=================================  =============================================================

Cover points
============

Counted by the monitor; ``test_cover_summary`` fails if a required one is
zero.

* ``stall eE jJ (stage m)``: a cycle with ``seq_advance`` low and engine E
  due to issue its local stage J (global stage m = E*S + J + 1). Required
  for every engine and every stage it owns: all of them are reachable. A
  stall cycle holds a final result that cannot be pushed. Let its sample be
  admitted in advancing cycle A; it is pushed from out_y_s3 in cycle
  A + 2M + 2 if it waited, from out_y_s4 in A + 2M + 3 if it did not. A
  sample admitted in cycle A' is due at stage m' in cycle A' + 2m' - 1. With
  a waited sample at the push, A' = A + 2M + 3 - 2m' lies an odd distance
  after A, so it shares no parity with it, and the admission rule only asks
  it to be 2S after the sample of its own parity ahead of it: every m' from
  1 to M is reached by when that sample arrives. For S = 1 no sample waits;
  then A' = A + 2M + 4 - 2m' is an even distance of at least 2 = 2S, again
  for every m'. The exhaustive search of ``test_lat_sched.py`` confirms it
  for the defaults, M = 5 E = 2, M = 1, M = 3 and M = 4 E = 2, and the
  directed sweep reaches every phase of all five top-level sets in the
  control model. A stall showing an issue at a stage the engine does not own
  (the hold slots of a ragged engine) is unreachable and fails the test.
* ``ragged engine stalled``: a stall with the ragged last engine due to
  issue (ragged only).
* ``swap while m_axis stalled``: a wave that waited through a frozen cycle
  with m_axis stalled; ``swap while streaming``: a wave during which samples
  were admitted.
* ``reset while streaming``: a reset with samples in flight or queued.
* ``sat set``, ``sat cleared``: the sticky bit set by a saturating stream and
  cleared by a write-one-to-clear.

Measurements
============

================================  ==========================================  ==========================
measurement                       target                                      test
================================  ==========================================  ==========================
cycles per output                 S at full load (2S per pair); S exactly at  test_throughput_latency
                                  input spacing S
latency                           2M + 5 edges, samples S or more apart       test_throughput_latency
idle toggles                      zero over 120 cycles                        test_zero_toggles_idle
error power                       within 1 dB of the prediction               test_float_reference
================================  ==========================================  ==========================

Each top-level simulation writes its cover counts and measurements to
``top_results.json`` in its build folder.

Coverage
========

``make coverage BLOCK=lat`` reads the line and branch points that Verilator
recorded in every simulation of ``make test`` under ``tests/lat`` (unit and
top-level sets), keeps those of ``rtl/lat/*.v``, merges each source line over
instances, parameter sets and tests, and fails below 90 % of the lines or of
the branches, when a pytest case of ``tests/lat`` did not pass, or when
``test_cover_summary`` did not run and pass in every top-level simulation.
Verilator counts statement blocks and branches of procedural code; continuous
assignments and generate alternatives are not measured (``lat_top`` has no
point of its own).

Measured: 45/45 lines and 60/60 branches (100 %) over ``lat_coeff_bank``,
``lat_engine``, ``lat_out``, ``lat_regs`` and ``lat_seq``, from the existing
unit and top-level tests with no test added; the unit tests alone reach every
point. ``tests/lat/coverage/exclusions.txt`` holds no exclusion.

Run time
========

Measured on a shared 8-core machine, each file from an empty build folder
with four pytest workers (CPU seconds, user plus system):

==========================================  ===========  ========================
file                                        CPU seconds  builds
==========================================  ===========  ========================
``tests/lat/model/test_lat_model.py``       20           none
``tests/lat/model/test_lat_sched.py``       9            none
``tests/lat/elab/test_illegal_params.py``   14           lint-only and elaboration
``tests/lat/elab/test_spec_names.py``       4            one Yosys run
``tests/lat/unit/test_lat_regs.py``         49           one Verilator build
``tests/lat/unit/test_lat_coeff_bank.py``   47           one
``tests/lat/unit/test_lat_seq.py``          44           one
``tests/lat/unit/test_lat_engine.py``       44           one
``tests/lat/unit/test_lat_out.py``          41           one
``tests/lat/top/test_top.py``               414          five
total                                       687
==========================================  ===========  ========================

About three quarters of it is Verilator builds (some 40 s per unit and 70 s
per top-level set); the simulations take seconds each.

Not tested, and why
===================

* Writes to a read-only register: the map has none. STATUS is read and
  write-one-to-clear, and a write to its read-only BUSY bit is ignored
  (tested); COMMIT is write-only and reads 0 (tested).
* Out-of-range field values: no field of the map has a range check.
* Evenly spaced outputs at full load: the specification delivers the outputs
  in pairs (at the defaults two outputs 2 cycles apart, then 14 cycles to
  the next pair); the rate is checked over pairs, and the even spacing at
  input spacing S.
* A saturation of g_M alone at the top level: g_M feeds nothing, so only
  SAT shows it; the engine unit test checks the pulse of every stage's g
  saturation (the last engine's last stage included) and the register unit
  test the OR of the pulses.
* Coverage, formal proofs, mutants and gate-level simulation are separate
  targets and not part of this suite.
