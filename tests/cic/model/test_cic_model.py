"""Tests of the bit-true CIC model against independent references.

The exact reference is numpy integer arithmetic on the convolution with ORDER boxcars of
length R*D, sampled at input indices R-1, 2R-1, ...; the frequency response is checked against
the sinc^ORDER formula from impulse responses (exact) and sine inputs (within a bound derived
from the input quantisation); derived values, rounding and saturation, the frame rules and the
register map against values computed by hand from the specification.
"""

import math
import random
import sys
import zlib
from pathlib import Path

import numpy as np
import pytest
from scipy import signal

# The model modules sit beside this file (pytest runs in importlib mode).
sys.path.insert(0, str(Path(__file__).resolve().parent))

import sigma_delta
from cic_model import (
    REG_CTRL, REG_RATE, REG_SHIFT, REG_STATUS, RESP_OKAY, RESP_SLVERR, STATUS_ENABLED,
    STATUS_FRAME_ERR, STATUS_SAT, CicDecimator, CicParams, CicRegs, boxcar_kernel,
    boxcar_kernel_by_convolution, channel_outputs, dc_gain, decode_input, encode_input,
    exact_reference, frames_to_beats, impulse_response_from_outputs, impulse_response_stimulus,
    input_range, measured_magnitude, round_saturate, rounded_frame, sinc_response)

SEED_REFERENCE = 0xC1C00001
SEED_FRAMES = 0xC1C00002
SEED_SINE = 0xC1C00003
SEED_SIGMA_DELTA = 0xC1C00004
SEED_REGS = 0xC1C00005

# The top-level parameter sets of the test plan.
SETS = {
    "defaults": CicParams(ORDER=5, D=1, RMAX=64, BIN=4, BOUT=24, NCH=1),
    "nch8": CicParams(ORDER=4, D=1, RMAX=32, BIN=12, BOUT=20, NCH=8),
    "d2": CicParams(ORDER=2, D=2, RMAX=8, BIN=8, BOUT=10, NCH=2),
    "bin1": CicParams(ORDER=3, D=1, RMAX=16, BIN=1, BOUT=12, NCH=1),
    "wide": CicParams(ORDER=6, D=2, RMAX=4096, BIN=16, BOUT=32, NCH=2),
}


def random_samples(params, rng, count):
    low, high = input_range(params)
    if params.BIN == 1:
        return [rng.choice((-1, 1)) for _ in range(count)]
    return [rng.randint(low, high) for _ in range(count)]


def interleave(channels):
    """Per-channel sample lists (equal lengths) as beats with TLAST on channel NCH-1."""
    frames = [list(frame) for frame in zip(*channels)]
    return frames_to_beats(frames)


def model_outputs_per_channel(params, rate, channels):
    frames = CicDecimator(params, rate).run(interleave(channels))
    return [channel_outputs(frames, c) for c in range(params.NCH)], frames


# ---------------------------------------------------------------- derived values
@pytest.mark.parametrize("name, breg, s_width, m_width, rate_width, shift_width, shift_reset", [
    ("defaults", 34, 8, 24, 7, 6, 10),    # 4 + ceil(5 * 6); clog2(65) = 7; clog2(34) = 6
    ("nch8", 32, 16, 24, 6, 5, 12),       # 12 + 4 * 5; clog2(33) = 6; clog2(32) = 5
    ("d2", 16, 8, 16, 4, 4, 6),           # 8 + 2 * log2(16); clog2(9) = 4; clog2(16) = 4
    ("bin1", 14, 8, 16, 5, 4, 2),         # BIN' = 2: 2 + 3 * 4; clog2(17) = 5
    ("wide", 94, 16, 32, 13, 7, 62),      # 16 + 6 * 13; clog2(4097) = 13; clog2(94) = 7
])
def test_derived_values(name, breg, s_width, m_width, rate_width, shift_width, shift_reset):
    params = SETS[name]
    assert params.BREG == breg
    assert params.s_width == s_width
    assert params.m_width == m_width
    assert params.rate_width == rate_width
    assert params.shift_width == shift_width
    assert params.shift_reset == shift_reset
    assert params.rate_reset == params.RMAX
    assert params.illegal_reasons() == []


