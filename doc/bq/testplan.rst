=============================================
dovetail-fir: biquad IIR cascade, test plan
=============================================

.. contents::
   :local:
   :depth: 1

Every test is self-checking and runs under ``make test`` (``pytest -q
tests/bq``). Simulations use Verilator through the shared runner
``tests/lib/dspsim.py`` with the bound checkers of ``rtl/bq/checkers/`` and
``--assert`` on, start from random register values, use fixed named seeds
(one constant per test, mixed with the parameter set's name) and carry a
cycle watchdog. Expected values come from the bit-true model
``tests/bq/model/bq_model.py``, written from the specification, or from
numpy and scipy; never from the design.

Model tests
===========

``tests/bq/model/test_bq_model.py`` holds the model to independent references:

* the specification's derived-value table (defaults and NSEC = 3, L = 2),
  frame 5*ceil(S/L) and the section ownership of every (NSEC, L, S), the
  latency 5*S + 8, the state-array sizes of the largest sets;
* every elaboration rule and the missing module it names;
* the worked numbers of "Arithmetic" (0.5 in, saturation at -2.0 * -1.0,
  1.5 LSB and -1.5 LSB rounding, the output round of 0x80, 0xFFFF80 and
  0x7FFF80); round half up against exact fractions for every small value
  and shift; SHIFT = 0 and SHIFT < F;
* the cascade against an independent integer implementation (numpy object
  arrays, per-section passes) at four parameter sets, with random stable
  sets, random shifts and loud inputs that saturate;
* section and output saturation flags; the history rules (kept on a swap
  that keeps SECTIONS, cleared when it changes);
* the commit check, each section at the scale of its own SHIFT (a1 =
  A1/2^SHIFT, a2 = A2/2^SHIFT): the specification's table at the defaults
  (SHIFT 0, 15, 16, 17, 18 and 19 .. 47, the field's ends included); every
  (A1, A2) pair at BCOEFF = 4 and 6 at every SHIFT from 0 to BCOEFF + 2, and
  4,000 random pairs at the defaults at each of SHIFT 0, F - 1, F, F + 1 and
  BCOEFF, against numpy's roots of z^2 + a1 z + a2; the clamped scale
  2^min(SHIFT, BCOEFF+1) gives the verdict of 2^SHIFT at every SHIFT below
  BACC (every pair at BCOEFF = 4 and 6); only sections below SECTIONS
  checked, b never; the register model's verdict follows the shadow SHIFT;
* the float reference (see `Float reference`_) on butter, cheby1 and ellip
  designs at two sets, and the sosfilt sign convention of a1 and a2;
* the high-Q section: a full-scale square wave saturates and zero input then
  stays within the limit-cycle bound;
* the register model: reset values, sign extension, unmapped offsets,
  range checks, the lock, partial strobes on the merged field, W1C SAT,
  COMMIT only with byte 0 and START.

Elaboration tests
=================

``tests/bq/elab/test_illegal_params.py``: each illegal set of the
specification's table (both ends of every range, BACC one below
BDATA + BCOEFF + 2 at the defaults and at the widest widths) stops Verilator,
slang, Yosys and Icarus with the missing module of its rule and names no rule
the set keeps (NSEC = 0 also breaks L <= NSEC and may name it). The defaults,
the widest set (NSEC = L = 8, 32/24/32/64/32 bits), the largest active bank
(NSEC = 8, L = 7) and the narrowest set (NSEC = 1, BIN = BOUT = 2, BCOEFF = 4,
BDATA = 8, BACC = 14) build in all four.

Unit tests
==========

One file per unit in ``tests/bq/unit/``, each at one or two parameter sets,
with a reset in operation:

==========================  ======================  ============================================================
file                        sets                    checks
==========================  ======================  ============================================================
test_bq_regs.py             NSEC=3 L=2, narrow      edge-accurate scoreboard of every AXI4-Lite access against
                            widths (SHW = 5)        the register model: write executed on the BVALID edge (edge
                                                    after the later of AW and W), read answered from the cycle
                                                    after AR; BUSY = cc_busy or the start pulse, lock SLVERR,
                                                    one-cycle regs_commit_start, shadow ports after each write,
                                                    ranges, partial strobes, unmapped offsets; SAT set by any
                                                    eng_sat or out_sat, W1C with byte 0 only, an event in the
                                                    clearing cycle wins
test_bq_commit_check.py     NSEC=8 L=3 BCOEFF=24;   cycle-exact: CHECK for SECTIONS + 2 cycles after the start
                            NSEC=2 L=2 BCOEFF=4     cycle, rejection or SWAP_PENDING, cc_swap = pending and
                            BACC=14                 swap_ok, REJECTED held through a check and cleared by the
                                                    swap, cc_group; the verdict from the model at each section's
                                                    regs_shadow_shift: last stable and first unstable A1/A2 and
                                                    the field's corners in every section at SHIFT 0, F - 1, F,
                                                    F + 1, BCOEFF, BCOEFF + 1 and BACC - 1 (the other sections
                                                    at random SHIFTs); the same integers accepted at one SHIFT
                                                    and rejected at the next lower one; unchecked sections past
                                                    SECTIONS; every (A1, A2) pair at every SHIFT 0 .. 13 at
                                                    BCOEFF = 4; random sets, SHIFTs and SECTIONS; resets in
                                                    CHECK and in SWAP_PENDING
test_bq_coeff_bank.py       NSEC=8 L=3              swap copies section s to engine s div G, place s mod G; read
                                                    ports per engine against the active bank for random issued
                                                    slots; used, last section, final engine, bank_g1,
                                                    bank_sections, bank_group; bank_hist_clear only on a swap
                                                    that changes SECTIONS; reset values
test_bq_seq.py              defaults;               cycle model of the sequencer: advance equation, admission,
                            NSEC=8 L=3              slot order, engine chaining, ragged and unused engines,
                                                    swap_ok and the drain while pending, seq_x_s1, nothing moves
                                                    with advance low; one admission per 5*ceil(S/L) cycles at
                                                    full load for every S
test_bq_engine.py           defaults (GMAX = 4);    slot streams for every G and ragged place count, at full
                            NSEC=2 L=2 widest       load (the G = 1 forward path) and with random stalls and
                            (G = 1)                 gaps; eng_y_s6 five advancing edges after each b0,
                                                    eng_final_s6, one eng_sat cycle per saturating result; set
                                                    changes with the history kept, and with bank_hist_clear on
                                                    the admission edge with the tail in flight; loud sets that
                                                    saturate
test_bq_out.py              NSEC=L=3                round half up, saturation, sign extension to MW, hold with
                            BDATA=BOUT=12           advance low, one out_sat cycle per saturating result
==========================  ======================  ============================================================

``test_bq_seq.py`` also holds ``test_seq_final_every_slot`` in its own build
(defaults): seq_final_s1 on every slot of the cascade's last section (b2 to
b0 of the last used engine), as the unit interface describes it.

