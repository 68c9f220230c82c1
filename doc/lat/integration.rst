=============================================
dovetail-fir: lattice FIR integration guide
=============================================

.. contents::
   :local:
   :depth: 1

This guide turns an integrator's figures (converter width, the filter to
realise, sample rate, clock) into legal values of the six parameters of
``lat_top`` and into the reflection coefficients that go into K[1..M]. The
rules come from the specification (``spec.rst``); every figure below is
arithmetic on those rules or was computed with the snippets shown.

Order of decisions
==================

========  ===============  ==================================================
step      parameter        set from
========  ===============  ==================================================
1         BIN              the converter's output word
2         M, k_1..k_M      the filter: its direct-form taps, stepped down
3         GUARD            the growth of the lattice for those k (or for any
                           k the part may ever load)
4         BK               the coefficient precision the response needs
5         BOUT             the downstream word; at most the useful precision
6         E                M, the sample rate f_s and the clock f_clk
========  ===============  ==================================================

Supported ranges (the specification's limits; anything else stops
elaboration with a named missing module):

=========  ==============  =============================================
parameter  range           note
=========  ==============  =============================================
M          1 .. 32         stages, the order of the FIR
BIN        2 .. 24         signed, [-1, 1), BIN-1 fraction bits
BK         2 .. 24         signed, [-1, 1), BK-1 fraction bits
GUARD      0 .. 8          integer bits of the internal word W = BIN+GUARD
BOUT       2 .. 32         signed, [-1, 1) at the input's alignment
E          1 .. M          stage engines
=========  ==============  =============================================

What the lattice computes
=========================

The lattice of the specification realises a monic FIR: with the step-up
recursion below, y(n) = sum_{i=0..M} a_i x(n-i) with a_0 = 1 and
a_M = k_M. A filter h whose first tap is not one is realised as h / h_0; the
gain h_0 is applied elsewhere (for example in an offset and gain correction
block after it) or folded into the input scaling. The lattice form realises
exactly the minimum-phase FIRs: every zero strictly inside the unit circle,
which is the same condition as abs(k_m) < 1 for every stage.

Converting direct-form taps to k
================================

The step-down (backward Levinson) recursion peels one stage at a time. With
a_m(0) = 1:

.. math::

   k_m = a_m(m), \qquad
   a_{m-1}(i) = \frac{a_m(i) - k_m\, a_m(m-i)}{1 - k_m^2}, \quad i = 0 .. m-1

for m = M down to 1. The inverse, the step-up recursion, rebuilds the taps
from k and is how a set is checked after quantization:

.. math::

   a_m(i) = a_{m-1}(i) + k_m\, a_{m-1}(m-i)

.. code-block:: python

   import numpy as np

   def step_down(taps):
       """Reflection coefficients k_1..k_M of the FIR taps / taps[0]."""
       a = np.asarray(taps, dtype=float) / taps[0]
       k = np.zeros(len(a) - 1)
       for m in range(len(a) - 1, 0, -1):
           k[m - 1] = a[m]
           if abs(k[m - 1]) >= 1.0:
               raise ValueError(f"|k_{m}| = {abs(k[m - 1]):.6f} >= 1: not minimum phase")
           a = (a[:m] - k[m - 1] * a[m:0:-1]) / (1.0 - k[m - 1] ** 2)
       return k

   def step_up(k):
       """Monic taps a_0..a_M of the lattice, and the taps of every stage."""
       a, stages = np.array([1.0]), [np.array([1.0])]
       for km in k:
           padded = np.concatenate([a, [0.0]])
           a = padded + km * padded[::-1]
           stages.append(a)
       return a, stages

   def quantize(k, bk):
       """K[m] register values: round to BK-1 fraction bits, clip to [-1, 1)."""
       scale = 1 << (bk - 1)
       return np.clip(np.round(np.asarray(k) * scale), -scale, scale - 1).astype(int)

When it fails
-------------

* abs(k_m) >= 1 at some stage: the FIR has a zero on or outside the unit
  circle, it is not minimum phase, and no lattice of this form realises it.
  A linear-phase FIR (symmetric taps) always fails, since its zeros come in
  reciprocal pairs: ``step_down`` of a 17-tap remez lowpass stops at
  abs(k_16) = 1. Convert it to its minimum-phase counterpart first (same
  magnitude response, ``scipy.signal.minimum_phase``), or use a direct-form
  FIR core instead.
* abs(k_m) close to 1: the division by 1 - k_m^2 amplifies the rounding of the
  earlier steps; check the quantized set with ``step_up`` against the
  intended response.
* k_m = +1 exactly cannot be stored (the range is [-1, 1)); k_m = -1 can.
  Both mean a zero on the unit circle.

Choosing GUARD: the growth bound
================================

f_m(n) and g_m(n) are the outputs of the stage-m FIR A_m(z) and of its
reversal, whose taps have the same absolute sum. For any input bounded by
full scale (abs(x) <= 1 in the [-1, 1) format):

.. math::

   |f_m(n)|, |g_m(n)| \le \sum_{i=0}^{m} |a_m(i)| \le \prod_{i=1}^{m} (1 + |k_i|)

The first bound is tight (an input of signs matching the taps reaches it);
the second follows stage by stage, since each output adds one word and k
times another, and needs no step-up. The internal word holds values below
2^GUARD, so no stage saturates when