@pytest.mark.parametrize("order, rmax, d, growth", [
    (5, 3, 1, 8),        # 5 * log2(3) = 7.92
    (6, 3, 2, 16),       # 6 * log2(6) = 15.51
    (5, 100, 1, 34),     # 5 * log2(100) = 33.22
    (1, 2, 1, 1),
    (1, 4096, 2, 13),
    (6, 4096, 2, 78),
    (3, 5, 2, 10),       # 3 * log2(10) = 9.97
    (4, 1000, 1, 40),    # 4 * log2(1000) = 39.86
])
def test_growth_bits(order, rmax, d, growth):
    params = CicParams(ORDER=order, RMAX=rmax, D=d)
    assert params.growth_bits == growth
    assert growth == math.ceil(order * math.log2(rmax * d) - 1e-12)


def test_breg_holds_the_largest_output():
    """At R = RMAX the full-scale DC output needs every bit of BREG and no more."""
    for params in SETS.values():
        low, high = input_range(params)
        gain = dc_gain(params.ORDER, params.RMAX, params.D)
        assert -(1 << (params.BREG - 1)) <= low * gain
        assert high * gain <= (1 << (params.BREG - 1)) - 1
        assert low * gain < -(1 << (params.BREG - 2)) or high * gain >= 1 << (params.BREG - 2)


@pytest.mark.parametrize("fields, reasons", [
    ({"ORDER": 0}, ["cic_illegal_order_out_of_range"]),
    ({"ORDER": 7}, ["cic_illegal_order_out_of_range"]),
    ({"D": 0}, ["cic_illegal_d_out_of_range"]),
    ({"D": 3}, ["cic_illegal_d_out_of_range"]),
    ({"RMAX": 1}, ["cic_illegal_rmax_out_of_range"]),
    ({"RMAX": 4097}, ["cic_illegal_rmax_out_of_range"]),
    ({"BIN": 0}, ["cic_illegal_bin_out_of_range"]),
    ({"BIN": 17}, ["cic_illegal_bin_out_of_range"]),
    ({"BOUT": 1}, ["cic_illegal_bout_out_of_range"]),
    ({"BOUT": 33}, ["cic_illegal_bout_out_of_range"]),
    ({"NCH": 0}, ["cic_illegal_nch_out_of_range"]),
    ({"NCH": 9}, ["cic_illegal_nch_out_of_range"]),
    ({"ORDER": 1, "RMAX": 2, "BIN": 2, "BOUT": 4}, ["cic_illegal_bout_greater_than_breg"]),
    ({"ORDER": 1, "RMAX": 2, "BIN": 1, "BOUT": 4}, ["cic_illegal_bout_greater_than_breg"]),
])
def test_illegal_reasons(fields, reasons):
    assert CicParams(**fields).illegal_reasons() == reasons


@pytest.mark.parametrize("fields, breg, shift_reset", [
    # The specification's table of BREG at a few sets.
    ({"ORDER": 5, "RMAX": 64, "D": 1, "BIN": 4, "BOUT": 24, "NCH": 1}, 34, 10),
    ({"ORDER": 5, "RMAX": 64, "D": 1, "BIN": 1, "BOUT": 24, "NCH": 1}, 32, 8),
    ({"ORDER": 5, "RMAX": 64, "D": 2, "BIN": 4, "BOUT": 24, "NCH": 8}, 39, 15),
    ({"ORDER": 1, "RMAX": 2, "D": 1, "BIN": 1, "BOUT": 2, "NCH": 1}, 3, 1),
    ({"ORDER": 3, "RMAX": 100, "D": 1, "BIN": 16, "BOUT": 16, "NCH": 1}, 36, 20),
    ({"ORDER": 4, "RMAX": 100, "D": 2, "BIN": 1, "BOUT": 24, "NCH": 4}, 33, 9),
    ({"ORDER": 6, "RMAX": 4096, "D": 1, "BIN": 16, "BOUT": 32, "NCH": 8}, 88, 56),
    ({"ORDER": 6, "RMAX": 4096, "D": 2, "BIN": 16, "BOUT": 32, "NCH": 8}, 94, 62),
])
def test_breg_table(fields, breg, shift_reset):
    params = CicParams(**fields)
    assert params.BREG == breg and params.shift_reset == shift_reset
    assert params.state_array_bits() <= 4096


def test_latency_and_drain():
    assert SETS["defaults"].latency == 16
    assert SETS["wide"].latency == 18
    assert SETS["defaults"].drain_cycles == 2 * 5 + 1 + 4
    assert SETS["nch8"].drain_cycles == 2 * 4 + 8 + 4


