"""SQNR prediction and measurement for the half-band decimator.

Predicted figure: the SQNR expression of "Behavioral IP Specification and Integration Framework
for High-Level Design Reuse", section 4.3, for a direct-form FIR with inputs in [-1, 1), applied
to the full NT-tap half-band set h (the K unique taps twice, the centre 1/2 once). Decimation by
two keeps every other full-rate output; for a white input each kept output has the same signal
and noise powers as a full-rate one, so the expression holds per output sample:

    SQNR = sigma_x^2 * S / (sigma_e^2 * S + (q_out^2 / 12) * (1 - 2^(-2 D)))

with S = sum h_i^2, sigma_e^2 = q_in^2 / 12 (q_in = 2^-(BIN-1)), q_out the output LSB in [-1, 1)
units, 2^(Qout - (BIN+BCOEFF-2)), and D the accumulator bits the output rounding drops, which is
Qout in this block (the document's Bacc - Bout). Qout = 0 drops nothing and the term vanishes.

Measured figure: the float reference is scipy.signal.lfilter with the quantized full tap set as
floats on the unquantized input, kept at samples 0, 2, 4, ... (coefficient quantization is in both
paths, so the error holds exactly the two sources above). The first K outputs are skipped.

Designs: three remez designs with the half-band property forced, two built half-band and one
plain remez low-pass whose odd taps are zeroed and whose centre is set to 1/2 afterwards.

Test input: uniform white noise in [-A, A), A = 0.5, from a fixed seed, quantized to BIN bits by
rounding to nearest. The peak output is at most A * sum|h_i| (about 0.6 to 0.7 for the designs
here), so the output never saturates; sigma_x^2 is measured on the float input.
"""

import math

import numpy as np
from scipy import signal

import hbd_model
from hbd_model import commit_accepts, expand_taps_int, quantize_halfband

INPUT_AMPLITUDE = 0.5


def halfband_edges(nt):
    """Two passband edges (cycles per sample, fs = 1) for which remez converges at this length.

    A long design with a wide transition band has ripples below double precision and remez does
    not converge, so the edges move toward fs/4 as NT grows."""
    if nt <= 31:
        return (0.10, 0.20)
    if nt <= 63:
        return (0.18, 0.22)
    return (0.21, 0.23)


def design_sets(params):
    """Three designs as (name, float full taps, integer unique taps, qout), each accepted.

    A set over the commit bound is halved (the centre stays 1/2) until it passes; none of the
    parameter sets used here needs it. Qout stays at its reset value, which aligns the formats.
    """
    edges = halfband_edges(params.NT)
    designs = [(f"remez_halfband_fp{edge:.2f}", hbd_model.design_halfband_remez(params.NT, edge))
               for edge in edges]
    # A plain remez low-pass with bands symmetric about fs/4; its odd taps are then zeroed and
    # its centre set to 1/2.
    forced = signal.remez(params.NT, [0.0, edges[1], 0.5 - edges[1], 0.5], [1.0, 0.0], fs=1.0)
    designs.append((f"remez_forced_halfband_fp{edges[1]:.2f}", hbd_model.force_halfband(forced)))
    sets = []
    for name, full in designs:
        full = np.asarray(full, dtype=float)
        taps = quantize_halfband(params, full)
        while not commit_accepts(params, taps):
            taps = [tap // 2 for tap in taps]
        sets.append((name, full, taps, params.qout_reset))
    return sets


def output_lsb(params, qout):
    """Weight of one output LSB in [-1, 1) units: the product has BIN+BCOEFF-2 fraction bits."""
    return 2.0 ** (qout - (params.BIN + params.BCOEFF - 2))


def full_taps_float(params, taps):
    """The quantized full tap set as floats in [-1, 1) (the centre exactly 0.5)."""
    return np.asarray(expand_taps_int(params, taps), dtype=float) / (1 << (params.BCOEFF - 1))


def predicted_sqnr_db(params, taps, qout, input_variance):
    h = full_taps_float(params, taps)
    tap_energy = float(np.sum(h ** 2))
    input_lsb = 2.0 ** -(params.BIN - 1)
    input_noise = input_lsb ** 2 / 12 * tap_energy
    rounding_noise = output_lsb(params, qout) ** 2 / 12 * (1 - 2.0 ** (-2 * qout))
    return 10 * math.log10(input_variance * tap_energy / (input_noise + rounding_noise))


def measured_sqnr_db(params, y_out_int, y_ref_float, qout):
    """Reference power over error power, after the first K outputs."""
    skip = params.K
    y_out = np.asarray(y_out_int, dtype=float)[skip:] * output_lsb(params, qout)
    y_ref = np.asarray(y_ref_float, dtype=float)[skip:]
    error = y_out - y_ref
    return 10 * math.log10(float(np.mean(y_ref ** 2)) / float(np.mean(error ** 2)))


def test_input(params, count, seed):
    """Uniform white input in [-A, A) and its BIN-bit quantization (round to nearest)."""
    rng = np.random.default_rng(seed)
    x_float = rng.uniform(-INPUT_AMPLITUDE, INPUT_AMPLITUDE, count)
    scale = 1 << (params.BIN - 1)
    x_int = [int(value) for value in np.clip(np.round(x_float * scale), -scale, scale - 1)]
    return x_float, x_int


def reference_output(params, taps, x_float):
    """lfilter with the quantized full set on the unquantized input, then samples 0, 2, 4, ..."""
    return signal.lfilter(full_taps_float(params, taps), 1.0, x_float)[::2]
