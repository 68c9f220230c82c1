"""Second-order sigma-delta modulator model: the one-bit stimulus of the CIC decimator.

Boser-Wooley structure: two delaying integrators with gain 1/2 and a one-bit quantiser,
    a(n+1) = a(n) + (u(n) - y(n)) / 2,  b(n+1) = b(n) + (a(n) - y(n)) / 2,  y(n) = sign(b(n)),
whose noise transfer function is (1 - z^-1)^2 with the quantiser's effective gain: a double
zero at DC. A small dither from a fixed seed breaks idle tones. The output is a list of -1/+1 values
(tdata bit 0 = 0 for -1, 1 for +1).
"""

import numpy as np

SIGNAL_DELAY = 2         # the signal leaves the two delaying integrators two samples later
STABLE_AMPLITUDE = 0.5   # the loop stays bounded for |u| up to about this with one bit
DITHER = 1e-3


def modulate(u, seed):
    """The +1/-1 output of the modulator for the input sequence `u` (floats in [-0.5, 0.5])."""
    u = np.asarray(u, dtype=float)
    assert np.all(np.abs(u) <= STABLE_AMPLITUDE), "input beyond the modulator's stable range"
    dither = np.random.default_rng(seed).uniform(-DITHER, DITHER, len(u))
    first = 0.0
    second = 0.0
    bits = []
    for value, noise in zip(u, dither):
        y = 1 if second + noise >= 0.0 else -1
        second += 0.5 * (first - y)
        first += 0.5 * (value - y)
        bits.append(y)
    return bits


def sine_input(count, frequency, amplitude, phase):
    """A sine of `frequency` cycles per sample, `amplitude` <= STABLE_AMPLITUDE."""
    n = np.arange(count)
    return amplitude * np.sin(2.0 * np.pi * frequency * n + phase)


def sine_stream(count, rate, seed):
    """(bits, u): a modulated sine well inside the decimated band (its frequency and phase
    drawn from `seed`), for a decimation ratio `rate`."""
    rng = np.random.default_rng(seed)
    output_band = 0.5 / rate
    frequency = rng.uniform(0.05, 0.2) * output_band
    phase = rng.uniform(0.0, 2.0 * np.pi)
    u = sine_input(count, frequency, 0.9 * STABLE_AMPLITUDE, phase)
    return modulate(u, seed + 1), u


def predicted_sqnr_db(rate):
    """In-band SQNR of an ideal second-order one-bit modulator at OSR = rate, full-scale sine:
    6.02 + 1.76 - 10 log10(pi^4 / 5) + 50 log10(OSR) dB."""
    return 6.02 + 1.76 - 10.0 * np.log10(np.pi ** 4 / 5.0) + 50.0 * np.log10(rate)