def test_legal_corners():
    corners = [
        CicParams(ORDER=1, D=1, RMAX=2, BIN=1, BOUT=2, NCH=1),
        CicParams(ORDER=6, D=2, RMAX=4096, BIN=16, BOUT=32, NCH=8),
        CicParams(ORDER=1, RMAX=2, BIN=2, BOUT=3),          # BOUT = BREG = 3
    ]
    for params in corners:
        assert params.illegal_reasons() == [], params


# ---------------------------------------------------------------- input and rounding
def test_input_mapping():
    one_bit = SETS["bin1"]
    assert decode_input(one_bit, 0x00) == -1
    assert decode_input(one_bit, 0x01) == 1
    assert decode_input(one_bit, 0xFE) == -1      # pad bits ignored
    assert decode_input(one_bit, 0xAB) == 1
    assert encode_input(one_bit, 1, pad=0x7F) == 0xFF
    assert encode_input(one_bit, -1, pad=0x7F) == 0xFE
    four = SETS["defaults"]
    assert decode_input(four, 0xF8) == -8
    assert decode_input(four, 0x07) == 7
    assert decode_input(four, 0xA9) == -7
    twelve = SETS["nch8"]
    assert decode_input(twelve, 0xF800) == -2048
    assert decode_input(twelve, 0x07FF) == 2047
    assert encode_input(twelve, -1, pad=0xF) == 0xFFFF


def test_round_half_up_and_saturate():
    params = CicParams(ORDER=2, D=1, RMAX=4, BIN=4, BOUT=4)   # BREG = 8
    assert params.BREG == 8
    cases = [
        # (value, shift, y, saturated)
        (3, 1, 2, False),      # 1.5 -> 2
        (-3, 1, -1, False),    # -1.5 -> -1 (half up)
        (5, 2, 1, False),      # 1.25 -> 1
        (6, 2, 2, False),      # 1.5 -> 2
        (-6, 2, -1, False),    # -1.5 -> -1
        (-7, 2, -2, False),    # -1.75 -> -2
        (7, 0, 7, False),
        (8, 0, 7, True),
        (-8, 0, -8, False),
        (-9, 0, -8, True),
        (127, 7, 1, False),    # (127 + 64) >> 7 = 1
        (-128, 7, -1, False),
        (127, 4, 7, True),     # (127 + 8) >> 4 = 8 -> 7
        (-128, 4, -8, False),
        (-120, 4, -7, False),  # -7.5 -> -7
        (15, 1, 7, True),      # 8 -> 7
        (14, 1, 7, False),
    ]
    for value, shift, expected, saturated in cases:
        assert round_saturate(params, value, shift) == (expected, saturated), (value, shift)


def test_round_cannot_wrap_at_the_top():
    """v = 2^(BREG-1) - 1 with any SHIFT: the rounding add is one bit wider, never negative."""
    for params in SETS.values():
        top = (1 << (params.BREG - 1)) - 1
        for shift in range(1, params.BREG):
            value, _ = round_saturate(params, top, shift)
            assert value >= 0
            expected = min((top + (1 << (shift - 1))) >> shift, (1 << (params.BOUT - 1)) - 1)
            assert value == expected


def test_round_against_float():
    rng = random.Random(SEED_REFERENCE)
    params = SETS["defaults"]
    for _ in range(2000):
        value = rng.randint(-(1 << (params.BREG - 1)), (1 << (params.BREG - 1)) - 1)
        shift = rng.randint(0, params.BREG - 1)
        exact = math.floor(value / (1 << shift) + 0.5)
        clipped = max(-(1 << (params.BOUT - 1)), min((1 << (params.BOUT - 1)) - 1, exact))
        assert round_saturate(params, value, shift) == (clipped, clipped != exact)


# ---------------------------------------------------------------- exact reference
def test_kernel_closed_form_equals_convolution():
    for order, length in [(1, 2), (2, 4), (3, 16), (5, 64), (4, 64), (6, 16), (2, 7), (6, 24)]:
        closed = [int(v) for v in boxcar_kernel(order, length)]
        convolved = [int(v) for v in boxcar_kernel_by_convolution(order, length)]
        assert closed == convolved, (order, length)
        assert sum(closed) == length ** order


