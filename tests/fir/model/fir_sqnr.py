"""SQNR prediction and measurement for the FIR core.

Predicted figure: the SQNR expression of "Behavioral IP Specification and
Integration Framework for High-Level Design Reuse", section 4.3, for a
direct-form FIR with inputs in [-1, 1). In this module's notation, with
b_i = int_tap_i / 2^(BCOEFF-1), S = sum b_i^2 and D the number of
accumulator bits the output rounding drops:

    SQNR = sigma_x^2 * S / (sigma_e^2 * S + (q_out^2 / 12) * (1 - 2^(-2 D)))

sigma_x^2 is the input power, sigma_e^2 = q_in^2 / 12 the input quantization
noise (q_in = 2^-(BIN-1)), shaped by the taps through S, and q_out the output
LSB. In the document D is Bacc - Bout; in this core the rounding drops
exactly Qout bits, so D = Qout and the output LSB is
q_out = 2^(Qout - (BIN+BCOEFF-2)) in [-1, 1) units (2^-(BOUT-1) at the
aligning Qout). Qout = 0 drops nothing and the term vanishes. The factor
(1 - 2^(-2D)) scales q_out^2 / 12 to the variance of rounding away D
uniformly distributed bits; the half-up bias adds a mean of q_out * 2^-(D+1),
whose square is below 0.02 % of that variance from D = 7 on, so it is left
out as the document does.

Measured figure: the float reference is scipy.signal.lfilter with the
quantized taps as floats on the unquantized input, so the error holds exactly
the two sources above (coefficient quantization is in both paths). The first
N samples are skipped.

Test input: uniform white noise in [-A, A) with A = 0.5 from a fixed seed,
quantized to BIN bits by rounding to nearest. The peak output is at most
A * sum|b_i|, below 1 for the three sets here (sum|b_i| is at most about 1.8),
so the output never saturates and sigma_x^2 = A^2 / 3.
"""

import math

import numpy as np
from scipy import signal

from fir_model import commit_accepts

INPUT_AMPLITUDE = 0.5
LOWPASS_CUTOFF = 0.25             # fraction of Nyquist
BANDPASS_EDGES = (0.3, 0.5)       # fraction of Nyquist
REMEZ_BANDS = (0.0, 0.2, 0.3, 0.5)  # cycles per sample (fs = 1)


def quantize_taps(params, float_taps):
    """Round to nearest in [-1, 1) with BCOEFF bits, clipped to the signed range."""
    scale = 1 << (params.BCOEFF - 1)
    return [int(value) for value in np.clip(np.round(np.asarray(float_taps) * scale), -scale, scale - 1)]


def design_coeff_sets(params):
    """Three sets as (name, float_taps, int_taps, qout), each accepted by the commit check.

    A set over the bound is halved until it passes; Qout stays at the value that
    aligns the [-1, 1) formats, so the float taps and the reference keep one scale.
    """
    designs = [
        ("firwin_lowpass", signal.firwin(params.N, LOWPASS_CUTOFF)),
        ("firwin_bandpass", signal.firwin(params.N, list(BANDPASS_EDGES), pass_zero=False)),
        ("remez_lowpass", signal.remez(params.N, list(REMEZ_BANDS), [1.0, 0.0], fs=1.0)),
    ]
    sets = []
    for name, float_taps in designs:
        int_taps = quantize_taps(params, float_taps)
        while not commit_accepts(params, int_taps):
            float_taps = float_taps / 2
            int_taps = quantize_taps(params, float_taps)
        sets.append((name, np.asarray(float_taps), int_taps, params.qout_reset))
    return sets


def output_lsb(params, qout):
    """Weight of one output LSB in [-1, 1) units: the product has BIN+BCOEFF-2 fraction bits."""
    return 2.0 ** (qout - (params.BIN + params.BCOEFF - 2))


def predicted_sqnr_db(params, int_taps, qout, input_variance):
    taps = np.asarray(int_taps, dtype=float) / (1 << (params.BCOEFF - 1))
    tap_energy = float(np.sum(taps ** 2))
    input_lsb = 2.0 ** -(params.BIN - 1)
    input_noise = input_lsb ** 2 / 12 * tap_energy
    rounding_noise = output_lsb(params, qout) ** 2 / 12 * (1 - 2.0 ** (-2 * qout))
    return 10 * math.log10(input_variance * tap_energy / (input_noise + rounding_noise))


def measured_sqnr_db(y_out_int, y_ref_float, params, qout):
    """Signal power of the reference over the error power, after the first N samples."""
    y_out = np.asarray(y_out_int, dtype=float)[params.N:] * output_lsb(params, qout)
    y_ref = np.asarray(y_ref_float, dtype=float)[params.N:]
    error = y_out - y_ref
    return 10 * math.log10(float(np.mean(y_ref ** 2)) / float(np.mean(error ** 2)))


def test_input(params, count, seed):
    """Uniform white input in [-A, A) and its BIN-bit quantization (round to nearest)."""
    rng = np.random.default_rng(seed)
    x_float = rng.uniform(-INPUT_AMPLITUDE, INPUT_AMPLITUDE, count)
    scale = 1 << (params.BIN - 1)
    x_int = [int(value) for value in np.clip(np.round(x_float * scale), -scale, scale - 1)]
    return x_float, x_int


def reference_output(params, int_taps, x_float):
    """Double-precision reference: the quantized taps as floats on the unquantized input."""
    taps = np.asarray(int_taps, dtype=float) / (1 << (params.BCOEFF - 1))
    return signal.lfilter(taps, 1.0, x_float)
