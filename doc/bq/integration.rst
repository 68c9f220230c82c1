==============================================
dovetail-fir: biquad cascade integration guide
==============================================

.. contents::
   :local:
   :depth: 1

This guide turns an integrator's figures (converter width, filter order and
tolerance scheme, noise target, sample rate, clock) into legal values of the
seven parameters of ``bq_top`` and into register contents. The rules come
from the specification (``spec.rst``) and from "Behavioral IP Specification
and Integration Framework for High-Level Design Reuse" (cited below as the
reference), sections 4.1 to 4.3: equation 1 of section 4.1 is the recursive
filter this block computes, one second-order piece at a time. Every figure
below is arithmetic on those rules unless it says it was measured; measured
figures come from a bit-true Python run of the recursion in the
specification against SciPy, not from the RTL.

Order of decisions
==================

========  ==========================  =========================================
step      parameter                   set from
========  ==========================  =========================================
1         BIN                         the converter's output word
2         NSEC, SECTIONS              the filter order: ceil(order / 2)
3         section order, scaling      the sos design (below)
4         BCOEFF                      the pole radii and the tolerance scheme
5         BDATA                       the noise target and the noise gains
6         BACC                        BDATA + BCOEFF + 2, always enough
7         BOUT                        the downstream word
8         L                           SECTIONS, the sample rate and the clock
========  ==========================  =========================================

Supported ranges (the specification's limits; anything else stops
elaboration with a named missing module):

=========  ========================  ========================================
parameter  range                     note
=========  ========================  ========================================
NSEC       1 .. 8                    sections built; SECTIONS picks 1..NSEC
BIN        2 .. BDATA                signed, [-1, 1)
BCOEFF     4 .. 24                   signed, two integer bits, [-2, 2)
BDATA      8 .. 32                   section data and history word
BACC       BDATA+BCOEFF+2 .. 64
BOUT       2 .. BDATA                signed, [-1, 1)
L          1 .. NSEC                 MAC engines
=========  ========================  ========================================

Parameter dependencies
======================

The reference (section 4.2) lists the functional parameters of a filter
block (coefficients and their coding Qcoeff, Bin, Bout, Bacc) and the SQNR
that they decide together; section 4.3 derives them for a direct-form FIR.
For this cascade:

============  ==================  ==================================================
parameter     depends on          rule in this block
============  ==================  ==================================================
BIN           converter           converter bits
SECTIONS      filter design       ceil(order / 2); an odd order leaves a first-order
                                  section (b2 = a2 = 0)
BCOEFF        pole radii,         F = BCOEFF - 2 fraction bits; enough LSBs between
              tolerances          the poles and the stability triangle, and the
                                  response within the tolerance scheme
BDATA         noise target,       BDATA >= BOUT + ceil(log2(sum of noise gains) / 2)
              noise gains         + 1 puts the section rounding below the output
                                  rounding
BACC          BDATA, BCOEFF       BDATA + BCOEFF + 2: five products cannot wrap, for
                                  any coefficients; no commit bound is needed
SHIFT[s]      coefficient scale   free per section, 0 .. BACC-1; F (unity) unless
                                  a section needs more fraction bits or more range
                                  (below); the commit check tests each section at
                                  its own SHIFT
BOUT          downstream word     the output keeps the [-1, 1) alignment
L             SECTIONS, f_s,      smallest L with 5 * ceil(SECTIONS / L) <=
              f_clk               floor(f_clk / f_s)
latency       SECTIONS            5 * SECTIONS + 8 cycles, whatever L
============  ==================  ==================================================

The accumulator here never needs the reference's dynamic-range rule
(section 4.3): every operand is a BDATA-bit word and every coefficient lies in
[-2, 2), so five products are bounded whatever the coefficients, and BACC =
BDATA + BCOEFF + 2 (the legal minimum) is the right value. Wider BACC buys
nothing. Overflow moves instead to the section outputs, which saturate at
BDATA bits (sticky STATUS.SAT): that is what scaling, below, prevents.

Section order and scaling of a SciPy design
===========================================