REFERENCE_CASES = [
    # (set, rate, outputs per channel)
    ("defaults", 64, 24), ("defaults", 2, 60), ("defaults", 13, 40),
    ("nch8", 32, 12), ("nch8", 2, 30), ("nch8", 5, 20),
    ("d2", 8, 40), ("d2", 2, 60), ("d2", 3, 40),
    ("bin1", 16, 40), ("bin1", 2, 60), ("bin1", 7, 40),
    ("wide", 2, 40), ("wide", 5, 30), ("wide", 4096, 3),
]


@pytest.mark.parametrize("name, rate, outputs", REFERENCE_CASES)
def test_model_equals_exact_reference(name, rate, outputs):
    params = SETS[name]
    rng = random.Random(SEED_REFERENCE ^ rate ^ zlib.crc32(name.encode()))
    count = rate * outputs
    channels = [random_samples(params, rng, count) for _ in range(params.NCH)]
    per_channel, frames = model_outputs_per_channel(params, rate, channels)
    for channel in range(params.NCH):
        reference = exact_reference(channels[channel], params.ORDER, rate, params.D)
        assert per_channel[channel] == reference, f"channel {channel}"
    assert len(frames) == outputs
    for index, frame in enumerate(frames):
        assert frame.index == index
        assert frame.last_input == (index + 1) * rate * params.NCH - 1
        assert frame.first_input == frame.last_input - params.NCH + 1


@pytest.mark.parametrize("name", list(SETS))
def test_full_scale_dc_wraps_and_stays_exact(name):
    """Most negative full-scale DC: the integrators wrap, the outputs stay exact."""
    params = SETS[name]
    low, high = input_range(params)
    rate = params.RMAX
    outputs = 7 if name == "wide" else 24
    for level in (low, high):
        channels = [[level] * (rate * outputs) for _ in range(params.NCH)]
        model = CicDecimator(params, rate)
        frames = model.run(interleave(channels))
        for channel in range(params.NCH):
            values = channel_outputs(frames, channel)
            assert values == exact_reference(channels[channel], params.ORDER, rate, params.D)
        assert model.wraps[-1] > 0, f"last integrator never wrapped: {model.wraps}"
        settled = outputs * rate >= params.ORDER * rate * params.D
        if settled:
            gain = dc_gain(params.ORDER, rate, params.D)
            assert frames[-1].values == [level * gain] * params.NCH
            if level == low and params.BIN > 1:
                assert frames[-1].values[0] == -(1 << (params.BREG - 1))   # every BREG bit in use
    if name == "d2":
        # Long enough for every integrator to wrap.
        frames = 4 * (1 << (params.BREG - params.bin_eff))
        model = CicDecimator(params, rate)
        out = model.run(interleave([[low] * frames for _ in range(params.NCH)]))
        assert all(count > 0 for count in model.wraps), model.wraps
        assert out[-1].values == [low * dc_gain(params.ORDER, rate, params.D)] * params.NCH
        y, saturated = rounded_frame(params, out[-1], params.shift_reset)
        assert y == [-(1 << (params.BOUT - 1))] * params.NCH and not saturated
        y, saturated = rounded_frame(params, out[-1], params.shift_reset - 1)
        assert saturated


def test_state_cleared_at_enable():
    params = SETS["d2"]
    rng = random.Random(SEED_REFERENCE)
    model = CicDecimator(params, 4)
    model.run(interleave([random_samples(params, rng, 37) for _ in range(params.NCH)]))
    model.enable()
    channels = [random_samples(params, rng, 80) for _ in range(params.NCH)]
    frames = model.run(interleave(channels))
    assert channel_outputs(frames, 1) == exact_reference(channels[1], 2, 4, 2)


# ---------------------------------------------------------------- frame rules
def test_early_tlast_restarts_the_channel_counter():
    params = CicParams(ORDER=1, D=1, RMAX=4, BIN=8, BOUT=10, NCH=4)
    model = CicDecimator(params, 2)
    # Frame 0 complete; frame 1 ends early at channel 1 (FRAME_ERR) and is decimating.
    frames = model.run(frames_to_beats([[1, 2, 3, 4], [10, 20]]))
    assert model.frame_err and model.frame_err_events == 1
    # All NCH channels leave, also those without a sample in the decimating frame.
    assert [(f.values, f.first_input, f.last_input) for f in frames] == [([11, 22, 3, 4], 4, 5)]
    assert model.channel == 0 and model.phase == 0
    frames = model.run(frames_to_beats([[5, 6, 7, 8], [1, 1, 1, 1]]))
    # ORDER 1, D 1: the comb subtracts the channel's previous decimated value.
    assert [f.values for f in frames] == [[17 - 11, 29 - 22, 11 - 3, 13 - 4]]
    assert model.frame_err_events == 1