Top-level tests
===============

``tests/bq/top/test_top.py`` (library ``tests/bq/top/bq_tb.py``, built on the
testbench routines every block shares, ``tests/lib/dsptb.py``) drives
``bq_top`` with cocotbext-axi: an AXI4-Lite master, an AXI4-Stream source
whose pad bits above BIN carry random junk, and a sink. A monitor records
every handshake of all five AXI4-Lite channels and both streams with its edge
number (a write executes on the edge its response is presented, and BRESP
must hold until the B handshake), and the observation points ``seq_advance``, ``seq_admit``,
``seq_valid_s1``, ``seq_slot_s1`` and ``cc_swap`` (a swap only with advance,
no admission with advance low). The scoreboard replays each reset epoch
through the model with every swap placed at its sample index, compares every
m_axis beat bit for bit (the sign extension included) and checks that the
input, output and sink counts agree, so a dropped or duplicated sample fails.
Every test resets at its start and at least once mid-operation; the reset
routine checks that every output goes idle at once, that the ready outputs
stay low for the two edges of the reset synchroniser and are all high four
edges after ``aresetn`` rises, and that no stale output follows.

Random stable sets draw each section's poles and zeros at the scale of its
own SHIFT (F, or F - 2 .. F + 2 where the test asks for random SHIFTs), so
the commit check accepts them; a draw whose a1 or a2 does not fit the
coefficient field at that scale is drawn again.

