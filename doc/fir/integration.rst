=============================================
dovetail-fir: integration guide
=============================================

.. contents::
   :local:
   :depth: 1

This guide turns an integrator's figures (converter width, filter design,
sample rate, clock) into legal values of the six parameters of ``fir_top``.
The rules come from the specification (``spec.rst``) and from "Behavioral IP
Specification and Integration Framework for High-Level Design Reuse"
(cited below as the reference), sections 3.7 and 4.3. Every figure below
is arithmetic on those rules unless it says it was measured.

Order of decisions
==================

========  ==========================  =========================================
step      parameter                   set from
========  ==========================  =========================================
1         BIN                         the converter's output word
2         N, BCOEFF                   the filter design and its tap precision
3         BACC                        BIN, BCOEFF and the taps (sum of abs(b_i))
4         BOUT, Qout                  the SQNR target and the downstream word
5         L                           N, the sample rate f_s and the clock f_clk
========  ==========================  =========================================

Supported ranges (the specification's limits; anything else stops
elaboration with a named missing module):

=========  ===================  =====================================
parameter  range                note
=========  ===================  =====================================
N          2 .. 256
BIN        2 .. 16              signed, [-1, 1), BIN-1 fraction bits
BCOEFF     2 .. 16              signed, [-1, 1), BCOEFF-1 fraction bits
BACC       BIN+BCOEFF .. 40
BOUT       2 .. min(32, BACC)
L          1 .. min(16, N)
=========  ===================  =====================================

Parameter dependencies
======================

The reference (section 3.7) states the derivation rules as dependencies:
BIN and N drive BACC, and BACC drives Qacc. In this core:

============  ==================  ==================================================
parameter     depends on          rule in this core
============  ==================  ==================================================
BIN           converter           converter bits; the reference's integrator
                                  example (section 4.4) is 8
N             filter design       taps from the tolerance scheme (firwin, remez, ...)
BCOEFF        filter design       taps quantized in [-1, 1), scale 2^(BCOEFF-1)
BACC          BIN, BCOEFF, N,     BACC >= BIN + bitlength(sum abs(b_i)), b_i as
              taps                integers; and BACC >= BIN + BCOEFF
Qacc          BIN, BCOEFF         accumulator fraction bits, BIN + BCOEFF - 2;
                                  BACC adds integer (guard) bits above them
BOUT          SQNR, downstream    see `Output width and Qout`_
Qout          BIN, BCOEFF, BOUT   BIN + BCOEFF - 1 - BOUT aligns [-1, 1) (the reset
                                  value of QOUT, 0 if negative)
L             N, f_s, f_clk       smallest L with ceil(N/L) <= floor(f_clk / f_s)
P, R          N, L                P = ceil(N/L), R = N - (P-1)*L
latency       N, L                P + K cycles, K = 6 + T (T = 0, 1 or 2 by L)
============  ==================  ==================================================

In the reference, Qacc = Bacc - 1 because its accumulator is read as a
[-1, 1) value. Here the binary point of the accumulator is fixed by the
product, so the same dependency shows up as the shift Qout that the output
takes from the accumulator.

Accumulator width
=================

The reference's dynamic-range rule (section 4.3) sizes the accumulator from
the dynamic range D = sum of abs(b_i) in [-1, 1) units: above the [-1, 1)
format of the product the accumulator needs G guard (integer) bits with
D < 2^G, about ceil(log2 D), so BACC = BIN + BCOEFF - 1 + G. The commit check
applies the exact integer form, with b_i the BCOEFF-bit taps:

.. math::

   \sum_{i=0}^{N-1} |b_i| < 2^{BACC-BIN}
   \quad\Longleftrightarrow\quad
   BACC \ge BIN + \mathrm{bitlength}\left(\sum_{i=0}^{N-1} |b_i|\right)

A set that fails is rejected and the active set stays. Two ways to choose:

=========================  ===========================================  =============
choice                     rule                                         defaults
=========================  ===========================================  =============
for known taps             BIN + bitlength(sum abs(b_i)), at least       20 (sets
                           BIN + BCOEFF                                  below)
any tap set is accepted    BIN + BCOEFF + floor(log2 N)                  25
=========================  ===========================================  =============

The second row follows from sum abs(b_i) <= N * 2^(BCOEFF-1), reached only
when every tap is -2^(BCOEFF-1). It stays within the limit of 40 over the
whole supported range (16 + 16 + 8 at N = 256). BACC = BIN + BCOEFF accepts
every set with D below 2.0.

At the defaults (BIN = 8, BCOEFF = 12, BACC = 24) the bound is 65536 LSBs, so
every set with D < 32 is accepted: 31 taps at -2048 and one at +2047 (65535)
passes, all 32 taps at -2048 (65536) is rejected. The three test sets of the
model's SQNR test (firwin lowpass, firwin bandpass, remez lowpass, N = 32)
have sums of 2932, 2794 and 3698 LSBs (D = 1.43, 1.36 and 1.81): 12 bits, so
BACC = 20 would hold them; 24 leaves four guard bits for other sets.

Output width and Qout
=====================

The output keeps the [-1, 1) format when Qout = BIN + BCOEFF - 1 - BOUT
(7 at the defaults: the product has BIN + BCOEFF - 2 = 18 fraction bits, the
output BOUT - 1 = 11). QOUT resets to that value. Writing k less multiplies
the output by 2^k before saturation, for example to restore the gain of a set
that was scaled by 2^-k to pass the bound; QOUT accepts 0 .. BACC-1.

BOUT follows from the SQNR. The reference's expression (section 4.3),
written for this core with S = sum of b_i^2 (taps in [-1, 1)), input step
q_in = 2^-(BIN-1) and output step q_out = 2^-(BOUT-1) at the aligning Qout:

.. math::

   SQNR = \frac{\sigma_x^2 \, S}
               {\frac{q_{in}^2}{12} S + \frac{q_{out}^2}{12}\left(1 - 2^{-2\,Qout}\right)}

The reference's exponent Bacc - Bout is the number of bits the output
rounding drops; in this core that is Qout. The ratio of the rounding term to
the input term is 4^(BIN-BOUT) / S: at the defaults, with S between 0.15 and
0.48 for the three test sets, the rounding term is 1/39 to 1/122 of the
input term and costs at most 0.11 dB. Each further output bit divides it by
four. With the input term dominant, a uniform input over the full scale gives
about 6.02 * BIN dB.

Predicted SQNR for the three test sets, white uniform input in [-0.5, 0.5)
(sigma_x^2 = 1/12), and the figure the bit-true model measures against a
double-precision ``lfilter`` reference (20,000 samples, fixed seed; the
model test requires agreement within 1 dB). These are model figures, not
RTL measurements.

=======================  ==============  ==============  ==============
set (N = 32, defaults)   predicted (dB)  model (dB)      S
=======================  ==============  ==============  ==============
firwin lowpass           42.07           42.30           0.226
firwin bandpass          42.04           42.11           0.154
remez lowpass            42.11           42.24           0.476
=======================  ==============  ==============  ==============

Choosing L from the sample rate
===============================

The reference's unfolding rule (end of section 4.3) asks for an unfolding
factor of at least ceil(N * T_mult / T_s). Here a lane does one multiply per
clock, so T_mult = 1/f_clk, and the core delivers one output every
P = ceil(N/L) cycles. The sustained rate must cover the sample rate:

.. math::

   \frac{f_{clk}}{\lceil N/L \rceil} \ge f_s
   \quad\Longleftrightarrow\quad
   L \ge \left\lceil \frac{N}{\lfloor f_{clk}/f_s \rfloor} \right\rceil

