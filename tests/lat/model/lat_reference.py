"""Float reference check of the lattice FIR: coefficient sets, test input and error power.

The reference is scipy.signal.lfilter with the direct-form taps that the step-up recursion makes
from the quantized reflection coefficients, run on the unquantized input. The error power of the
bit-true output against it is compared with lat_model.predicted_error_power, which sums the
rounding points (input quantization, two product roundings per stage, the output rounding).

Test input: uniform white noise in [-A, A) from a fixed seed, rounded to BIN bits. A is chosen
from the float lattice's node peaks on that very input, so no node comes within 20 % of the W-bit
range and the output stays within 80 % of full scale: the fixed-point run never saturates, and
the error is rounding alone.
"""

import math

import numpy as np
from scipy import signal

from lat_model import (LatFilter, k_to_float, lattice_float, output_to_float,
                       predicted_error_power, quantize_input, step_down, step_up)

TOLERANCE_DB = 1.0
NODE_HEADROOM = 0.8
MAX_AMPLITUDE = 0.9
LOWPASS_CUTOFF = 0.3
MIN_PHASE_FFT = 1 << 14
ALTERNATING_GROWTH_LOG2 = 4
MIN_AMPLITUDE_LSB = 64
SETTLE_SAMPLES_EXTRA = 2


def quantize_k(params, k_float):
    """Round to nearest BK-bit integers in [-1, 1), clipped to the signed range."""
    scale = 1 << (params.BK - 1)
    values = np.clip(np.round(np.asarray(k_float) * scale), -scale, scale - 1)
    return [int(value) for value in values]


def random_k(params, rng, magnitude=0.95):
    """Reflection coefficients uniform in (-magnitude, magnitude), none zero after quantization."""
    values = []
    for _ in range(params.M):
        while True:
            value = quantize_k(params, [rng.uniform(-magnitude, magnitude)])[0]
            if value != 0:
                values.append(value)
                break
    return values


def minimum_phase_lowpass_k(params):
    """k of a lowpass: firwin of 2M+1 taps, its minimum-phase half scaled to a[0] = 1, step-down."""
    linear_phase = signal.firwin(2 * params.M + 1, LOWPASS_CUTOFF)
    half = signal.minimum_phase(linear_phase, method="homomorphic", n_fft=MIN_PHASE_FFT)
    quantized = quantize_k(params, step_down(half / half[0]))
    return [value if value != 0 else 1 for value in quantized]


def alternating_k(params):
    """k_m = +c, -c, ... with (1 + c)^M = 16 (c at most 0.7): bounded growth through M stages."""
    magnitude = min(0.7, 2.0 ** (ALTERNATING_GROWTH_LOG2 / params.M) - 1.0)
    return quantize_k(params, [magnitude if index % 2 == 0 else -magnitude
                               for index in range(params.M)])


def coefficient_sets(params, rng):
    """(name, k) for the float check: random, minimum-phase lowpass, alternating."""
    return [
        ("random", random_k(params, rng)),
        ("min_phase_lowpass", minimum_phase_lowpass_k(params)),
        ("alternating", alternating_k(params)),
    ]


def node_peak(params, k, unit_input):
    """(peak over every f_m and g_m node, peak of f_M) of the float lattice on `unit_input`."""
    _, f_nodes, g_nodes = lattice_float(k_to_float(params, k), unit_input)
    inner = max(float(np.max(np.abs(node))) for node in f_nodes + g_nodes)
    return inner, float(np.max(np.abs(f_nodes[-1])))


def make_input(params, k, count, seed):
    """(x_float, x_int): uniform noise scaled so that no node or the output saturates."""
    rng = np.random.default_rng(seed)
    unit = rng.uniform(-1.0, 1.0, count)
    inner, outer = node_peak(params, k, unit)
    internal_range = 2.0 ** params.GUARD
    amplitude = min(MAX_AMPLITUDE, NODE_HEADROOM * internal_range / inner, NODE_HEADROOM / outer)
    assert amplitude * (1 << (params.BIN - 1)) >= MIN_AMPLITUDE_LSB, (
        f"input amplitude {amplitude:.3g} below {MIN_AMPLITUDE_LSB} LSB: rounding is not uniform")
    x_float = amplitude * unit
    return x_float, quantize_input(params, x_float)


def reference_output(params, k, x_float):
    return signal.lfilter(step_up(k_to_float(params, k)), 1.0, np.asarray(x_float, dtype=float))


def measured_error_power(params, outputs, reference):
    """Mean square of (output - reference) in [-1, 1) units, first M+2 samples skipped."""
    skip = params.M + SETTLE_SAMPLES_EXTRA
    error = output_to_float(params, outputs)[skip:] - np.asarray(reference)[skip:]
    return float(np.mean(error * error))


def error_ratio_db(params, k, outputs, x_float):
    """(measured, predicted, 10 log10(measured / predicted)) for one set."""
    measured = measured_error_power(params, outputs, reference_output(params, k, x_float))
    predicted = predicted_error_power(params, k)
    return measured, predicted, 10.0 * math.log10(measured / predicted)


def model_run(params, k, x_int):
    """Model outputs from reset with one set, and its SAT flag."""
    filt = LatFilter(params, k)
    outputs = filt.filter(x_int)
    return outputs, filt.sat
