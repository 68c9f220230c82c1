=====================================================
dovetail-fir: half-band decimator integration guide
=====================================================

.. contents::
   :local:
   :depth: 1

This guide turns an integrator's figures (input rate, band of interest,
alias rejection, converter word, clock) into legal values of the six
parameters of ``hbd_top`` and into register contents. The rules come from
the block's specification ("dovetail-fir: polyphase half-band decimator")
and from "Behavioral IP Specification and Integration Framework for
High-Level Design Reuse" (cited below as the reference), sections 3.7, 4.1
and 4.3. Every figure below is arithmetic on those rules or was computed
with NumPy and SciPy by the script in `Design script`_; none is a
measurement of the RTL.

Order of decisions
==================

========  ==================  ==================================================
step      parameter           set from
========  ==================  ==================================================
1         NT                  the band of interest, the input rate and the alias
                              rejection (transition width, attenuation)
2         BCOEFF              the attenuation the quantised taps must keep
3         BIN, BOUT, QOUT     the converter word, the downstream word, the gain
4         BACC                BIN, BCOEFF and the taps; BIN + BCOEFF + 1 holds
                              every half-band design
5         L                   K, the input rate and the clock
6         stages              2^k = the decimation wanted; steps 1 to 5 per stage
========  ==================  ==================================================

Supported ranges (the specification's limits; anything else stops
elaboration with a named missing module):

=========  =====================  ============================================
parameter  range                  note
=========  =====================  ============================================
NT         7 .. 127, NT = 4K - 1  full filter length; K = (NT+1)/4 unique taps
BIN        2 .. 24                signed, [-1, 1), BIN-1 fraction bits
BCOEFF     2 .. 24                signed, [-1, 1), BCOEFF-1 fraction bits
BACC       BIN+BCOEFF+1 .. 56
BOUT       2 .. min(32, BACC)     signed, [-1, 1) at the reset QOUT
L          1 .. min(16, K)        MAC lanes
=========  =====================  ============================================

Parameter dependencies
======================

The reference (section 3.7) asks the provider of a block to state how each
parameter is derived from the others. In this block:

============  ==================  ==================================================
parameter     depends on          rule in this block
============  ==================  ==================================================
NT            f_in, band edge,    transition width D_f = 1/2 - 2 f_pass / f_in and
              rejection           the attenuation (`Band edges and NT`_)
K             NT                  (NT + 1) / 4 unique taps, one COEFF register each
BCOEFF        attenuation         quantised taps keep the float design's stopband
                                  (`Tap width`_)
BACC          BIN, BCOEFF, taps   BACC >= BIN + bitlength(S), S the commit sum; at
                                  least BIN + BCOEFF + 1
Qacc          BIN, BCOEFF         accumulator fraction bits, BIN + BCOEFF - 2
QOUT          BIN, BCOEFF, BOUT   BIN + BCOEFF - 1 - BOUT keeps [-1, 1) and the
                                  DC gain of one (reset value, 0 if negative)
L             K, f_in, f_clk      smallest L with max(2, ceil(K/L)) <=
                                  floor(2 f_clk / f_in)
P, R          K, L                P = ceil(K/L), R = K - (P-1) L
latency       K, L                P + 6 + T cycles, T = 1 (L <= 3), 2 (L <= 15),
                                  3 (L = 16)
============  ==================  ==================================================

Band edges and NT
=================

The reference (section 4.1) specifies a filter by its tolerance scheme:
pass and stop bands and the gains in each. A half-band decimator's scheme
is fixed by two numbers, the passband edge f_pass (the band of interest,
below f_in/4) and the rejection A in dB, because its band edges are
symmetric about f_in/4, the output's Nyquist frequency:

.. math::

   f_{stop} = \frac{f_{in}}{2} - f_{pass}, \qquad
   D_f = \frac{f_{stop} - f_{pass}}{f_{in}} = \frac{1}{2} - \frac{2 f_{pass}}{f_{in}}

