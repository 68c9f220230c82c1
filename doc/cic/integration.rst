=============================================
dovetail-fir: CIC decimator integration guide
=============================================

.. contents::
   :local:
   :depth: 1

This guide turns an integrator's figures (modulator rate and order, output
rate, band of interest, output word) into legal parameter values and
register settings of ``cic_top``, and shows how to design the droop
compensation on the FIR core. The rules come from the specification
(``spec.rst``). Every figure below is arithmetic on those rules, computed
with NumPy and SciPy, unless it says it was measured.

Order of decisions
==================

========  ==================  ================================================
step      choice              set from
========  ==================  ================================================
1         NCH                 channels sharing one stream; NCH x f_mod <= f_clk
2         R (RATE), RMAX      f_mod / f_out; RMAX the largest R the part needs
3         ORDER, D            alias rejection at the first alias band, the
                              modulator's order
4         BIN                 the modulator's output word (1 for a one-bit
                              stream)
5         BREG, BOUT, SHIFT   BREG follows; BOUT from the downstream word;
                              SHIFT per R (below)
6         compensation FIR    passband droop of sinc^ORDER
========  ==================  ================================================

Supported ranges (the specification's limits): ORDER 1..6, D 1..2, RMAX
2..4096, BIN 1..16, BOUT 2..32 and at most BREG, NCH 1..8.

Rates
=====

The block takes one input sample per clock, shared by the channels: with
f_clk = 300 MHz, NCH channels at modulator rate f_mod each need
NCH x f_mod <= 300 MS/s. Eight channels at 6.144 MHz use 49 MS/s. The
decimation ratio is

.. math::

   R = f_{mod} / f_{out}, \qquad 2 \le R \le RMAX

set at run time in RATE (only while disabled). RMAX is a parameter because
it sets the register width BREG; choose the largest ratio the product will
ever use, not the one of today's mode.

Response and alias rejection
============================

With x = f / f_mod, the normalised magnitude response of the cascade is

.. math::

   |H(f)| = \left| \frac{\sin(\pi x R D)}{R D \, \sin(\pi x)} \right|^{ORDER}

It has zeros at every multiple of f_out / D. After decimation the bands
k f_out +- f_b (k = 1, 2, ...) fold onto the band of interest [0, f_b], so
the attenuation that matters is the magnitude at k f_out - f_b, worst at
k = 1.

ORDER and the modulator
-----------------------

An L-th order sigma-delta modulator shapes its quantisation noise by
abs(1 - z^-1)^(2L): the noise density rises as f^(2L) towards f_mod / 2. The
sinc^ORDER zeros must fall faster than that rise around every k f_out, which
is the rule of thumb ORDER >= L + 1.

Worked example: a second-order one-bit modulator (L = 2, BIN = 1) at
f_mod = 6.144 MHz, band of interest f_b = 20 kHz, CIC to f_out = 192 kHz
(R = 32, D = 1), followed by a FIR stage. The shaped noise (one-bit
quantiser, levels +-1, noise power 1/3, NTF (1 - z^-1)^2), integrated over
the band of interest and over all R/2 alias bands after the CIC:

=====  ==============  ==============  ===========  ================  ======
ORDER  attenuation at  attenuation at  droop at     aliased noise vs  choice
       f_out - f_b     2 f_out - f_b   f_b          in-band noise
=====  ==============  ==============  ===========  ================  ======
2      37.7 dB         50.6 dB         0.31 dB      +14.9 dB          no
3      56.5 dB         75.9 dB         0.47 dB      -15.9 dB          yes
4      75.3 dB         101.2 dB        0.62 dB      -38.2 dB
=====  ==============  ==============  ===========  ================  ======

With ORDER = 2 the folded noise exceeds the in-band noise by 15 dB and sets
the SQNR; with ORDER = 3 it lies 16 dB below and costs about 0.1 dB. ORDER
= 4 buys little more and adds droop, BREG bits and area.

D = 2 doubles the boxcar length: the zeros move to multiples of f_out / 2,
which deepens the first alias band (57.9 dB at ORDER = 3 in the example)
but raises the droop at f_b to 1.89 dB. D = 1 is the usual choice; D = 2
suits a narrow band of interest (f_b well below f_out / 4).

Word widths: BREG and SHIFT
===========================

The integrators and combs are BREG bits and wrap by design:

.. math::

   BREG = BIN' + \lceil ORDER \cdot \log_2(RMAX \cdot D) \rceil,
   \qquad BIN' = BIN \ (BIN \ge 2), \quad BIN' = 2 \ (BIN = 1)

For a run-time R the comb output spans BREG'(R) = BIN' + ceil(ORDER *
log2(R*D)) bits: the DC gain is G = (RD)^ORDER. The shift that keeps the
input's full scale at the output's full scale is

.. math::

   SHIFT(R) = \max\left(0, \ BREG'(R) - BOUT\right)

which is the reset value of SHIFT for R = RMAX. When RD is a power of two,
G = 2^(ORDER log2 RD) exactly and the output keeps the input's [-1, 1)
format. Otherwise G falls short of 2^ceil(log2 G), and the output's full
scale is G / 2^ceil(log2 G), between one half and one (R = 48, ORDER = 3:
0.84, -1.5 dB); the compensation FIR below can absorb that factor in its
taps.

A one-bit stream is the word +-1 of a two-bit format, that is half of BIN'
full scale: with SHIFT(R) the modulator's +-1 reaches +-2^(BOUT-2). One bit
less of shift, SHIFT(R) - 1, maps +-1 to +-2^(BOUT-1): the positive end
then saturates by one LSB (and sets SAT), but a modulator is not driven to
its full scale and stays inside.

Worked example (continued): BIN = 1, ORDER = 3, D = 1, RMAX = 64 (the part
also runs R = 64 for 96 kHz), BOUT = 16.

==================  =============================  ==========
value               rule                           result
==================  =============================  ==========
BREG                2 + ceil(3 log2 64)            20
SHIFT reset         BREG - BOUT                    4
BREG'(32)           2 + 3 * 5                      17
SHIFT at R = 32     17 - 16, or 0 for +-1 to full  1 (or 0)
                    scale
DC gain at R = 32   32^3                           2^15
==================  =============================  ==========

Latency and delay
-----------------

The pipeline latency is 2*ORDER + 6 clock cycles from the last input sample
of a decimating frame to the first output word (12 cycles, 40 ns at
300 MHz, for ORDER = 3). The filter's own group delay is ORDER (RD - 1) / 2
input samples (46.5 samples, 7.6 us in the example), which dominates.

Droop compensation on the FIR core
==================================

sinc^ORDER droops across the band of interest (0.47 dB at 20 kHz in the
example). A FIR core after the CIC flattens it with an inverse-sinc
passband, and can at the same time start the rejection for a following
decimation stage. Design the taps at f_out:

.. code-block:: python

   import numpy as np
   from scipy import signal

   f_mod, R, D, ORDER = 6.144e6, 32, 1, 3
   f_out, f_b, f_stop, taps = f_mod / R, 20e3, 48e3, 31

   def cic(f):
       x = np.pi * np.maximum(f, 1e-6) / f_mod
       return np.abs(np.sin(x * R * D) / (R * D * np.sin(x))) ** ORDER

   # Inverse sinc over the passband as ten linear pieces, zero above f_stop.
   grid = np.linspace(0, f_b, 11)
   bands, desired = [], []
   for lo, hi in zip(grid[:-1], grid[1:]):
       bands += [lo, hi]
       desired += [1 / cic(lo), 1 / cic(hi)]
   bands += [f_stop, f_out / 2]
   desired += [0, 0]
   b = signal.firls(taps, bands, desired, weight=[1] * 10 + [30], fs=f_out)
   b_q15 = np.round(b * 2**15).astype(int)

``signal.remez`` gives an equiripple design from the same bands when each
passband piece is given its mid-band inverse gain (0.04 dB ripple and 65 dB
at 31 taps in the example); ``signal.firwin2`` with the inverse-sinc points
as its gain table also works but needs more taps for the same stopband.

Result of the firls design, quantised to 16-bit taps (Q15):

==========================================  =====================
figure                                      value
==========================================  =====================
taps (odd, symmetric)                       31
largest tap                                 11573 (0.353)
sum of abs(b_i)                             50205
CIC x FIR passband ripple, 0..20 kHz        +0.006 / -0.011 dB
FIR stopband from 48 kHz                    76.3 dB
DC gain of the taps                         1.0004
==========================================  =====================

FIR core parameters for it: N = 31, BIN = 16 (the CIC's BOUT), BCOEFF = 16,
BACC >= BIN + bitlength(sum abs(b_i)) = 16 + 16 = 32, so BACC = 32 (its
commit bound, sum abs(b_i) < 2^(BACC-BIN) = 65536, holds), BOUT = 16 and
Qout = BIN + BCOEFF - 1 - BOUT = 15. At f_out = 192 kHz one lane (L = 1,
31 cycles per output) is far faster than needed. The tap values:

::

   6, 28, 46, -2, -143, -239, -35, 481, 776, 132, -1346, -2167, -424, 4175,
   9316, 11573, 9316, 4175, -424, -2167, -1346, 132, 776, 481, -35, -239,
   -143, -2, 46, 28, 6

For another R, ORDER or D only the ``cic`` function changes: the design
follows the same droop formula. A non-power-of-two gain (see `Word widths:
BREG and SHIFT`_) is absorbed by scaling the taps by
2^ceil(log2 G) / G before quantising, within the FIR core's commit bound.

Run-time sequence
=================

1. With CTRL.ENABLE = 0 write RATE (R) and SHIFT (SHIFT(R)).
2. Write CTRL.ENABLE = 1; poll STATUS until ENABLED reads 1 (two cycles
   after the write, longer if a previous run still drains).
3. Stream frames of NCH samples with TLAST on channel NCH-1. Read STATUS
   for SAT and FRAME_ERR; write 1 to clear them.
4. To change R: write CTRL.ENABLE = 0, wait for the output frames still in
   flight, write RATE, enable again. Every integrator and comb restarts from
   zero, so the first ORDER*D output frames after an enable are the filter's
   start-up transient.
5. SHIFT may change while streaming; it applies from the next output frame.

Synthesis and timing
====================

Measured by ``make floorplan BLOCK=cic`` with the stock OpenROAD flow on
ASAP7 (``flow/cic/config.mk``; the widest set's parameters reach it by the
flow's ``VERILOG_TOP_PARAMS``), synthesis and floorplan only, 300 MHz,
with the 40 % input and output budgets of ``constraint.sdc``. Placement,
routing and the fast corner's hold were not run.

==========================================  ==============  ==============
figure                                      defaults        widest set
==========================================  ==============  ==============
ORDER, RMAX, D, BIN, BOUT, NCH              5, 64, 1,       6, 4096, 2,
                                            4, 24, 1        16, 32, 8
BREG                                        34              94
worst setup slack, slow corner (WC)         +1575 ps        +1575 ps
worst register-to-register slack, WC        +2388 ps        +1820 ps
its path                                    SHIFT to the    channel index,
                                            rounding add    8:1 multiplexer,
                                                            94-bit add, state
                                                            word (1.39 ns)
standard cells                              7,746           102,715
cell area                                   1,016 um^2      13,344 um^2
flops                                       1,044           15,941
==========================================  ==============  ==============

The worst path at both sets is an AXI4-Lite input into the shared slave's
register-port flops, under the 40 % input budget. The widest datapath path,
the integrator loop at NCH = 8 (multiplexer and 94-bit add), fits one
3.33 ns cycle with more than half of it to spare; at NCH = 1 the loop is the
same add without the multiplexer. The integrator add therefore needs no
split. At the widest set flops are 44 % of the area: every per-channel word
is a flop with a load enable and a clear. The register-to-register slack,
the flop count and the flops' share were read with OpenSTA from the same
floorplan database as ``make floorplan BLOCK=cic``.