.. math::

   GUARD \ge \left\lceil \log_2 \max_{m} \sum_{i=0}^{m} |a_m(i)| \right\rceil

with one bit more when the maximum is a power of two or within a few LSBs of
one (each rounded product may add half an LSB). Where the set is not known
when the part is built, the product bound covers every set with
abs(k) <= k_max: GUARD >= ceil(M log2(1 + k_max)); with k_max near 1 that is M
bits, beyond the range for M > 8, and saturation (sticky SAT) is then the
designed behaviour for extreme sets and full-scale inputs.

Worked example: a 9-tap minimum-phase lowpass (``minimum_phase`` of a
17-tap remez design, passband 0..0.15, stopband 0.3..0.5 of f_s), M = 8:

.. code-block:: python

   from scipy import signal
   h = signal.minimum_phase(signal.remez(17, [0, 0.15, 0.3, 0.5], [1, 0]))
   k = step_down(h)          # 0.6298 0.8262 0.7425 0.4641 -0.4226 -0.1920 0.2926 -0.0850
   a, stages = step_up(k)    # a * h[0] equals h to 1e-16
   l1 = [np.abs(s).sum() for s in stages]   # 1, 1.63, 2.98, 5.19, 7.59, 6.08, 7.05, 6.36, 6.06

The largest stage sum is 7.59 (stage 4), so GUARD = 3 (8 > 7.59): the
default. The product bound would ask for ceil(log2 18.06) = 5. The monic
filter has gain up to 6.06 at the output, so full-scale inputs saturate
y unless the input is kept below 1/6.06 of full scale (see BOUT).

Choosing BK and BOUT
====================

BK sets the coefficient grid: 2^-(BK-1). Quantize with ``quantize`` above,
run ``step_up`` on the quantized values divided by 2^(BK-1), and compare the
response with the design (``scipy.signal.freqz``); raise BK until the
stopband meets its target. Quantizing k keeps the filter minimum phase as
long as every abs(k) stays below one, which direct-form tap quantization does
not guarantee.

The internal word keeps BIN-1 fraction bits: every stage rounds its two
products to the input's LSB, 2M roundings of at most half an LSB per
sample. The output keeps the [-1, 1) format at BOUT bits, so the GUARD
bits never reach it: f_M beyond full scale saturates y (and sets SAT)
whatever BOUT is. BOUT above BIN appends zero fraction bits and adds
neither range nor precision; BOUT below BIN rounds once more, half up. A
monic filter with gain above one (the example above: 6.06) needs the input
kept below full scale by that factor, or accepts output saturation.

Choosing E from the sample rate
===============================

Each engine owns S = ceil(M/E) stages and issues one stage a cycle, so one
output leaves every S cycles at full load. The sustained rate must cover
the sample rate:

.. math::

   S = \lceil M / E \rceil \le \lfloor f_{clk} / f_s \rfloor

so take the smallest E with ceil(M/E) <= floor(f_clk / f_s). Worked at
f_clk = 300 MHz (the specification's clock):

=====  ===  ===  ====  ============  ==================================
M      E    S    EU    output rate   note
=====  ===  ===  ====  ============  ==================================
8      1    8    1     37.5 MS/s     the defaults
8      2    4    2     75 MS/s
8      4    2    4     150 MS/s
8      8    1    8     300 MS/s      one sample a cycle
5      2    3    2     100 MS/s      ragged last engine (2 stages)
5      4    2    3     150 MS/s      E = 4 builds 3 engines, as E = 3
32     1    32   1     9.375 MS/s
32     32   1    32    300 MS/s
=====  ===  ===  ====  ============  ==================================

E values with the same S give the same rate: only EU = ceil(M/S) engines are
built (M = 5, E = 4 is M = 5, E = 3), so pick the smallest E for each S.
Every engine costs two W x BK multipliers and its state; the two
coefficient banks and the state (M words) do not depend on E.

The latency is 2M + 5 cycles from the s_axis handshake of x(n) to the
m_axis handshake of y(n) for every E, as long as samples arrive at least S
cycles apart and m_axis is ready (70 ns at the defaults, 300 MHz). Samples
offered faster wait in the input buffer; at full load the block admits two
samples on consecutive cycles every 2S cycles, so outputs come in pairs at
the same long-run rate. An integrator that needs evenly spaced outputs
offers one sample every S cycles.

Commit timing
=============

There is no check to fail: a COMMIT is always taken when BUSY is clear,
and the new set follows the samples stage by stage without draining the
pipeline. BUSY stays set for 2M cycles plus any cycles in which m_axis
stalls the block; while it is set, K[m] and COMMIT writes get SLVERR.
Software writes K[1..M], writes COMMIT.START, then polls STATUS until BUSY
reads 0 before the next set. The first sample with the new set is bounded
from port events as in the specification, "Commit and swap".

Interfaces
==========

Both streams are AXI4-Stream with byte-rounded TDATA (the input's pad bits
are ignored, the output is sign-extended), no TLAST. Backpressure on m_axis
stalls s_axis without loss. Every output comes from a flop; the inputs reach
flops through a few gates, so the constraints give the surrounding logic 40 %
of the cycle on each side. ``aresetn`` is asynchronous to assert and is
synchronised inside; the ready outputs rise on the third edge after it
rises. There is one clock: an integrator crosses clock domains outside the
block.