For a commit while streaming the switch index s is searched in the window
c_w - 2 <= s <= c_r (c_w: samples accepted up to the B handshake of the
COMMIT write; c_r: samples accepted before the AR handshake of the first
STATUS read with BUSY = 0 whose AR handshake follows that B handshake); the
run fails unless one s in the window makes every output match the old set
before it and the new set (with the history kept or cleared) from it on.
This window is never wider than the
specification's: the B handshake is at or after the BVALID edge, and the AR
handshake is the edge that starts the read strobe when no other read is in
flight and earlier otherwise; the bench reads STATUS only after the B
handshake and one read at a time, so it picks the same read as the
specification and counts to the same edge.

Parameter sets (``test_top_sim[<name>]``):

==========  ==========================================  ====================================
name        parameters                                  why
==========  ==========================================  ====================================
defaults    NSEC=4 BIN=16 BCOEFF=18 BDATA=24 BACC=48    one engine, G = 4, frame 20
            BOUT=16 L=1
l_eq_nsec   NSEC=4 L=4, default widths                  G = 1 at every S: the forward path,
                                                        unused engines at S < 4
ragged      NSEC=3 L=2, default widths                  groups of 2 and 1, frame 10
nsec1       NSEC=1 BIN=12 BCOEFF=12 BDATA=16 BACC=30    frame 5, BACC at its minimum, input
            BOUT=10 L=1                                 pad bits, D = 6
wide        NSEC=8 BIN=20 BCOEFF=24 BDATA=32 BACC=64    widest arithmetic, groups 3, 3, 2,
            BOUT=22 L=3                                 GW = 2, pad bits on both streams
==========  ==========================================  ====================================

Every test below runs at every set.

=================================  ==============================================================
test                               checks
=================================  ==============================================================
test_program_and_stream            reset values of every register, the reset bank streams zeros;
                                   program, read back (sign-extended), commit, stream with random
                                   gaps and backpressure; random SHIFT and SECTIONS; STATUS
                                   against the model; reset mid-stream
test_throughput_latency            at S = NSEC, 1 and (NSEC+1)/2, SECTIONS changed between
                                   commits (history cleared): every output and every accepted
                                   sample 5*ceil(S/L) cycles apart at full load; latency
                                   5*S + 8 edges for every sample spaced one frame or more
test_stall_every_slot              m_axis stalls that freeze engine 0 at every slot (b2 b1 a2
                                   a1 b0) and between frames (delay sweep), random long stalls
                                   and source gaps, reset while frozen
test_reset_while_streaming         three resets mid-stream: outputs idle, nothing stale,
                                   registers at reset values, history zero after (fresh model)
test_commit_while_streaming        four rounds, set B committed while set A streams: switch
                                   index in the window; SECTIONS kept (history kept) and
                                   changed (history cleared); full load and random flow; at full
                                   load the input gaps are one frame (one engine used) or at
                                   most E frames (the drain of E engines)
test_commit_while_m_axis_stalled   commit with a full, frozen pipeline: BUSY held, every shadow
                                   and COMMIT write SLVERR and nothing changes, STATUS writes
                                   OKAY, no swap until m_axis moves, then a clean switch; reset
                                   while BUSY
test_commit_check_corners          at SHIFT 0, F - 1, F, F + 1, BCOEFF, BCOEFF + 1 and BACC - 1
                                   in a random section: last stable a2 (+-(2^SHIFT - 1)) and a1
                                   (2^SHIFT + A2 - 1, -(2^SHIFT - 1), 0 at A2 = -(2^SHIFT - 1))
                                   accepted, first unstable one LSB outside rejected, and the
                                   field's corners, where they fit the field, each with the
                                   model's verdict at that SHIFT (SHIFT 0: only A1 = A2 = 0):
                                   REJECTED = 1, shadow kept, the last accepted corner set
                                   streams bit-exact; A2 = -2^(F-1) accepted at SHIFT = F and
                                   rejected at F - 1; an unstable last section rejects; an
                                   unstable section past SECTIONS, extreme b and the field's
                                   corner pair at SHIFT = BACC - 1 accepted; REJECTED held while
                                   the next check runs (BUSY and REJECTED read together with the
                                   swap held by a stall) and cleared by the swap