(D_f is the transition width as a fraction of f_in), and the passband and
stopband ripples are equal (the amplitude responses at f and at
f_in/2 - f add up to one). Decimation by two folds the stopband
[f_stop, f_in/2] onto [0, f_pass], so A is the alias rejection over the band
of interest. The transition band folds onto itself: the output between
f_pass and f_in/4 carries aliases and is for a later stage to discard. A
rejection of A dB also bounds the passband ripple at
20 log10(1 + 10^(-A/20)) dB: 0.048 dB at 45 dB, 0.0009 dB at 80 dB.

Half-band design with ``scipy.signal.remez``: design a one-band filter g
of 2K taps (type II, so g has a zero at its Nyquist frequency) with unity
gain on [0, 2 f_pass] (g runs at half the rate, as G(z^2)), then
interleave it with zeros and put 1/2 in the middle: h[2i] = g[i]/2 and
h[2K-1] = 1/2. The equiripple optimum of g gives the
equiripple half-band filter, with every odd tap except the centre exactly
zero and the centre exactly one half, as the block requires
(``halfband()`` in `Design script`_).

Stopband attenuation A in dB of the float design, NT against the
transition width D_f:

=====  ======  ======  ======  ======  ======
NT     0.02    0.05    0.10    0.15    0.20
=====  ======  ======  ======  ======  ======
7      8.8     12.7    18.9    25.2    31.8
11     10.4    16.5    25.8    35.2    45.0
15     12.0    20.1    32.5    44.8    57.9
19     13.6    23.5    38.9    54.2    70.5
23     15.1    26.9    45.1    63.4    83.0
31     18.1    33.4    57.3    81.6    107.5
47     23.7    45.9    81.1    116.7   >140
63     29.0    58.0    104.4   >140    >140
95     39.2    81.5    >140    >140    >140
127    49.0    104.5   >140    >140    >140
=====  ======  ======  ======  ======  ======

Above about 40 dB the table follows Bellanger's estimate with equal
ripples, NT = (A - 10) / (15 D_f), to within a few taps: each four taps
(one more unique tap, K + 1) buy about 60 D_f dB, 6 dB at D_f = 0.1. Take
the smallest legal NT (7, 11, 15, ...) that meets A with a few dB to
spare, then check it after quantisation. At the defaults (NT = 23) and f_in = 300 MS/s a
transition of 0.1 f_in (pass band to 60 MHz, stop band from 90 MHz) gives
45 dB, and 0.2 f_in (to 45 MHz, from 105 MHz) gives 83 dB. Values above
140 dB lie beyond any tap width the block supports.

Tap width
=========

The taps are stored as BCOEFF-bit integers C_k = round(h[2k] 2^(BCOEFF-1)),
k = 0..K-1 (k = 0 the outermost tap). Rounding them raises the stopband
floor; attenuation in dB after quantisation (``coeff_words()``):

====================  ======  ======  ======  ======  ======  ======
design \\ BCOEFF       12      14      16      18      20      24
====================  ======  ======  ======  ======  ======  ======
NT = 23, D_f = 0.1    44.3    44.8    45.1    45.1    45.1    45.1
NT = 47, D_f = 0.1    54.7    67.5    73.7    80.1    80.7    81.1
NT = 63, D_f = 0.1    55.1    66.1    78.3    87.9    97.8    103.9
NT = 23, D_f = 0.2    59.2    69.0    78.2    80.7    82.8    83.0
NT = 31, D_f = 0.2    59.0    74.5    80.8    96.3    104.6   107.1
====================  ======  ======  ======  ======  ======  ======

The quantised taps top out near 55 dB at 12 bits, 80 to 95 dB at 18 and
100 dB at 20, about 5 to 6 dB per bit: the default BCOEFF = 18 keeps
designs up to about 80 dB within 1 to 2 dB; beyond that take 20 to 24
bits. The centre tap 1/2 is exact at every width.

DC gain, Qout and BOUT
======================

The product of a sample (BIN-1 fraction bits) and a tap (BCOEFF-1) has
BIN + BCOEFF - 2 fraction bits, and the output BOUT - 1, so

.. math::

   Qout = BIN + BCOEFF - 1 - BOUT