def test_missing_tlast_sets_frame_err_and_counter_wraps():
    params = CicParams(ORDER=1, D=1, RMAX=4, BIN=8, BOUT=10, NCH=2)
    model = CicDecimator(params, 2)
    # A frame of 3 beats: channel 1 without TLAST (FRAME_ERR), then channel 0 with TLAST:
    # frames [1, 2] (ends at channel NCH-1) and [3] (ends at its TLAST, FRAME_ERR again),
    # the second one decimating.
    frames = model.run(frames_to_beats([[1, 2, 3]]))
    assert model.frame_err and model.frame_err_events == 2
    assert [(f.values, f.first_input, f.last_input) for f in frames] == [([1 + 3, 2], 2, 2)]
    assert model.phase == 0 and model.channel == 0
    frames = model.run(frames_to_beats([[4, 5], [6, 7]]))
    assert [f.values for f in frames] == [[1 + 3 + 4 + 6 - 4, 2 + 5 + 7 - 2]]


def test_no_frame_err_on_good_frames():
    params = SETS["nch8"]
    rng = random.Random(SEED_FRAMES)
    model = CicDecimator(params, 3)
    model.run(interleave([random_samples(params, rng, 30) for _ in range(params.NCH)]))
    assert not model.frame_err
    one = SETS["defaults"]
    model = CicDecimator(one, 3)
    model.run([(s, True) for s in random_samples(one, rng, 30)])
    assert not model.frame_err
    model.push(1, False)
    assert model.frame_err


def test_frame_errors_against_direct_difference_form():
    """Random frame lengths: each channel's output is the ORDER-2, D-1 comb of its second
    integrator taken at the end of every decimating frame, from an independent running sum."""
    params = CicParams(ORDER=2, D=1, RMAX=8, BIN=6, BOUT=12, NCH=3)
    rng = random.Random(SEED_FRAMES + 1)
    rate = 2
    input_frames = [random_samples(params, rng, rng.choice([1, 2, 3, 3, 3, 4, 5]))
                    for _ in range(200)]
    beats = frames_to_beats(input_frames)
    frames = CicDecimator(params, rate).run(beats)
    channel = 0
    completed = 0
    running = [[0, 0] for _ in range(params.NCH)]
    history = [[] for _ in range(params.NCH)]
    expected = []
    for sample, tlast in beats:
        running[channel][0] += sample
        running[channel][1] += running[channel][0]
        if tlast or channel == params.NCH - 1:
            if completed % rate == rate - 1:
                values = []
                for chan in range(params.NCH):
                    h = history[chan]
                    h.append(running[chan][1])
                    previous = h[-2] if len(h) > 1 else 0
                    before = h[-3] if len(h) > 2 else 0
                    values.append(h[-1] - 2 * previous + before)
                expected.append(values)
            channel = 0
            completed += 1
        else:
            channel += 1
    assert [f.values for f in frames] == expected
    assert len(frames) == completed // rate


# ---------------------------------------------------------------- frequency response
@pytest.mark.parametrize("name, rate", [("defaults", 8), ("defaults", 64), ("nch8", 5),
                                        ("d2", 8), ("d2", 3), ("bin1", 16), ("wide", 3)])
