=============================================
ogc: integration guide
=============================================

.. contents::
   :local:
   :depth: 1

This guide turns a converter's measured offset and gain error into OFFSET
and GAIN register values, places the block in a decimation chain and shows
how the built-in calibration measures the offset. The rules come from the
specification (``spec.rst``); every figure below is arithmetic on those
rules.

Parameters
==========

=========  ============  ===============================================
parameter  range         set from
=========  ============  ===============================================
NCH        1 .. 8        interleaved channels of the stream at this point
BIN        2 .. 24       the word of the filter stage in front
BGAIN      4 .. 24       the gain resolution needed: 2^-(BGAIN-2)
BOUT       2 .. 32       the word the next stage takes; BOUT >= BIN keeps
                         the input resolution
=========  ============  ===============================================

The block takes and delivers one sample per cycle, so the aggregate rate
NCH * f_s may reach the clock rate (300 MS/s at 300 MHz). The latency is 4
cycles at every parameter set.

Gain resolution: GAIN has BGAIN-2 fraction bits, so a correction factor is
set to within half of 2^-(BGAIN-2). To correct a gain to a relative
accuracy d, choose BGAIN >= 2 + log2(1/d): the default 18 gives 1.5e-5
(0.0015 %), and 24 gives 2.4e-7. The range [-2, 2) corrects converter gains
above 0.5 and inverts the polarity with a negative GAIN.

Output width: the correction requantizes (round half up) to BOUT bits. With
BOUT = BIN the requantization adds at most half an input LSB; BOUT = BIN+2
keeps it a quarter LSB below the converter's own quantization, at the cost
of two bits in the next stage.

From measurements to register values
====================================

The block computes ``y = (x - OFFSET) * GAIN`` per channel, the subtraction
first. Model the converter (and every linear stage in front of the block) as

.. math::

   x = g \cdot s + o

where s is the ideal sample, g the gain (1 + gain error) and o the offset,
both measured at the block's input in input LSBs. The correction is then

.. math::

   OFFSET = \mathrm{round}(o), \qquad
   GAIN = \mathrm{round}\left(\frac{2^{BGAIN-2}}{g}\right)

OFFSET is BIN+1 bits wide, so offsets up to the full input range in either
direction (-2^BIN .. 2^BIN-1 LSBs) can be removed.

* An offset measured in volts at the converter output converts with the
  LSB size: with the [-1, 1) input spanning -V_FS .. +V_FS, one input LSB is
  2 V_FS / 2^BIN and o = o_V * 2^BIN / (2 V_FS).
* An offset referred to the converter input (before its gain error) is
  multiplied by g first: o = g * o_in.
* A gain error given in percent: g = 1 + e/100; a gain given as the
  measured full-scale code: g = code_measured / code_ideal.

Worked example
--------------

A 16-bit converter (BIN = 16) spans +-2.5 V, so an LSB is
5 V / 65536 = 76.29 uV. Channel 2 measures an offset of +1.2 mV at its
output and a gain error of +0.8 %. At the defaults (BGAIN = 18, UNITY = 65536):

=======================  ==========================================  =============
quantity                 arithmetic                                  value
=======================  ==========================================  =============
offset in LSBs           1.2 mV / 76.29 uV                           15.73
OFFSET[2]                round(15.73)                                16 (0x10)
gain                     1 + 0.008                                   1.008
GAIN[2]                  round(65536 / 1.008)                        65016
                                                                     (0x0FDF8)
residual gain error      65016 / 65536 * 1.008 - 1                   +2.0e-6
full-scale code 32767    (32767 - 16) * 65016 / 65536, rounded       32491
=======================  ==========================================  =============

Register writes (byte offsets), then the commit::

   0x108  <- 0x00000010      OFFSET[2]
   0x208  <- 0x0000FDF8      GAIN[2]
   0x008  <- 0x00000001      COMMIT.START
   poll 0x000 until bit 0 (BUSY) reads 0