test_error_responses               SLVERR and data 0 on every unmapped range (0x00C..0x03F,
                                   SHIFT and COEFF past NSEC, c = 5..7, 0x800, 0xFFC); STATUS
                                   bits 0 and 1 ignore writes; COMMIT reads 0; SECTIONS 0,
                                   NSEC + 1, 15 and SHIFT above BACC-1 SLVERR; unused bits
                                   ignored; partial strobes on COEFF, SECTIONS and SHIFT (merged
                                   field range checked); COMMIT without byte 0 or START does
                                   nothing; SAT set by a saturation, sticky, cleared only with
                                   byte 0 strobed; lock while BUSY with reads still OKAY
test_axil_channel_order            hand-driven AXI4-Lite: AW before W, W before AW, together;
                                   B and R held until READY with stable payload; strobes with
                                   holes (0x5, 0xA, 0x9) and WSTRB = 0; address bits 1:0
                                   ignored; unmapped SLVERR in every order; reset with a B
                                   response waiting
test_high_q_saturation             a section with poles at 0.97 exp(+-j pi/8), alone (S = 1) and
                                   behind pass-through sections (S = NSEC): a full-scale square
                                   wave saturates, SAT set and sticky; zero input then settles
                                   within the limit-cycle bound (no oscillation); SECTIONS
                                   changes between the commits
test_zero_toggles_idle             every signal of the design (hierarchy walk, checkers and
                                   clocks excluded) 200 idle cycles after a drained stream: zero
                                   toggles, twice, with a reset between; the walk must see
                                   seq_x_s1, eng_y_s6, out_res_data_s7 and every engine stage
                                   (_s2 .. _s6) move while streaming; streaming at S = 1 and
                                   (NSEC+1)/2: no stage or history register of an unused engine
                                   and no history word of a place past the engine's sections
                                   changes
test_float_reference               butter, cheby1 and ellip designs (order 2*min(NSEC, 4),
                                   output='sos', every section peak-normalized, quantized):
                                   bit-exact to the model, no saturation, every output within
                                   the deterministic error bound of sosfilt, error power within
                                   1 dB of the prediction; zero-input decay after the butter set
test_cover_summary                 every required cover point of the set was hit; counts and
                                   the measurements written to top_results.json
=================================  ==============================================================

Float reference
===============