``scipy.signal.butter``, ``cheby1`` and ``ellip`` with ``output='sos'`` give
rows ``[b0, b1, b2, 1, a1, a2]``. Write COEFF[s][0..4] = b0, b1, b2, a1, a2
of row s, quantized to round(c * 2^F); the a coefficients go in with the
sign SciPy gives them (the block subtracts a1 y(n-1) and a2 y(n-2)).

Order. SciPy's pairing puts the poles closest to the unit circle in the last
row (in the example below the pole radii run 0.781, 0.875, 0.949, 0.987).
Keep that order: the high-Q section, whose own noise gain and peak gain are
largest, comes last, where its output is the cascade output and no later
section amplifies its rounding noise further.

Scaling. SciPy puts the whole gain into the first row (b of 0.0038 in the
example), which leaves the first sections' outputs tiny and the later ones
close to overflow (the high-Q sections peak far above 1 on their own). Move
gain between rows: for s = 0 .. S-2, divide row s's b by the peak over
frequency of the cascade response up to section s, and multiply row s+1's b
by the same factor. Every section output then peaks at 1.0 for a sinusoid of
full scale (L-infinity scaling), the overall response is unchanged, and the
b coefficients usually shrink. A set whose b still does not fit [-2, 2)
needs one more step of this kind (peak 0.5 instead of 1.0 for that section
and a gain of 2 later), not a change of SHIFT.

Headroom. L-infinity scaling is exact for sinusoids; a broadband input can
exceed it by the ratio of the L1 norm to the peak of the response. Scale the
cascade input down (or take a peak of 0.5 for the middle sections) where the
stimulus is not narrowband; the cost is one bit of SQNR per halving.

SHIFT. All five coefficients of section s are read at the scale 2^SHIFT[s]:
the block computes y = (b x - a y) / 2^SHIFT with the stored integers, so a
SHIFT other than F changes the implied a0 of the section, not only its gain.
Quantize a row for its SHIFT: COEFF = round(c * 2^SHIFT). SHIFT may be chosen
freely for each section (0 .. BACC-1): the commit check tests each section's
poles at that section's own scale, a1 = A1 / 2^SHIFT and a2 = A2 / 2^SHIFT,
exactly in integers, so an accepted set is stable whatever its SHIFTs, and a
rejected set has a section whose quantized poles, read at the SHIFT written,
lie on or outside the unit circle. What the choice means:

* SHIFT = F (the reset value): coefficients in [-2, 2), the whole range a1
  needs for poles near z = 1 (a1 toward -2). The usual choice; do gain with
  the b coefficients as above.
* SHIFT = F + k, k > 0: k more fraction bits, coefficients in [-2^(1-k),
  2^(1-k)). A finer pole grid for a section whose a1 fits: SHIFT = F + 1
  takes abs(a1) < 1 (for a pole pair of radius r at angle theta, a1 = -2 r
  cos(theta): r abs(cos(theta)) < 1/2) and every stable a2. From SHIFT =
  BCOEFF + 1 on every storable pair has abs(a1), abs(a2) <= 1/4 and the
  check accepts it.
* SHIFT = F - k, k > 0: k fewer fraction bits, coefficients in [-2^(1+k),
  2^(1+k)): room for a section gain above 2 in the b coefficients, on a
  coarser pole grid. a2 must still lie in (-1, 1), so abs(A2) < 2^SHIFT; the
  check rejects anything else. SHIFT = 0 accepts only a1 = a2 = 0, a section
  without feedback.

A rejected set is mended in its coefficients or its SHIFT: the verdict is
the pole condition of exactly the numbers the engines would use.

Coefficient width
=================

The stability triangle abs(a2) < 1, abs(a1) < 1 + a2 is the commit check's rule;
the distance of a pole pair from its edge, in LSBs of 2^-F (2^-SHIFT at
another SHIFT), says how coarse the coefficients may be. For the example below (8th-order elliptic, 0.5 dB
ripple, 60 dB stopband, edge at 0.25 of Nyquist, scaled as above):