keeps the [-1, 1) format from input to output. This is the reset value of
QOUT (17 at the defaults; 0 if negative). With it, a filter whose taps sum
to one passes DC with unity gain: a constant full-scale input gives a
full-scale output. Writing QOUT one lower doubles the output before
saturation, one higher halves it.

The DC gain of a half-band filter is

.. math::

   H(0) = \frac{1}{2} + \frac{2 \sum_k C_k}{2^{BCOEFF-1}}
        = 1 + H(f_{in}/2)

one within the ripple of the design (0.9945 at NT = 23, D_f = 0.1). It is
exactly one only if the response is zero at f_in/2, which an equiripple
design does not have. Trimming the tap next to the centre so that
2 sum C_k = 2^(BCOEFF-2) forces it, and costs up to 6 dB of stopband
(45.1 dB to 39.3 dB at NT = 23, D_f = 0.1, BCOEFF = 18). Keep the design's
own gain unless the application needs the exact DC gain.

Headroom. An in-band signal keeps its amplitude, but the worst-case input
(signs matching the taps) reaches D = sum of abs(h_i) full scale, 1.2 to
1.8 for the designs above; a transient near full scale can therefore clamp
and set SAT. Keep the input below 1/D of full scale, or raise QOUT by one
and take the factor two downstream.

BOUT. With the reference's SQNR expression (section 4.3), the output
rounding term compares with the filtered input term as
4^(BIN-BOUT) / sum(h_i^2), and sum(h_i^2) is close to 1/2 for every
half-band filter (it passes half the band). For white input noise the
rounding costs 4.8 dB at BOUT = BIN, 1.8 dB at BIN + 1 and 0.5 dB at
BIN + 2. Between the stages of a cascade a word two bits wider than the
converter's keeps the losses small.

Accumulator width and the commit rule
=====================================

The reference's dynamic-range rule (section 4.3) sizes the accumulator from
D = sum of abs(h_i). The commit check applies it exactly, in tap LSBs, to
the full set (each unique tap twice, the centre once):

.. math::

   S = 2^{BCOEFF-2} + 2 \sum_{k=0}^{K-1} |C_k| < 2^{BACC-BIN}
   \quad\Longleftrightarrow\quad
   BACC \ge BIN + \mathrm{bitlength}(S)

S is D 2^(BCOEFF-1). A set that fails is rejected (STATUS.REJECTED) and the
active set stays. Three choices:

==============================  =========================================  ==========
choice                          rule                                       defaults
==============================  =========================================  ==========
the legal minimum               BIN + BCOEFF + 1: accepts every set with   35
                                D < 4, that is every half-band design
                                here (D = 1.2 .. 1.8)
for known taps                  BIN + bitlength(S), at least the minimum   35
every tap set is accepted       BIN + BCOEFF - 2 + bitlength(NT + 2)       37
==============================  =========================================  ==========

The last row follows from S <= 2^(BCOEFF-2) (1 + 4K), reached only when
every C_k is -2^(BCOEFF-1); it stays within the limit of 56 over the whole
range (24 + 24 - 2 + 8 = 54 at NT = 127). The default BACC = 40 is above it,
so at the defaults no set is ever rejected. At NT = 23, D_f = 0.1,
BCOEFF = 18 the words of `Programming sequence`_ give S = 198,490
(D = 1.51), 18 bits: BACC = 34 would hold them, and the minimum 35 does.

Choosing L from the clock and the input rate
============================================

One output needs K products (the pre-add halves the taps, the centre needs
none), two input samples and P = ceil(K/L) passes. The block takes at most
one sample per cycle, so one output every max(2, P) cycles. At output rate
f_in/2 and clock f_clk:

.. math::

   \frac{f_{clk}}{\max(2, \lceil K/L \rceil)} \ge \frac{f_{in}}{2}
   \quad\Longleftrightarrow\quad
   L \ge \left\lceil \frac{K}{\lfloor 2 f_{clk} / f_{in} \rfloor} \right\rceil,
   \quad f_{in} \le f_{clk}

