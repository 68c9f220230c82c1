=============================
dovetail-fir: CIC test plan
=============================

.. contents::
   :local:
   :depth: 1

Every test is self-checking and runs under ``pytest -q tests/cic``.
Simulations use Verilator with the bound checkers of ``rtl/cic/checkers/``
and ``--assert`` on, start from random register values
(``+verilator+rand+reset+2``), use fixed named seeds (one per test, mixed
with the parameter set's name) and carry a cycle watchdog. Expected values
come from the bit-true model ``tests/cic/model/cic_model.py``, written from
the specification, or from independent references (exact numpy integer
convolution, the sinc^ORDER formula, ``scipy.signal.lfilter`` in float64);
never from the design.

Model tests
===========

``tests/cic/model/test_cic_model.py`` checks the model against references
that do not share its structure:

===========================================  ===================================================
test                                         checks
===========================================  ===================================================
test_derived_values, test_breg_table,        BREG, field widths, reset values, latency and drain
test_growth_bits, test_latency_and_drain     against the specification's tables and hand values;
                                             GROWTH exact, also where RMAX*D is no power of two
test_breg_holds_the_largest_output           the full-scale DC output at R = RMAX fits BREG and
                                             needs its top bit
test_illegal_reasons, test_legal_corners     the elaboration rules
test_input_mapping                           BIN = 1 mapping, pad bits ignored
test_round_half_up_and_saturate,             rounding ties both signs, SHIFT 0 and BREG-1,
test_round_cannot_wrap_at_the_top,           clamps, SAT flag; 2,000 random words against a
test_round_against_float                     float floor(v/2^s + 1/2)
test_kernel_closed_form_equals_convolution   the closed-form boxcar^ORDER kernel equals ORDER
                                             numpy convolutions
test_model_equals_exact_reference            the comb output v (before rounding) of every
                                             channel equals the convolution of that channel's
                                             input with ORDER boxcars of length R*D, sampled at
                                             R-1, 2R-1, ... (numpy object integers): the five
                                             top-level sets at R = 2, a middle R and RMAX (three
                                             outputs at R = 4096)
test_full_scale_dc_wraps_and_stays_exact     most negative and most positive DC at R = RMAX:
                                             the integrators wrap (all of them in the d2 set),
                                             the output stays exact and settles at
                                             level x (RD)^ORDER
test_state_cleared_at_enable                 a second enabled run starts from zero state
test_early_tlast_*, test_missing_tlast_*,    the frame rules by hand: counter restart, the
test_no_frame_err_on_good_frames,            decimation count of short frames, output frames of
test_frame_errors_against_direct\_           all NCH channels; random frame lengths against an
difference_form                              independent running-sum difference form
test_impulse_response_is_sinc                impulses at every decimation phase rebuild the
                                             kernel exactly; its DTFT equals the sinc^ORDER
                                             formula within 1e-9, nulls at k/(RD)
test_sine_response_is_sinc                   BIN = 16 sines from DC to past the decimated band:
                                             fitted amplitude within sqrt(2)/A of abs(H(f))
test_sigma_delta_stream,                     the modulator stream is +1/-1, repeatable per
test_sigma_delta_dc_mean                     seed, tracks DC, and decimates to the sine (SQNR)
test_register_reset_values,                  the register model's reset values and rules
test_register_rules
===========================================  ===================================================

The sigma-delta modulator (``tests/cic/model/sigma_delta.py``) is a
second-order Boser-Wooley loop with a one-bit quantiser and a 1e-3 dither
from a fixed seed; its input is a sine of amplitude 0.45 whose frequency
(0.05 .. 0.2 of the decimated band) and phase come from the seed.

Elaboration tests
=================

``tests/cic/elab/test_illegal_params.py``: each illegal set of the
specification's table (both ends of every range, BOUT > BREG) stops
Verilator, slang, Yosys and Icarus with the missing module of that rule and
no other; where a broken range shrinks BREG the set lowers BOUT so that
only one rule breaks. The state-array rule cannot break inside the ranges,
so its set (NCH = 121) also breaks the NCH range and both names are
expected (tools that stop at the first missing module must name one of
them). The defaults, the widest set (ORDER 6, D 2, RMAX 4096, BIN 16,
BOUT 32, NCH 8), the smallest (ORDER 1, RMAX 2, BIN 1, BOUT 2) and
BOUT = BREG = 3 build.

Unit tests
==========

One file per unit in ``tests/cic/unit/``, each built with the unit's RTL,
the common cells it instantiates, the generic protocol checkers and the
unit's bound checker. Each compares every output in every cycle with a
cycle model written from the specification's "Pipeline", "Latency" and
"Units and their interfaces" sections, and resets the unit once in
operation.

===========================  ===========================================  ======================
file                         checks                                       parameter set
===========================  ===========================================  ======================
``test_cic_regs.py``         map, reset values, every SLVERR rule, W1C,   ORDER 3, RMAX 100,
                             a sticky event in the cycle of its clear     BIN 16, BOUT 16
                             stays set, partial strobes, outputs          (RATE field wider
                             change exactly on the write's execution      than 2..RMAX)
                             edge, random traffic
``test_cic_frame.py``        advance, tready (the buffer's room AND       ORDER 2, RMAX 5,
                             ENABLED, every cycle), ENABLED two edges     BIN 5 (pad bits),
                             after the enable, the CLEAR cycle, RATE      NCH 3
                             latched, admission, channel and decimation
                             counters, FRAME_ERR pulse, hold-off of
                             decimating frames closer than NCH, snapshot
                             strobe ORDER stages behind admission, drain
                             (a start waits), disable with a full
                             buffer; regs_enable_nxt driven one cycle
                             ahead of regs_enable (its contract); tready
                             from a flop: in a quarter of the cycles
                             every input is flipped and restored
                             between the edges and tready must not move
``test_cic_integrator.py``   per-channel add and wrap, clear, hold,       ORDER 6, D 2,
                             words of other channels untouched            RMAX 4096, BIN 16,
                                                                          NCH 5 (BREG 94)
``test_cic_decim.py``        snapshot, one word a cycle from channel      NCH 5, BREG 14
                             0, a snapshot on the edge of the previous
                             frame's last word, hold
``test_cic_comb.py``         in - in(D ago) per channel, wrap, clear,     D 2, NCH 3, BREG 94
                             hold
``test_cic_round.py``        SHIFT taken at channel 0 and kept for the    BREG 20, BOUT 12,
                             frame, ties, clamps, sign extension,         NCH 3
                             SAT pulse on the cycle after a clamped
                             word, hold
===========================  ===========================================  ======================

Top-level tests
===============

``tests/cic/top/test_top.py`` (library ``tests/cic/top/cic_tb.py``, built on
the testbench routines every block shares, ``tests/lib/dsptb.py``) drives
``cic_top`` with cocotbext-axi: an AXI4-Lite master (a hand-driven bus for
channel order and strobe patterns), an AXI4-Stream source whose pad bits
carry random junk, and a sink. A monitor records every handshake of both
streams and all five AXI4-Lite channels with its edge number, marks each
write's execution edge (BVALID rising), predicts every BRESP from the
register model, and checks that s_axis_tready is low whenever CTRL.ENABLE is
0 (from the edge that executes ENABLE = 0 on) and that in every run it rises
on the edge ENABLED rises (a run starts with an empty input buffer). The
scoreboard splits the accepted samples into enabled runs (each
begins at an executed 0 -> 1 write of ENABLE), replays each run through a
fresh model (state zero at the enable), and matches every output word bit
for bit, its TLAST (channel NCH-1) and its sign extension included. Each
output frame must use one SHIFT, the values never going back in time,
within the specification's bound: the old value if the frame's channel-0
word was accepted before the write executed, the new one if the first
sample of its decimating input frame was accepted after it. The word count
must equal NCH times the model's frames, so a dropped or duplicated word
fails. Each reset checks that the outputs go idle at once, that the
AXI4-Lite readies rise on the third edge after ``aresetn`` rises, and that
s_axis_tready stays low (disabled).

Parameter sets (``test_top_sim[<name>]``):

========  ===================================================  ===============================
name      parameters                                           why
========  ===================================================  ===============================
defaults  ORDER 5, D 1, RMAX 64, BIN 4, BOUT 24, NCH 1         the defaults, BREG 34
nch8      ORDER 4, D 1, RMAX 32, BIN 12, BOUT 20, NCH 8        eight channels, pad bits, hold-off
d2        ORDER 2, D 2, RMAX 8, BIN 8, BOUT 10, NCH 2          D = 2; BREG 16, so full-scale DC
                                                               wraps every integrator
bin1      ORDER 3, D 1, RMAX 16, BIN 1, BOUT 12, NCH 1         the one-bit sigma-delta stream
wide      ORDER 6, D 2, RMAX 4096, BIN 16, BOUT 32, NCH 2      BREG 94, R = 4096 in short runs
========  ===================================================  ===============================

==========================  ==================================================================
test                        checks (every set)
==========================  ==================================================================
test_program_and_stream     registers at reset; R = 2, a middle R and RMAX (64 at most) with
                            random SHIFT, random source gaps and m_axis backpressure;
                            bit-exact; every unsaturated word within 1/2 LSB of the float
                            reference; STATUS; reset mid-stream
test_throughput_latency     R = 2, a middle R, RMAX: with the source at full rate a sample is
                            accepted on every edge and tready never drops; with full rate and
                            with random source gaps (m_axis ready) m_axis_tvalid rises with
                            channel c of every frame exactly 2*ORDER + 6 + c edges after the
                            last sample of its decimating frame (R = 4096: full rate only,
                            two output frames)
test_backpressure_stalls    long random m_axis stalls stall s_axis; nothing dropped; reset with
                            the pipeline full
test_reset_while_streaming  reset mid-stream at three rates: outputs idle, nothing stale after
                            it, registers at reset, a fresh run matches a fresh model
test_disable_reenable       disable mid-frame: no sample accepted after the write's execution
                            edge, computed frames still leave, the partial frame is
                            abandoned; re-enable (tready two edges after the write) clears
                            every integrator and comb; disable and enable back to back; a
                            start while m_axis holds the pipeline keeps ENABLED at 0 until
                            it drains; at full rate with m_axis free, tready stays high from
                            its rise to the disabling write's execution edge and falls
                            exactly on it
test_rate_changes           RATE SLVERR while ENABLE = 1 (any value, any strobe) and out of
                            range (0, 1, RMAX+1, bits above the field); R = RMAX, 2 and random
                            values take effect at the next enable
test_shift_changes          thirteen SHIFT writes while streaming (0 and BREG-1 included);
                            frames switch at least three times; out-of-range SLVERR
test_full_scale_dc          most negative DC at R = RMAX until the last integrator wraps (and
                            every integrator where it takes at most 12,000 cycles: d2, bin1),
                            exact output, the most negative BREG value and output word once
                            settled; most positive DC; SHIFT 0 saturates, SAT set and W1C
test_frame_errors           early TLAST (NCH > 1), missing TLAST, random frame lengths:
                            FRAME_ERR sticky and W1C, counters restart, output frames of NCH
                            words with TLAST on channel NCH-1; one-sample frames at R = 2
                            hold s_axis off (NCH > 2)
test_error_responses        SLVERR with read data 0 on unmapped offsets; STATUS bit 0
                            (nothing cleared); bits 3..31 ignored; CTRL bits 1..31 ignored;
                            RATE while enabled; byte-wise SHIFT and RATE writes with the
                            merged value range-checked
test_axil_channel_order     hand-driven AW before W, W before AW, together; B and R held until
                            READY; address bits 1:0 ignored; WSTRB = 0 on SHIFT, RATE, CTRL;
                            strobes 0101; reset with a response pending
test_zero_toggles_idle      every signal of the design (hierarchy walk, checkers and clock
                            excluded) still for 100 idle cycles, enabled and disabled; the
                            counter sees ``intg_``, ``dec_``, ``comb_``, ``rnd_`` signals move while
                            streaming; every change of a ``comb_*`` or ``rnd_*`` signal lies within
                            the window [a+1, a+2*ORDER+7+NCH] of a decimating frame ending at
                            edge a
test_frequency_response     impulses (amplitude c+1 on channel c; -1 baseline and +1 impulse
                            for BIN = 1) at every decimation phase with SHIFT 0: the rebuilt
                            impulse response equals the boxcar^ORDER kernel and its DTFT the
                            sinc^ORDER formula within 1e-9
test_sine_stream            BIN = 1: the modulator's stream at R = RMAX (64 at most), SQNR
                            against the float reference within 10 dB of the modulator's
                            formula; BIN > 1: a quantised sine per channel at R = 16 (RMAX if
                            smaller), 1/2 LSB float check, amplitude within the derived
                            tolerance of abs(H(f)); SHIFT puts the largest output at that R
                            into BOUT bits
test_cover_summary          every required cover point was hit
==========================  ==================================================================

Float reference and tolerances
==============================

* Output words. The integrators and combs are exact integer arithmetic
  whose true result fits BREG bits (specification, "Arithmetic"), so v
  equals the exact convolution; the only rounding point is the output,
  y = floor(v / 2^s + 1/2). Hence every unsaturated word is within 1/2 LSB
  of the float64 reference lfilter(kernel, x) / 2^s; the check allows
  1e-9 relative on top for float64 rounding of values up to 2^93.
* Impulse response. With SHIFT 0 and no saturation the RTL's impulse
  response is the integer kernel itself; its DTFT and the formula
  abs(sin(pi f R D) / (R D sin(pi f)))^ORDER differ only by float rounding
  (below 1e-12 measured), checked at 1e-9.
* Sine amplitude. The input round(A sin) differs from A sin by at most 1/2,
  so each v differs from A G abs(H) sin(...) by at most G/2 (G = (RD)^ORDER);
  the output rounding adds 1/2 LSB, 2^(s-1) in v. A least-squares sine fit
  moves by at most 4 sqrt(2)/pi (about 1.8) times the largest error, so the
  normalised amplitude is within 0.9/A + 0.9 * 2^s/(A G); the test uses
  sqrt(2)/A + 2 * 2^s/(A G).
* Sigma-delta SQNR. An ideal second-order one-bit modulator at OSR R with a
  full-scale sine reaches 6.02 + 1.76 - 10 log10(pi^4/5) + 50 log10(R) dB;
  at amplitude 0.45, 20 log10(0.45) lower. The CIC's sinc^ORDER leaves
  shaped noise above the decimated band and the Boser-Wooley loop's
  effective quantiser gain differs from one, measured 1 .. 5 dB below the
  formula on the model; the check allows 10 dB.

Cover points
============

Counted by the testbench from the ports; ``test_cover_summary`` fails if a
required one is zero: ``reset while streaming``, ``s_axis stalled by
m_axis``, ``disable mid-frame``, ``start waited for drain`` (ENABLED later
than two edges after the write, or held by a stalled m_axis),
``shift switched mid-stream``, ``early tlast`` (NCH > 1), ``missing tlast``,
``sat``, ``last integrator wrapped``, ``every integrator wrapped`` (where
reachable: d2, bin1), ``rate 2``, ``rate rmax``, ``hold-off`` (NCH > 2).
Each top-level simulation writes its cover counts and measurements
(latency per rate, idle toggles, DC results, response error, SQNR) to
``top_results.json`` in its build folder.

Coverage
========

``make coverage BLOCK=cic`` reads the line and branch points that Verilator
recorded in every simulation of ``make test`` under ``tests/cic`` (unit and
top-level sets), keeps those of ``rtl/cic/*.v``, merges each source line over
instances, parameter sets and tests, and fails below 90 % of the lines or of
the branches, when a pytest case of ``tests/cic`` did not pass, or when
``test_cover_summary`` did not run and pass in every top-level simulation.
Verilator counts statement blocks and branches of procedural code; continuous
assignments and generate alternatives are not measured (``cic_top`` has no
point of its own).

Measured: 53/53 lines and 96/96 branches (100 %) over ``cic_comb``,
``cic_decim``, ``cic_frame``, ``cic_integrator``, ``cic_regs`` and
``cic_round``, from the existing unit and top-level tests with no test
added.
The unit sets reach every point of their own builds; the one-bit input
mapping of ``cic_frame`` (``g_one_bit``, BIN = 1) and the output without sign
extension of ``cic_round`` (``g_no_ext``, BOUT a multiple of 8) are built
only at top-level sets (bin1; defaults and wide, BOUT = 24 and 32), which
reach them.
``tests/cic/coverage/exclusions.txt`` holds no exclusion.

Run time
========

Measured on the development machine, every build from scratch, CPU time
summed over all processes: model tests 17 s, elaboration 14 s, the six unit
tests 44 .. 52 s each (about 280 s, mostly the Verilator builds), the five
top-level sets 329 s (about 45 s of build each; the wide set's 49,000-cycle
full-scale DC run is the longest simulation): 10.7 CPU-minutes in all.

Not tested, and why
===================

* Every integrator wrapping in the defaults, nch8 and wide sets: the first
  integrator wraps only after (RD)^ORDER full-scale samples (2^30 at the
  defaults); the later integrators wrap there, and the d2 and bin1 sets wrap
  all of them.
* The settled full-scale output at R = 4096 in the wide set: it needs 49,147
  input frames per channel; the wide set runs R = 4096 for six output frames
  (the last integrator wraps) and settles at R = 64.
* Frequency response at R = RMAX: the impulse test runs at the largest R
  up to 8 whose response leaves unshifted in BOUT bits; the model test
  covers R = 64.
* The comb-quiet window check is weak where R*NCH is close to the latency
  (d2, bin1: windows of 13 and 14 edges every 16); the unit tests of the
  combs and the round stage check their load conditions cycle by cycle.