The reference's bound L >= ceil(N * f_s / f_clk) is the same when f_clk/f_s
is an integer; otherwise it can be one lane short because P is a whole number
of cycles (last row below). Take the smallest L that passes; a larger L only
adds lanes.

Worked at f_clk = 300 MHz (the specification's clock), K from T = 0 (L = 1),
1 (L <= 4), 2 (L > 4):

==============  ===  =========  ==========  ==  ===  ===========  ========  ===========
use             N    f_s        f_clk/f_s   L   P    f_clk/P      latency   lane use
                                                                  (cycles)  N/(L*P)
==============  ===  =========  ==========  ==  ===  ===========  ========  ===========
defaults        32   37.5 MS/s  8           4   8    37.5 MS/s    15        100 %
audio           32   48 kS/s    6250        1   32   9.375 MS/s   38        100 %
ragged pass     33   30 MS/s    10          4   9    33.3 MS/s    16        91.7 %
wide band       32   150 MS/s   2           16  2    150 MS/s     10        100 %
one per clock   16   300 MS/s   1           16  1    300 MS/s     9         100 %
long filter     256  1 MS/s     300         1   256  1.17 MS/s    262       100 %
non-integer     10   80 MS/s    3.75        4   3    100 MS/s     10        83.3 %
==============  ===  =========  ==========  ==  ===  ===========  ========  ===========

In the last row ceil(10 * 80 / 300) = 3 lanes give P = 4 and 75 MS/s, short
of 80 MS/s; floor(3.75) = 3 cycles per output needs L = ceil(10/3) = 4.
Latency is P + K cycles from the s_axis handshake of x(n) to the m_axis
handshake of y(n), with the engine idle and m_axis ready (50 ns for the
defaults at 300 MHz). At full rate a sample can also wait in the input
buffer for the previous output's passes.

Area and power
==============

Area grows with L (one BIN x BCOEFF multiplier and one BACC-bit accumulator
per lane, plus the adder tree) and with N * (BIN + 2 * BCOEFF) flop bits for
the sample buffer and the two tap banks, so the smallest L that meets f_s is
the cheapest core. Registers load only on issued passes, and with s_axis
idle and the pipeline drained no register changes, so a core clocked faster
than it needs spends the spare cycles without datapath switching.

Clock, reset and interface timing
=================================

The core has one clock, ``aclk``, and no clock-domain crossing: the three
interfaces must be synchronous to it. ``aresetn`` may be asserted at any
time; its release passes through the core's two-flop synchroniser, and the
ready outputs rise on the third rising edge after it. Every output comes
from a flop and no input reaches an output combinationally, so the core can
sit behind or in front of registered interconnect without a loop.

The layout set-up (``flow/fir/constraint.sdc``, run by ``make pnr``) assumes
at 300 MHz: at most 40 % of the cycle as input delay on every input and as
output delay on every output, and at least zero, 100 ps setup and 20 ps hold
clock uncertainty, inputs driven by a ``BUFx2_ASAP7_75t_R`` and 4 fF on
every output. The zero minimum stands for a neighbouring flop whose
clock-to-output, wire and hold requirement are nothing, so the hold checks
time every port path as laid out; it ignores the neighbour's own clock-tree
delay, and is pessimistic by that much. It costs hold buffers on the short
input paths (a handshake input reaches its flop through one or two gates,
while the clock reaches the flop through the tree). An integrator whose
interconnect needs more of the cycle, or who knows a larger minimum, changes
these figures there and reruns ``make pnr``.

At the defaults (``make pnr``) hold repair inserts 707 buffers, at 124
endpoints, and the worst setup path runs from an AXI4-Lite input through
its hold buffers into the slave's holding registers, with 1.1 ns to spare at
the slow corner. The worst hold slack of the port paths is +22 ps at the
fast corner and +100 ps at the slow one, from ``m_axis_tready`` into the
output buffer; into the outputs it is +132 ps at the fast corner and
+267 ps at the slow one.