=======  ===================  ===============  ==================  ================
BCOEFF   passband ripple      stopband         largest pole        1 - a2, last
         (dB, design 0.5)     (dB, design 60)  radius              section (LSB)
=======  ===================  ===============  ==================  ================
10       1.128                60.2             0.98623             7
12       0.662                60.0             0.98722             26
14       0.534                59.9             0.98722             104
16       0.510                60.0             0.98719             417
18       0.502                60.0             0.98718             1669
=======  ===================  ===============  ==================  ================

Frequency-response figures from ``freqz`` of the quantized rows. BCOEFF =
14 meets a 0.55 dB ripple budget; 18 (the default) is within 0.002 dB of the
design. Narrower bands push the poles closer to z = 1 (a1 toward -2, a2
toward 1), where a1 needs the full [-2, 2) range and each halving of the
bandwidth costs about two more bits.

Data width and the noise of the rounding points
===============================================

There are three rounding points, each adding white noise of q^2 / 12 where
q is the step of its word:

* the section round at BDATA bits, q_d = 2^-(BDATA-1), once per section. In
  direct form I the error enters at y_s and passes through the section's own
  poles and every later section: its noise gain is G_s = sum over n of
  g_s(n)^2, g_s the impulse response of (1 / A_s) * H_(s+1) * ... * H_(S-1);
* the output round at BOUT bits, q_o = 2^-(BOUT-1), noise gain 1;
* the input word itself, q_in = 2^-(BIN-1), through the whole filter, gain
  sum of h(n)^2.

The reference's SQNR expression (section 4.3) is the same bookkeeping for a
FIR: signal power over the input term plus the output rounding term. For the
cascade:

.. math::

   SQNR = \frac{P_{signal}}
               {\frac{q_{in}^2}{12} \sum h^2 + \frac{q_d^2}{12} \sum_s G_s
                + \frac{q_o^2}{12}}

In the example the noise gains are 30.1, 48.0, 69.0 and 39.6 (sum 186.7, 22.7
dB, 3.8 bits): the section rounding costs about four bits against a rounding
at the output alone, and BDATA = BOUT + 4 makes the two equal. Predicted
figures for a sine of amplitude 0.5 in the passband (P_signal = 0.125),
BIN = BOUT = 16; at BDATA = BOUT the output is not rounded (D = 0). Measured
figures come from the bit-true model of ``tests/bq/model``, which the
top-level tests hold bit-exact to the RTL; no make target runs this
measurement. The run: the rows of the worked example, SHIFT = 16, BACC =
BDATA + 20; input x(n) = round(2^15 * 0.5 * sin(pi f n)), n = 0 .. 19,999,
with the tone f a fraction of Nyquist; reference ``sosfilt`` of the same
integer input with the same quantized coefficients, so the input term is not
in the measured figure; SQNR = 0.125 over the mean square of the output
error, counted from sample 1000 on (the impulse response stays below 10^-6
of its peak from sample 914):

======  ============  ===========  ==========  =============  ========  ========  ========
BDATA   section term  output term  input term  predicted      measured  measured  measured
        (dB)          (dB)         (dB)        SQNR without   f = 0.05  f = 0.13  f = 0.21
                                               input (dB)     (dB)      (dB)      (dB)
======  ============  ===========  ==========  =============  ========  ========  ========
16      -78.4         none, D = 0  -107.3      69.4           64.5      68.3      68.8
20      -102.5        -101.1       -107.3      89.7           85.8      88.2      89.2
24      -126.6        -101.1       -107.3      92.1           91.7      92.2      92.4
======  ============  ===========  ==========  =============  ========  ========  ========

With BDATA = BOUT the section term is the whole error, 23 dB above the
output term of the wider rows; four bits more bring it level with the output
rounding and eight bits (the default 24) make the output word the only limit.
The rule in the dependency table, BDATA >= BOUT + ceil(log2(sum G_s) / 2) +
1, gives 16 + 4 + 1 = 21 bits here. Higher-Q designs have larger noise gains:
compute them for the actual rows.