The reference is ``scipy.signal.sosfilt`` with the quantized coefficients
(a0 = 1, the stored a1 and a2 as scipy's rows give them) on the exact input
x/2^(BIN-1); the design's output is y/2^(BOUT-1). The input alignment, the
products and the sums are exact, so the difference comes from the rounding
points only:

* each section round drops SHIFT_s = F bits of the accumulator: an error
  e_s in (-q/2, q/2], q = 2^-(BDATA-1), uniform over 2^F points (mean
  q/2^(F+1), variance q^2/12 (1 - 2^-2F)); it enters the feedback of its
  own section, so it reaches the output through g_s = 1/A_s(z) times every
  later section H_k(z);
* the output round drops D = BDATA - BOUT bits: e_out in (-q_out/2,
  q_out/2], q_out = 2^-(BOUT-1), mean q_out/2^(D+1), variance
  q_out^2/12 (1 - 2^-2D); none for D = 0.

With the impulse responses g_s of the quantized coefficients (4,096 taps):

* bound: abs(e(n)) <= sum_s (q/2) ||g_s||_1 + q_out/2 for every output;
* power: E[e^2] = sum_s var_s ||g_s||_2^2 + var_out + (sum_s mean_s
  G_s(1) + mean_out)^2.

The measured power (800 samples, the first 50 dropped) must lie within 1 dB
of the prediction. The statistical spread of the estimate is about
sqrt(0.8/N), 3 % or 0.15 dB for an error dominated by one uniform rounding;
the rest of the tolerance covers the assumption that the rounding errors of
a busy random input are uniform and independent of each other and of the
signal. The input is uniform white noise scaled to 0.9 over the largest L1
gain from the input to a section output (at most 0.5 full scale), so no
section saturates; the test fails if the model sees a saturation.

Zero-input limit cycle: once the transient has died, the output is made of
the section rounding errors alone, so abs(y) <= floor(B/q_out + 1/2) output
LSB with B = sum_s (q/2) ||g_s||_1. The tests run zero input until the model
stays within this bound for 40 samples (at most 1,500) and check the last 40
outputs of the design against it.

Cover points
============

Counted by the monitor from the ports and the observation points;
``test_cover_summary`` fails if a required one is zero in its set.

=============================  ==============================================================
cover point                    hit when
=============================  ==============================================================
stall at slot b2 .. b0         seq_advance low while engine 0 holds that slot in s1 (5 points)
stall between frames           seq_advance low with engine 0 idle
stall in a later engine        seq_advance low while an engine other than 0 issues (L > 1)
swap while m_axis stalled      a swap after m_axis stalled with the commit open
reset while streaming          aresetn falls with samples in flight or queued
commit while streaming         a commit completes with the stream running
swap keeps history             an accepted swap with SECTIONS unchanged
swap clears history            an accepted swap that changes SECTIONS (NSEC > 1)
accept at last stable          a set one LSB inside the triangle (at its SHIFT) accepted
reject at first unstable       a set on or outside the triangle's edge (at its SHIFT) rejected
section saturation             a checked output saturated in a section round
output saturation              a checked output saturated in the output round
frame at SECTIONS = 1, NSEC    the rate and latency measured at S = 1 and S = NSEC
zero-input decay               a zero-input tail checked against the limit-cycle bound
unused engine held             an unused engine's registers watched while streaming (L > 1)
sections past SECTIONS held    history words past an engine's sections watched (NSEC > 1)
=============================  ==============================================================

Coverage
========

``make coverage BLOCK=bq`` reads the coverage data that ``make test`` left
(it runs no simulation and fails when the data are older than a source) and
merges, per source file, every point of ``rtl/bq/*.v`` from every bq
simulation: the ten unit builds and the five top-level sets. Verilator counts
the statement blocks and ``case`` items of procedural code (line points) and
both outcomes of every ``if`` and of every ``?:``, in continuous assignments
too (branch points); generate alternatives that a set does not elaborate are
not points.
``bq_top.v`` has no procedural code and no point. The check fails below 90 %
of the line or of the branch points, on an exclusion without a reason
(``tests/bq/coverage/exclusions.txt``), when a bq pytest case did not pass,
or unless ``test_cover_summary`` ran and passed with every required cover
point hit in each top-level set.

=======================  ===========  =============
file                     line points  branch points
=======================  ===========  =============
bq_coeff_bank.v          18/18        14/14
bq_commit_check.v        14/14        26/26
bq_engine.v              37/37        50/50
bq_out.v                 5/5          7/7
bq_regs.v                14/14        12/12
bq_seq.v                 7/7          12/12
total                    95/95        121/121
=======================  ===========  =============

One point is excluded: in ``bq_out.v`` the ``?:`` outcome that clamps a
result to -2^(BOUT-1). With BOUT <= BDATA (an elaboration rule) the rounded
value (y + 2^(D-1)) >> D, D = BDATA - BOUT, of any BDATA-bit y is at least
-2^(BOUT-1), so the output never saturates low (at D = 0 it never saturates
at all); only the high clamp is reachable, and it is hit. Without the
exclusion the branch figure is 121/122 (99.2 %).

Two line points, the ``default`` items of the commit check's state ``case``
and of the bank's slot ``case``, are reached only while the design evaluates
from its random power-up state before the first reset edge (and, in the bank's
unit test, while the slot input is still undriven): after reset the state
register holds IDLE, CHECK or SWAP_PENDING and the sequencer issues slots 0 to
4 only. They are defensive defaults; the exclusion rule cannot take them out,
because the simulations hit them at power-up. Counted as not hit, the line
figure is 93/95 (97.9 %).

Not tested, and why
===================

* The rule ``bq_illegal_state_array_over_4096_bits`` cannot be broken by a
  set inside the parameter ranges (the largest array is the active bank at
  NSEC = 8, L = 7, BCOEFF = 24: 1,680 bits), and every set outside them
  breaks a range rule first; the rule has no elaboration test.
* "Writes to read-only registers": the map has no read-only register (STATUS
  takes W1C writes); the read-only STATUS bits ignoring writes and COMMIT
  reading 0 are tested instead.
* The exact swap edge and the BUSY time of an accepted commit are checked in
  the unit tests of bq_commit_check and bq_seq; at the top level the switch
  index is bounded by the window of port events.
* Gate-level, formal and coverage runs are separate targets and not part of
  this plan's tests.