The reference's unfolding rule (end of section 4.3), with K products per
output and T_mult = 1/f_clk, gives L >= ceil(K f_in / (2 f_clk)): the same
when 2 f_clk / f_in is an integer, one lane short otherwise, since P is a
whole number of cycles. Since P = 2 already takes one sample per cycle, L
above ceil(K/2) buys no rate: it only adds lanes. Worked at f_clk = 300 MHz
(lane use K / (L max(2, P))):

============  ===  ==  =========  ===========  ==  ==  =========  ========  ========
use           NT   K   f_in       2 f_clk      L   P   f_out max  latency   lane use
                                  / f_in                          (cycles)
============  ===  ==  =========  ===========  ==  ==  =========  ========  ========
defaults      23   6   300 MS/s   2            3   2   150 MS/s   9         100 %
L = K         23   6   300 MS/s   2            6   1   150 MS/s   9         50 %
lower rate    23   6   100 MS/s   6            1   6   50 MS/s    13        100 %
widest        127  32  300 MS/s   2            16  2   150 MS/s   11        100 %
mid           47   12  200 MS/s   3            4   3   100 MS/s   11        100 %
non-integer   39   10  180 MS/s   3.33         4   3   100 MS/s   11        83 %
audio         67   17  96 kS/s    6250         1   17  17.6 MS/s  24        100 %
============  ===  ==  =========  ===========  ==  ==  =========  ========  ========

In the non-integer row the reference's bound ceil(10 x 90 / 300) = 3 lanes
gives P = 4 and 75 MS/s, short of the 90 MS/s output; floor(3.33) = 3
cycles per output needs L = ceil(10/3) = 4. The L = K row shows the rule
above: six lanes give the same rate and latency as three. Latency is
P + 6 + T cycles from the s_axis handshake of the even sample x(2m) to the
m_axis handshake of y(m), with the engine idle and m_axis ready (30 ns at
the defaults); see the specification, section "Latency".

Cascading stages: decimation by 2^k
===================================

k blocks in a chain decimate by 2^k. Stage i (i = 1..k) runs at
f_i = f_in / 2^(i-1) in and f_i / 2 out. It must reject what folds onto the
final band of interest [0, f_band]: its passband edge is f_band and its
stopband edge f_i/2 - f_band, so

.. math::

   D_{f,i} = \frac{1}{2} - \frac{2 f_{band}}{f_i}

The transition band is relatively widest at the first, fastest stage and
narrowest at the last: NT shrinks from the output towards the input, the
long filter runs at the lowest rate, where each lane can serve more taps,
and the early stages, which must take the full input rate, are short. What one
stage leaves between f_band and its output's Nyquist frequency the next
stage removes. The chain's alias rejection is that of its weakest stage:
each alias band is removed by the stage at which it would fold (the other
stages may add to it, but are not counted). The passband ripples add up,
to about 0.001 dB at these rejections.

Two cascades, designed by the script (per stage the smallest NT whose
quantised taps reach the target). Audio, 384 kS/s to 48 kS/s (k = 3),
f_band = 20 kHz, 90 dB, BCOEFF = 20, f_clk = 300 MHz:

==============================  =========  =========  =========
figure                          stage 1    stage 2    stage 3
==============================  =========  =========  =========
input rate f_i                  384 kS/s   192 kS/s   96 kS/s
transition D_f                  0.396      0.292      0.083
NT (K)                          11 (3)     19 (5)     67 (17)
attenuation, quantised taps     101.8 dB   101.8 dB   91.3 dB
D = sum abs(h_i)                1.205      1.321      1.704
L, P                            1, 3       1, 5       1, 17
latency (cycles)                10         12         24
group delay (samples at f_i)    5          9          33
==============================  =========  =========  =========

Total: 46 cycles of pipeline latency (153 ns at 300 MHz) and 403.6 us of
group delay (155 input samples), almost all of it in the last stage. With
BIN = BOUT = 24 on every stage, BACC = 24 + 20 + 1 = 45 and
QOUT = 24 + 20 - 1 - 24 = 19.