The prediction takes every rounding error as white. A tone of short period
breaks that: the cascade settles into a state that repeats with the tone,
and the rounding errors put their power on the tone's harmonics, weighted by
the noise transfer there instead of by its average. At f = 0.05 (period 40
samples) the fifth harmonic falls on the last section's poles (0.251 of
Nyquist), where 1 / A_3 gains 34.8 dB against its average G_3 of 16.0 dB;
that line carries 80 % of the section noise at the output at BDATA = 16 and
93 % at 20. The tones therefore lie 0.5 to 4.9 dB under the prediction where
the section term counts (BDATA 16 and 20) and within 0.4 dB of it at 24,
where the output round dominates. Over f = 0.01 .. 0.24 in steps of 0.01 the
figures span 64.5 .. 74.0, 85.8 .. 92.5 and 90.0 .. 93.5 dB at BDATA = 16,
20 and 24 (the low end at 24, f = 0.10, is the output round's own error,
2.0 dB above q_o^2 / 12). A tone that does not repeat within the run (f =
0.1111) measures 69.6, 89.7 and 92.1 dB, and the uniform random input of the
top-level float-reference test (butter, cheby1 and ellip designs, ``make
test``) holds the error power within 0.15 dB of the prediction at every
top-level parameter set.

Zero input decays to zero unless a rounding limit cycle persists: with
rounding half up in direct form I a high-Q section can keep a small
oscillation going after the input stops. In the example (BDATA = 24) the
bit-true model of ``tests/bq/model`` was run on 20 bursts of 500 uniform
random integers in [-16384, 16384], each from a zero history (NumPy
``default_rng`` seeds 1000 to 1019) and followed by 20,000 zeros; no make
target runs this. Over the last 5,000 zeros the section outputs stayed
within 5, 6, 5 and 18 BDATA LSBs, the last section oscillating with period 8
at its pole frequency, and the output was exactly 0 from the 656th zero on.
200 bursts (seeds 1000 to 1199) raise the last section's figure to 34, and
to 41 at full scale. Such a limit cycle lies more than 2.6 bits under the
output LSB (256 BDATA LSBs at D = 8), below the half LSB that the output
rounding removes; this is a measurement, not a bound. With BDATA = BOUT = 16
the same 20 bursts leave a limit cycle of up to 22 LSBs at the output, and
with BDATA = 20 one of plus or minus 1 LSB.

Choosing L from the sample rate
===============================

An engine issues five products a section and serves ceil(SECTIONS/L)
sections a sample, so the block sustains one output every 5 * ceil(SECTIONS /
L) cycles. The reference's unfolding rule (section 4.3) reads here: the
cycles per sample must fit the clock,

.. math::

   5 \left\lceil \frac{SECTIONS}{L} \right\rceil \le
   \left\lfloor \frac{f_{clk}}{f_s} \right\rfloor

Take the smallest L that passes; more engines only add area. The fastest
rate is one sample every 5 cycles, 60 MS/s at 300 MHz, with L = SECTIONS.
Latency is 5 * SECTIONS + 8 cycles from the s_axis handshake to the m_axis
handshake with the block idle and m_axis ready, whatever L.

