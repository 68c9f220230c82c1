"""Float references for the biquad cascade: designed coefficient sets (scipy butter, cheby1 and
ellip with output='sos'), the error power that the rounding points predict, the deterministic
error bound, and the zero-input limit-cycle bound.

Rounding points (doc/bq/testplan.rst, "Float reference"): each section rounds its accumulator to
BDATA bits (step q = 2^-(BDATA-1), error in (-q/2, q/2]), and the error enters the feedback of
its own section, so it reaches the output through 1/A_s(z) and every later section H_k(z); the
output round adds one more error of step q_out = 2^-(BOUT-1). The input is exact (x enters
shifted left), the products and sums are exact (no wrap).
"""

import numpy as np
from scipy import signal

from bq_model import C_A1, C_A2, C_B0, C_B1, C_B2, coeff_rows_to_sos, quantize_sos

IMPULSE_LENGTH = 4096
FREQ_POINTS = 1024


def design_sos(kind, sections):
    """A lowpass design of 2*sections poles from scipy, output='sos'."""
    order = 2 * sections
    if kind == "butter":
        return signal.butter(order, 0.25, output="sos")
    if kind == "cheby1":
        return signal.cheby1(order, 1.0, 0.3, output="sos")
    if kind == "ellip":
        return signal.ellip(order, 0.5, 40.0, 0.2, output="sos")
    raise ValueError(f"unknown design {kind}")


def peak_normalized(sos):
    """Every section's b row scaled to a peak gain of 1, so no section gains over the input."""
    rows = np.array(sos, dtype=float)
    for row in rows:
        _, response = signal.freqz(row[:3], row[3:], worN=FREQ_POINTS)
        row[:3] /= np.max(np.abs(response))
    return rows


def design_coeff_rows(params, kind, sections):
    """Quantized COEFF rows of a designed set; every field inside the BCOEFF range."""
    rows = quantize_sos(peak_normalized(design_sos(kind, sections)), params)
    low, high = params.coeff_range()
    for row in rows:
        assert all(low < value < high for value in row), f"{kind}: coefficient row {row} clipped"
    return rows


def impulse(b_coeffs, a_coeffs, length=IMPULSE_LENGTH):
    unit = np.zeros(length)
    unit[0] = 1.0
    return signal.lfilter(b_coeffs, a_coeffs, unit)


def noise_responses(params, rows):
    """Impulse response from section s's rounding point to the output, for each section."""
    sos = np.array(coeff_rows_to_sos(rows, params))
    responses = []
    for section in range(len(rows)):
        response = impulse([1.0], sos[section, 3:])
        for later in range(section + 1, len(rows)):
            response = signal.lfilter(sos[later, :3], sos[later, 3:], response)
        responses.append(response)
    return responses


def section_step(params):
    return 2.0 ** -(params.BDATA - 1)


def output_step(params):
    return 2.0 ** -(params.BOUT - 1)


def rounding_moments(step, dropped_bits):
    """Mean and variance of a round-half-up error that drops `dropped_bits` bits of step `step`:
    uniform over 2^dropped_bits points in (-step/2, step/2]."""
    if dropped_bits <= 0:
        return 0.0, 0.0
    points = 1 << dropped_bits
    mean = step / (2 * points)
    variance = step * step / 12.0 * (1.0 - 1.0 / (points * points))
    return mean, variance


def predicted_error_power(params, rows, shifts):
    """E[e^2] of the output against the float reference with the same quantized coefficients."""
    total_mean = 0.0
    total_var = 0.0
    for response, shift in zip(noise_responses(params, rows), shifts):
        mean, variance = rounding_moments(section_step(params), shift)
        total_mean += mean * float(np.sum(response))
        total_var += variance * float(np.sum(response ** 2))
    mean, variance = rounding_moments(output_step(params), params.out_drop)
    total_mean += mean
    total_var += variance
    return total_var + total_mean ** 2


def section_error_bound(params, rows):
    """Largest error the section rounds leave at the cascade output: half a step at every section
    round times the L1 norm of its path to the output (impulse responses truncated where they are
    negligible)."""
    bound = 0.0
    for response in noise_responses(params, rows):
        bound += 0.5 * section_step(params) * float(np.sum(np.abs(response)))
    return bound


def error_bound(params, rows):
    """Largest |output - float reference|: the section rounds, then half an output step."""
    output_half = 0.5 * output_step(params) if params.out_drop else 0.0
    return section_error_bound(params, rows) + output_half


def limit_cycle_bound_lsb(params, rows):
    """Largest |y| (output LSB) that zero input can sustain once the transient has died: the
    section rounding errors alone through their paths to the output, then the output round
    (half up: a value within B output LSB rounds to at most floor(B + 1/2))."""
    in_lsb = section_error_bound(params, rows) / output_step(params)
    return int(np.floor(in_lsb + 0.5))


def cascade_l1_gains(params, rows):
    """L1 norm of the impulse response from the input to each section's output."""
    sos = np.array(coeff_rows_to_sos(rows, params))
    response = impulse([1.0], [1.0])
    gains = []
    for section in range(len(rows)):
        response = signal.lfilter(sos[section, :3], sos[section, 3:], response)
        gains.append(float(np.sum(np.abs(response))))
    return gains


def reference_output(params, rows, x_int):
    """scipy.signal.sosfilt with the quantized coefficients on the exact input, in [-1, 1)."""
    sos = np.array(coeff_rows_to_sos(rows, params))
    return signal.sosfilt(sos, np.asarray(x_int, dtype=float) / (1 << (params.BIN - 1)))


def measured_error(params, outputs, reference):
    return np.asarray(outputs, dtype=float) * output_step(params) - reference


def error_power_db_gap(params, outputs, reference, rows, shifts, settle=0):
    """(measured dB, predicted dB) of the error power."""
    error = measured_error(params, outputs, reference)[settle:]
    measured = float(np.mean(error ** 2))
    predicted = predicted_error_power(params, rows, shifts)
    return 10 * np.log10(measured), 10 * np.log10(predicted)


def high_q_rows(params, radius, theta):
    """One section with poles at radius*exp(+-j*theta) and b0 = 1 (no zeros): A1, A2 fields."""
    scale = 1 << params.F
    a1 = int(round(-2.0 * radius * np.cos(theta) * scale))
    a2 = int(round(radius * radius * scale))
    row = [0] * 5
    row[C_B0] = scale - 1
    row[C_B1] = 0
    row[C_B2] = 0
    row[C_A1] = a1
    row[C_A2] = a2
    return row