Wide band, 300 MS/s to 75 MS/s (k = 2), f_band = 30 MHz, 80 dB,
BCOEFF = 18, f_clk = 300 MHz:

==============================  =========  =========
figure                          stage 1    stage 2
==============================  =========  =========
input rate f_i                  300 MS/s   150 MS/s
transition D_f                  0.300      0.100
NT (K)                          15 (4)     47 (12)
attenuation, quantised taps     86.8 dB    80.1 dB
D = sum abs(h_i)                1.281      1.620
floor(2 f_clk / f_i)            2          4
L, P                            2, 2       3, 4
latency (cycles)                9          11
group delay (samples at f_i)    7          23
==============================  =========  =========

Total: 20 cycles (66.7 ns) of latency and 176.7 ns of group delay. With a
16-bit converter: stage 1 BIN = 16, BOUT = 18, QOUT = 15; stage 2 BIN = 18,
BOUT = 16, QOUT = 19; BACC at the minimum, 35 and 37.

Stream handshake between stages. Connect m_axis of stage i straight to
s_axis of stage i+1 (TVALID, TREADY, TDATA), with BIN of stage i+1 equal to
BOUT of stage i: the TDATA widths are then equal and the sign extension of
stage i lands in the pad bits that stage i+1 ignores. No glue is needed:
every TVALID and TREADY comes from a flop, so the chain has no
combinational path through any block, and backpressure from the last
m_axis stalls every stage in turn without dropping or duplicating a sample.
Each stage has its own register window, tap set, commit and SAT bit. Reset
all stages together: each counts its phase from its own reset, and a
common reset makes the cascade output m the decimation of input sample
2^k m.

Rates and lanes per stage: stage i needs
max(2, P_i) <= floor(2^i f_clk / f_in). The bound doubles from stage to
stage, so a later stage serves more taps per lane (in the wide-band
example 12 taps on 3 lanes, against 4 taps on 2 lanes at the input
rate).
Latency: with idle engines and the last m_axis ready, the final y(m)
leaves on the edge sum_i (P_i + 6 + T_i) after stage 1 accepts x(2^k m),
since the m_axis handshake of one stage is the s_axis handshake of the
next. The filter's own group delay, sum_i (NT_i - 1)/2 samples at f_i,
dominates at audio rates.

Ports and reset
===============

All ports are synchronous to ``aclk``; the specification, section "Ports",
has the full list. No output depends combinationally on an input.

=======================  ======  ================================================
ports                    width   notes
=======================  ======  ================================================
aclk                     1       the only clock, 300 MHz at the specification's
                                 timing
aresetn                  1       active low, asserted asynchronously
s_axis_tvalid, _tready   1       input samples at f_in; TREADY from a flop
s_axis_tdata             SW      sample in bits BIN-1:0, pad bits ignored;
                                 SW = 8 ceil(BIN/8)
m_axis_tvalid, _tready   1       output samples at f_in/2; TVALID from a flop
m_axis_tdata             MW      sign-extended from BOUT bits;
                                 MW = 8 ceil(BOUT/8)
s_axil_*                 12, 32  AXI4-Lite slave: 12-bit byte address, 32-bit
                                 data, as the FIR core's; PROT ignored
=======================  ======  ================================================

No TLAST, TKEEP or TUSER: every input beat is one sample. The first sample
after reset is x(0), an even sample, and the phase then alternates on every
accepted sample, whatever the gaps and stalls: a source that skips or
repeats a sample shifts the decimation phase until the next reset.

``aresetn`` clears the sample history (all zero), the phase, both tap banks
(all zero), both Qout registers (the reset value), BUSY, REJECTED and SAT,
and drops every sample in flight. Its release passes through the block's
two-flop synchroniser: the ready outputs rise on the third rising edge
after ``aresetn`` rises. Until a set is committed the active taps are zero
and only the centre tap works: the block then outputs o(m-K)/2, the odd
phase delayed and halved, without filtering. Program the taps after every
reset.

Programming sequence
====================