def test_impulse_response_is_sinc(name, rate):
    """The model's impulse response at every decimation phase is the boxcar^ORDER kernel, and
    its DTFT equals |sin(pi f R D) / (R D sin(pi f))|^ORDER to float precision."""
    params = SETS[name]
    samples, baseline, amplitude, starts = impulse_response_stimulus(params, rate)
    frames = CicDecimator(params, rate).run(interleave([samples] * params.NCH))
    response = impulse_response_from_outputs(params, rate, channel_outputs(frames, params.NCH - 1),
                                             baseline, amplitude, starts)
    assert response == [int(v) for v in boxcar_kernel(params.ORDER, rate * params.D)]
    freqs = np.linspace(0.0, 0.5, 257)[1:]
    measured = measured_magnitude(response, freqs)
    formula = sinc_response(freqs, params.ORDER, rate, params.D)
    assert np.max(np.abs(measured - formula)) < 1e-9
    # Nulls at multiples of 1/(R D), unit gain at DC.
    nulls = np.arange(1, rate * params.D // 2 + 1) / (rate * params.D)
    assert np.max(measured_magnitude(response, nulls)) < 1e-9


@pytest.mark.parametrize("frequency_in_band", [0.02, 0.1, 0.25, 0.45, 0.7, 1.3])
def test_sine_response_is_sinc(frequency_in_band):
    """Sine inputs (BIN = 16): fitted output amplitude / (A G) within sqrt(2)/A of |H(f)|.

    The input is round(A sin), so each output differs from A G |H| sin(...) by at most G/2;
    a least-squares fit of a sine moves by at most about 1.8 times that (test plan).
    """
    params = CicParams(ORDER=4, D=2, RMAX=16, BIN=16, BOUT=32, NCH=1)
    rate = 8
    rng = np.random.default_rng(SEED_SINE)
    frequency = frequency_in_band / (2 * rate)   # in units of the decimated Nyquist band
    amplitude = 0.9 * ((1 << (params.BIN - 1)) - 1)
    outputs_count = 400
    n = np.arange(rate * outputs_count)
    phase = rng.uniform(0, 2 * np.pi)
    x = np.round(amplitude * np.sin(2 * np.pi * frequency * n + phase)).astype(int)
    frames = CicDecimator(params, rate).run([(int(s), True) for s in x])
    values = np.array([float(f.values[0]) for f in frames])
    times = np.array([f.last_input for f in frames], dtype=float)
    skip = -(-params.ORDER * rate * params.D // rate) + 1
    values, times = values[skip:], times[skip:]
    delay = params.ORDER * (rate * params.D - 1) / 2.0   # linear phase of the kernel
    basis = np.column_stack([np.sin(2 * np.pi * frequency * (times - delay) + phase),
                             np.cos(2 * np.pi * frequency * (times - delay) + phase)])
    coeffs, *_ = np.linalg.lstsq(basis, values, rcond=None)
    gain = dc_gain(params.ORDER, rate, params.D)
    measured = np.hypot(*coeffs) / (amplitude * gain)
    expected = sinc_response([frequency], params.ORDER, rate, params.D)[0]
    tolerance = math.sqrt(2) / amplitude
    assert abs(measured - expected) <= tolerance, (measured, expected, tolerance)


# ---------------------------------------------------------------- sigma-delta stimulus
def test_sigma_delta_stream():
    """The modulator's stream is +1/-1, repeatable per seed, and decimates to the sine."""
    rate = 16
    params = SETS["bin1"]
    bits, u = sigma_delta.sine_stream(rate * 500, rate, SEED_SIGMA_DELTA)
    again, _ = sigma_delta.sine_stream(rate * 500, rate, SEED_SIGMA_DELTA)
    other, _ = sigma_delta.sine_stream(rate * 500, rate, SEED_SIGMA_DELTA + 7)
    assert set(bits) == {-1, 1}
    assert bits == again and bits != other
    frames = CicDecimator(params, rate).run([(b, True) for b in bits])
    values = channel_outputs(frames, 0)
    assert values == exact_reference(bits, params.ORDER, rate, params.D)
    # Float reference: the same kernel applied to the modulator's input, delayed by the loop.
    h = np.asarray([float(v) for v in boxcar_kernel(params.ORDER, rate * params.D)])
    delayed = np.concatenate([np.zeros(sigma_delta.SIGNAL_DELAY), u[:-sigma_delta.SIGNAL_DELAY]])
    reference = signal.lfilter(h, 1.0, delayed)[rate - 1::rate][:len(values)]
    skip = 2 * params.ORDER
    error = np.asarray(values[skip:], dtype=float) - reference[skip:]
    sqnr = 10 * np.log10(np.mean(reference[skip:] ** 2) / np.mean(error ** 2))
    predicted = sigma_delta.predicted_sqnr_db(rate) + 20 * np.log10(0.9 * sigma_delta.STABLE_AMPLITUDE)
    assert sqnr >= predicted - 10.0, (sqnr, predicted)


def test_sigma_delta_dc_mean():
    for level in (-0.4, -0.1, 0.0, 0.25, 0.45):
        bits = sigma_delta.modulate(np.full(4000, level), SEED_SIGMA_DELTA)
        assert abs(np.mean(bits[100:]) - level) < 0.01


# ---------------------------------------------------------------- registers
def test_register_reset_values():
    for params in SETS.values():
        regs = CicRegs(params)
        assert regs.read(REG_STATUS) == (0, RESP_OKAY)
        assert regs.read(REG_CTRL) == (0, RESP_OKAY)
        assert regs.read(REG_RATE) == (params.RMAX, RESP_OKAY)
        assert regs.read(REG_SHIFT) == (params.shift_reset, RESP_OKAY)
        for addr in (0x010, 0x014, 0x100, 0xFFC):
            assert regs.read(addr) == (0, RESP_SLVERR)
            assert regs.write(addr, 0xFFFFFFFF) == (RESP_SLVERR, None)


def test_register_rules():
    params = SETS["defaults"]
    regs = CicRegs(params)
    for rate in (0, 1, 65, 127, 128, 0x100 | 33, 0x80000002):
        assert regs.write(REG_RATE, rate) == (RESP_SLVERR, None), rate
        assert regs.rate == 64
    assert regs.write(REG_RATE, 2) == (RESP_OKAY, None) and regs.rate == 2
    assert regs.write(REG_RATE, 33, strb=0x1) == (RESP_OKAY, None) and regs.rate == 33
    assert regs.write(REG_RATE, 0xFF00, strb=0x0) == (RESP_OKAY, None) and regs.rate == 33
    assert regs.write(REG_CTRL, 0xFFFFFFFF) == (RESP_OKAY, "enable") and regs.enable == 1
    assert regs.read(REG_CTRL) == (1, RESP_OKAY)
    assert regs.read(REG_STATUS) == (0, RESP_OKAY)        # ENABLED follows the start
    regs.enabled = 1
    assert regs.read(REG_STATUS) == (STATUS_ENABLED, RESP_OKAY)
    assert regs.write(REG_CTRL, 1) == (RESP_OKAY, None)
    assert regs.write(REG_RATE, 16) == (RESP_SLVERR, None) and regs.rate == 33
    assert regs.write(REG_RATE, 16, strb=0) == (RESP_SLVERR, None)   # any WSTRB
    assert regs.write(REG_SHIFT, 33) == (RESP_OKAY, "shift")
    assert regs.write(REG_SHIFT, 34) == (RESP_SLVERR, None) and regs.shift == 33
    assert regs.write(REG_SHIFT, 63) == (RESP_SLVERR, None)
    assert regs.write(REG_SHIFT, 0x40 | 1) == (RESP_SLVERR, None)    # bit above the field
    assert regs.write(REG_SHIFT, 0) == (RESP_OKAY, "shift") and regs.shift == 0
    assert regs.write(REG_CTRL, 0, strb=0xE) == (RESP_OKAY, None) and regs.enable == 1
    assert regs.write(REG_CTRL, 0xFFFFFFFE) == (RESP_OKAY, "disable") and regs.enable == 0
    regs.enabled = 0
    regs.sat = regs.frame_err = 1
    assert regs.read(REG_STATUS)[0] == STATUS_SAT | STATUS_FRAME_ERR
    assert regs.write(REG_STATUS, STATUS_SAT | STATUS_ENABLED) == (RESP_SLVERR, None)
    assert regs.read(REG_STATUS)[0] == STATUS_SAT | STATUS_FRAME_ERR
    assert regs.write(REG_STATUS, STATUS_SAT) == (RESP_OKAY, None)
    assert regs.read(REG_STATUS)[0] == STATUS_FRAME_ERR
    assert regs.write(REG_STATUS, STATUS_FRAME_ERR, strb=0x2) == (RESP_OKAY, None)
    assert regs.read(REG_STATUS)[0] == STATUS_FRAME_ERR
    assert regs.write(REG_STATUS, 0xFFFFFFFE) == (RESP_OKAY, None)
    assert regs.read(REG_STATUS)[0] == 0
    # Partial strobes: the merged image is range checked.
    assert regs.write(REG_RATE, 0x0000_0100, strb=0x2) == (RESP_SLVERR, None) and regs.rate == 33
    assert regs.write(REG_RATE, 0x0000_0001, strb=0x1) == (RESP_SLVERR, None)
    assert regs.write(REG_RATE, 0x0000_0040, strb=0x1) == (RESP_OKAY, None) and regs.rate == 64
    assert regs.write(REG_SHIFT, 0x0000_0500, strb=0x2) == (RESP_SLVERR, None) and regs.shift == 0
    assert regs.write(REG_SHIFT, 0x1234_0021, strb=0x1) == (RESP_OKAY, "shift") and regs.shift == 33