Worked at f_clk = 300 MHz (the specification's clock):

==============  ========  =========  ==========  ==  =====  ===========  =========
use             SECTIONS  f_s        f_clk/f_s   L   frame  rate         latency
                                                     (cyc)                (cycles)
==============  ========  =========  ==========  ==  =====  ===========  =========
audio           4         48 kS/s    6250        1   20     15 MS/s      28
decimated SD    4         4 MS/s     75          1   20     15 MS/s      28
defaults        4         15 MS/s    20          1   20     15 MS/s      28
wider band      4         20 MS/s    15          2   10     30 MS/s      28
wider band      8         20 MS/s    15          3   15     20 MS/s      48
fast            4         40 MS/s    7           4   5      60 MS/s      28
fastest         8         60 MS/s    5           8   5      60 MS/s      48
==============  ========  =========  ==========  ==  =====  ===========  =========

With NSEC built larger than SECTIONS, the rate follows the active SECTIONS:
a block built with NSEC = 8 and L = 2 runs 5 * ceil(4/2) = 10 cycles a sample
when SECTIONS = 4. When L does not divide SECTIONS the last used engine has
fewer sections and idles (held) for the rest of its frame. An accepted
commit with more than one engine in use drains the cascade before its swap:
one gap of up to (E-1) * 5 * ceil(SECTIONS/L) cycles at full load, E the
engines in use (the input buffer absorbs two samples; s_axis_tready drops for
the rest).

Area
====

Area grows with L: each engine has two BDATA x ceil(BCOEFF/2) multipliers,
a BACC+1-bit accumulator, the round stage and its own history, and the
active bank is L * ceil(NSEC/L) * 5 * BCOEFF flop bits. Figures of
``make floorplan BLOCK=bq`` on the stock ASAP7 flow: cells and area after
synthesis, and the register-to-register setup slack at the slow corner, read
with OpenSTA from the same run's floorplan database (before placement):

===================================  ======  =========  =====================
parameter set                        cells   area       worst setup slack,
                                             (um^2)     register paths (ps)
===================================  ======  =========  =====================
defaults (NSEC 4, L 1, 16/18/24/48)  13,537  1,753      +1,963
NSEC 8, L 8, 24/24/32/64/32          84,747  10,600     +1,495
===================================  ======  =========  =====================

The README's floorplan row counts the floorplan database instead: at the
defaults 15,359 cells and 1,822 um^2, the synthesised netlist plus the tie,
end-cap and tap cells that the floorplan step adds, and +1,586 ps over every
path that ends at a register or an output port (the worst path starts at
s_axil_wvalid, so the constraints' input-port budget sets that figure).

The smallest L that meets the sample rate is the cheapest block. With s_axis
idle no datapath register toggles, so a block clocked faster than it needs
burns little beyond its clock tree and leakage.

Worked example
==============

A sigma-delta front end delivers 16-bit samples at 4 MS/s into a channel
filter: an 8th-order elliptic lowpass, 0.5 dB ripple, 60 dB stopband from
0.3 of Nyquist, edge at 0.25 of Nyquist, 16-bit output, at least 88 dB SQNR
for a half-scale tone.

1. BIN = 16, BOUT = 16.
2. Order 8: SECTIONS = 4, NSEC = 4 (build 8 if the same block must also
   take a 16th-order set later).
3. ``sos = ellip(8, 0.5, 60, 0.25, output='sos')``; keep SciPy's order;
   L-infinity scaling as above gives rows with abs(b) at most 1.012.
4. BCOEFF = 18 (F = 16): quantized, the rows are (b0, b1, b2, a1, a2)
   (2120, 2067, 2120, -99168, 39940), (16409, -12594, 16409, -95117, 50190),
   (38672, -45439, 38672, -91941, 59064), (51927, -66326, 51927, -91294,
   63867); the last section is 1669 LSBs inside the triangle, and the check
   accepts the set.
5. Noise gains sum to 186.7; 88 dB asks for the section term below about
   -100 dB. BDATA = 20 predicts 89.7 dB but measures 85.8 dB on the tone at
   0.05 of Nyquist (88.2 and 89.2 at 0.13 and 0.21): not enough. Take 24
   (92.1 predicted; 91.7, 92.2 and 92.4 measured, at worst 90.0 over the
   tone sweep), which also leaves margin for higher-Q sets.
6. BACC = 24 + 18 + 2 = 44 (the default 48 also works, with four idle bits).
7. SHIFT[s] = 16 for every section (the reset value).
8. floor(300 / 4) = 75 cycles a sample: L = 1 (20 cycles, 15 MS/s headroom);
   latency 28 cycles, 93.3 ns.

Register sequence: write SECTIONS = 4, SHIFT[0..3] = 16, the twenty COEFF
words, then COMMIT = 1; poll STATUS until BUSY = 0 and check REJECTED = 0.
The new set takes effect on the first sample admitted at or after the swap;
a SECTIONS change also clears every section's history.