Registers (byte offsets): STATUS 0x000 (bit 0 BUSY, bit 1 REJECTED, bit 2
SAT, write 1 to clear), COMMIT 0x004 (bit 0 START), QOUT 0x008,
COEFF[k] at 0x400 + 4k for k = 0..K-1 (BCOEFF-bit signed, read
sign-extended).

1. Write COEFF[0] .. COEFF[K-1] with C_0 .. C_(K-1), k = 0 the outermost
   tap, K-1 the tap next to the centre. The centre tap is fixed at 1/2 and
   has no register.
2. Write QOUT if the reset value (BIN + BCOEFF - 1 - BOUT) is not the one
   wanted; 0 .. BACC-1, anything else is answered SLVERR.
3. Write COMMIT = 1 (byte 0 strobed).
4. Poll STATUS until BUSY = 0. The check walks the K taps one a cycle (a
   rejection clears BUSY K+3 cycles after the COMMIT write); an accepted
   set then swaps in at the next output boundary, at once when the stream
   is idle or running, later while a full pipeline waits for m_axis.
5. Read REJECTED. 0: the new set is active from the first output whose even
   sample is admitted on or after the swap (specification, section "Swap
   point"). 1: S reached 2^(BACC-BIN); the old set is still active, and the
   shadow still holds the rejected words. Every half-band design has D
   below 4, which even the minimum BACC accepts, so a rejected set is not
   one for this BCOEFF: check its scaling. The words cannot be scaled down
   to pass, since the centre tap stays 1/2; a set that really needs more
   range needs a wider BACC.

While BUSY, writes to COEFF, QOUT and COMMIT get SLVERR and change nothing:
check BRESP, or poll BUSY before writing. STATUS writes are always accepted;
read STATUS now and then for SAT and write 0x4 to clear it.

Worked at the defaults with the NT = 23, D_f = 0.1 design of the script
(BCOEFF = 18; QOUT stays at its reset value 17):

=========  ==============  ========  ===========
register   offset          value     32-bit word
=========  ==============  ========  ===========
COEFF[0]   0x400           -945      0xFFFFFC4F
COEFF[1]   0x404           1784      0x000006F8
COEFF[2]   0x408           -3446     0xFFFFF28A
COEFF[3]   0x40C           6370      0x000018E2
COEFF[4]   0x410           -12645    0xFFFFCE9B
COEFF[5]   0x414           41287     0x0000A147
COMMIT     0x004           1         0x00000001
=========  ==============  ========  ===========

then STATUS reads 0x0 (BUSY and REJECTED clear) once the swap is done.

Design script
=============

Every table above comes from this script (NumPy and SciPy, a couple of
seconds). ``halfband()`` is the design of `Band edges and NT`_,
``coeff_words()`` gives the COEFF register values, ``taps_of()`` the full
tap set the block applies (for a float reference, for example with
``scipy.signal.lfilter`` followed by keeping samples 0, 2, 4, ...), and
``smallest_nt()`` the choice per stage.

.. code-block:: python

   import numpy as np
   from scipy import signal


   def halfband(nt, trans):
       """Taps h[0..nt-1] (nt = 4K-1) of a half-band filter whose transition band
       is trans * f_in wide and centred on f_in/4."""
       k = (nt + 1) // 4
       f_pass = (0.5 - trans) / 2  # passband edge; the stopband edge is 0.5 - f_pass
       g = signal.remez(2 * k, [0, 2 * f_pass], [1], fs=1, maxiter=100)
       h = np.zeros(nt)
       h[0::2] = g / 2  # the 2K even taps, symmetric
       h[2 * k - 1] = 0.5  # the centre tap
       return h


   def stopband_db(h, trans):
       """Worst attenuation over the stopband [0.5 - f_pass, 0.5] * f_in."""
       f_pass = (0.5 - trans) / 2
       _, resp = signal.freqz(h, worN=np.linspace(0.5 - f_pass, 0.5, 4001), fs=1)
       return -20 * np.log10(np.abs(resp).max())


   def coeff_words(h, bcoeff):
       """COEFF[0..K-1] = h[0], h[2], .., h[2K-2] as BCOEFF-bit integers."""
       k = (len(h) + 1) // 4
       return np.round(h[0:2 * k:2] * 2.0**(bcoeff - 1)).astype(int)


   def taps_of(words, bcoeff):
       """The full tap set that the block applies for the words C_k."""
       k = len(words)
       h = np.zeros(4 * k - 1)
       h[0::2] = np.concatenate([words, words[::-1]]) / 2.0**(bcoeff - 1)
       h[2 * k - 1] = 0.5
       return h


   def smallest_nt(trans, atten_db, bcoeff):
       """Smallest legal NT whose quantised taps reach atten_db, and its words."""
       for nt in range(7, 128, 4):
           try:
               words = coeff_words(halfband(nt, trans), bcoeff)
           except ValueError:  # remez did not converge: far more than needed
               continue
           if stopband_db(taps_of(words, bcoeff), trans) >= atten_db:
               return nt, words
       return None, None


   # Table 1: attenuation of the float design, NT against the transition width.
   for nt in (7, 11, 15, 19, 23, 31, 47, 63, 95, 127):
       row = []
       for trans in (0.02, 0.05, 0.1, 0.15, 0.2):
           try:
               atten = stopband_db(halfband(nt, trans), trans)
               row.append("%6.1f" % atten if atten < 140 else "  >140")
           except ValueError:
               row.append("  >140")
       print(nt, " ".join(row))

   # Table 2: attenuation after quantising the taps to BCOEFF bits.
   for nt, trans in ((23, 0.1), (47, 0.1), (63, 0.1), (23, 0.2), (31, 0.2)):
       h = halfband(nt, trans)
       print(nt, trans, " ".join("%6.1f" % stopband_db(taps_of(coeff_words(h, b), b), trans)
                                  for b in (12, 14, 16, 18, 20, 24)))

   # Exact DC gain: trim the tap next to the centre so that 2 * sum(C_k) = 2^(BCOEFF-2).
   words = coeff_words(halfband(23, 0.1), 18)
   trimmed = words.copy()
   trimmed[-1] += (2**16 - 2 * words.sum()) // 2
   print(words, stopband_db(taps_of(words, 18), 0.1), stopband_db(taps_of(trimmed, 18), 0.1))

   # Cascades: per stage the smallest NT that rejects what folds onto [0, f_band].
   for f_in, f_band, atten_db, bcoeff, stages in ((384e3, 20e3, 90, 20, 3),
                                                   (300e6, 30e6, 80, 18, 2)):
       for stage in range(stages):
           rate = f_in / 2**stage
           trans = 0.5 - 2 * f_band / rate
           nt, words = smallest_nt(trans, atten_db, bcoeff)
           dyn = 0.5 + 2 * np.abs(words).sum() / 2.0**(bcoeff - 1)
           print(stage + 1, rate, round(trans, 4), nt,
                 round(stopband_db(taps_of(words, bcoeff), trans), 1), round(dyn, 3))

Clock, timing, area and power
=============================

The block has one clock, ``aclk``, and no clock-domain crossing: the three
interfaces must be synchronous to it. Each pipeline stage holds at most one
multiply or two BACC-wide adds, for 300 MHz on ASAP7 at the slow corner;
the layout settings are in ``flow/hbd/``. The floorplan was run
(``make floorplan BLOCK=hbd``: synthesis and floorplan only, setup at the slow
corner); its figures stand in the README, section "Companion blocks: measured
figures", not in this guide. Placement, routing and hold were not run.

Area grows with L (one (BIN+1) x BCOEFF multiplier and one BACC-bit
accumulator per lane, plus the adder tree over L+1 sums) and with the flop
arrays: the even buffer 2K x BIN, the odd line K x BIN and the two tap banks
K x BCOEFF. The smallest L that meets f_in is the cheapest block. Every
datapath register loads only with valid data, lanes past the ragged last
pass hold, and with s_axis idle and the pipeline drained no register
changes, so a block clocked faster than it needs spends the spare cycles
without datapath switching.