The swap happens at the next frame boundary, so every channel of a frame is
corrected with one consistent set. While BUSY is high the shadow registers
answer SLVERR: write all channels first, commit once.

Where the block sits in a decimation chain
==========================================

::

   modulator --> CIC decimator --> half-band decimator(s) --> ogc --> FIR channel filter
    (1..few bits,   (wide word,        (BIN bits, low rate)     |       (BIN <= 16 at the
     high rate)      high rate)                                 |        FIR's input)
                                                  calibration measures here

Place the block after the CIC and the half-band stages, ahead of the FIR
channel filter:

* The CIC and half-band filters are linear, so an offset and a gain error
  of the converter reach their outputs only scaled by the DC gain; they can
  be corrected after them, as long as the values are measured at the
  block's input, which is exactly what the calibration does.
* At the modulator output the word is one or a few bits: an offset of a
  fraction of full scale cannot be subtracted there, and the quantization
  noise would swamp a calibration. After decimation the word is wide, the
  out-of-band noise is filtered and the rate is low, so 2^CAL_LOG2 samples
  give a clean mean.
* Ahead of the FIR, the channel filter sees the corrected full-scale
  [-1, 1) signal its taps and its accumulator bound were designed for, and
  a large DC offset does not use up the FIR's output range. The FIR's
  stopband also filters the requantization noise of the correction. Choose
  BOUT equal to the FIR's BIN.
* After the FIR instead, the correction also absorbs the FIR's own DC gain
  (the quantized taps' sum is not exactly 1). Use that position when that
  small gain error matters more than the headroom, and calibrate there.

The block keeps the interleaved framing of a multi-channel stream (TLAST on
channel NCH-1, as the CIC decimator emits it), so it goes where the stream
is still interleaved, with NCH equal to the channel count of that stream. A
single-channel stage (the FIR core carries no TLAST) follows after the
channels are separated, or takes NCH = 1.

Calibration
===========

The calibration averages 2^CAL_LOG2 raw input samples (before OFFSET and
GAIN) of every channel and posts floor(sum / 2^CAL_LOG2) in CAL_RESULT[c].
The stream keeps flowing and the outputs are unaffected, so it can run in
operation.

Offset calibration, one reference:

1. Apply zero input (short the converter input or select its internal
   reference) and let the filters settle (their group delay).
2. Write CTRL with CAL_LOG2 = k and CAL_START = 1, e.g. ``0x004 <- 0x0A02``
   for k = 10 (keep BYPASS, bit 0, as it was). STATUS.CAL_DONE clears.
3. Wait for STATUS.CAL_DONE (bit 1): the run starts at the next frame
   boundary and takes 2^k frames, 1,024 frames for k = 10.
4. Read CAL_RESULT[c] and write it to OFFSET[c]; commit.

Averaging 2^k samples divides the noise standard deviation of the mean by
2^(k/2): with an input noise of 3 LSB rms, k = 10 gives 0.09 LSB rms. The
result is rounded toward minus infinity, so it lies within one LSB below the
true mean (half an LSB on average for a noisy input); add one half LSB of
dither, or take OFFSET = CAL_RESULT and accept the bias, which is below the
integer resolution of OFFSET anyway.

Gain and offset, two references: calibrate at two known inputs s+ and s-
(in input LSBs, e.g. +-90 % of full scale), read the means m+ and m-, then

.. math::

   g = \frac{m_+ - m_-}{s_+ - s_-}, \qquad o = \frac{m_+ + m_-}{2} - g\,\frac{s_+ + s_-}{2}

and convert with the formulas above. With the worked example's converter at
s = +-29491 LSBs (+-0.9 * 2^15): m+ = 29743, m- = -29711, so g = 1.00800 and
o = 16.0, giving OFFSET = 16 and GAIN = 65016 again.

A calibration completes only when every channel has received its count; a
stream that never carries some channel keeps it running (and CAL_START
refused) until reset. A CAL_START while one runs gets SLVERR.
