"""Tests of the bit-true lattice model: hand-computed corner values, an independent integer
implementation of the recursion, and the float reference (step-up taps through lfilter) within
the error power derived from the rounding points."""

import random
import sys
from pathlib import Path

import numpy as np
import pytest
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lat_model import (REG_COMMIT, REG_K_BASE, REG_STATUS, LatFilter, LatParams, k_after_write,  # noqa: E402
                       k_image, k_to_float, lattice_float, lattice_outputs, merge_strobes,
                       output_value, predicted_error_power, register_kind, round_product,
                       saturate, stage, step_down, step_up, switched_outputs, to_signed,
                       to_unsigned)
from lat_reference import (TOLERANCE_DB, coefficient_sets, error_ratio_db, make_input,  # noqa: E402
                           model_run, random_k)

SEED_EXACT = 0x1A7E0001
SEED_FLOAT = 0x1A7E0002
SEED_SWITCH = 0x1A7E0003
FLOAT_SAMPLES = 4000

DEFAULTS = LatParams()
TOP_SETS = {
    "defaults": LatParams(),
    "e_eq_m": LatParams(M=8, E=8),
    "ragged": LatParams(M=5, E=2),
    "m1": LatParams(M=1, E=1),
    "wide": LatParams(M=32, BIN=24, BK=24, GUARD=8, BOUT=32, E=4),
}


# ---------------------------------------------------------------- derived values
@pytest.mark.parametrize("params, width, per_engine, used, last", [
    (LatParams(), 19, 8, 1, 8),
    (LatParams(M=8, E=8), 19, 1, 8, 1),
    (LatParams(M=5, E=2), 19, 3, 2, 2),
    (LatParams(M=1, E=1), 19, 1, 1, 1),
    (LatParams(M=32, BIN=24, BK=24, GUARD=8, BOUT=32, E=4), 32, 8, 4, 8),
    (LatParams(M=7, E=3), 19, 3, 3, 1),
    (LatParams(M=10, E=4), 19, 3, 4, 1),
    (LatParams(M=9, E=6), 19, 2, 5, 1),   # ceil(9/6) = 2: five engines own stages, one is idle
])
def test_derived_schedule(params, width, per_engine, used, last):
    assert params.W == width
    assert params.S == per_engine
    assert params.cycles_per_output == per_engine
    assert params.engines_used == used
    assert params.last_group == last
    stages = [m for engine in range(params.E) for m in params.engine_stages(engine)]
    assert stages == list(range(1, params.M + 1))


def test_derived_widths():
    assert DEFAULTS.as_dict() == {"M": 8, "BIN": 16, "BK": 16, "GUARD": 3, "BOUT": 16, "E": 1}
    assert DEFAULTS.s_width == 16 and DEFAULTS.m_width == 16
    wide = TOP_SETS["wide"]
    assert wide.s_width == 24 and wide.m_width == 32 and wide.W == 32
    assert LatParams(BIN=9, BOUT=17).s_width == 16
    assert LatParams(BIN=9, BOUT=17).m_width == 24
    assert wide.state_bits == 1024 and wide.bank_bits == 768
    assert DEFAULTS.k_last_offset == 0x11C


def test_legal_and_illegal_rules():
    for params in TOP_SETS.values():
        assert params.illegal_reasons() == []
    assert LatParams(M=32, BIN=24, GUARD=8, BK=24, E=32).illegal_reasons() == []
    assert LatParams(M=1, BIN=2, BK=2, GUARD=0, BOUT=2).illegal_reasons() == []
    assert LatParams(M=0, E=0).illegal_reasons() == ["m_out_of_range", "e_out_of_range"]
    assert LatParams(M=33).illegal_reasons() == ["m_out_of_range"]
    assert LatParams(M=4, E=5).illegal_reasons() == ["e_greater_than_m"]
    assert LatParams(BIN=25).illegal_reasons() == ["bin_out_of_range"]
    assert LatParams(BK=1).illegal_reasons() == ["bk_out_of_range"]
    assert LatParams(GUARD=9).illegal_reasons() == ["guard_out_of_range"]
    assert LatParams(BOUT=33).illegal_reasons() == ["bout_out_of_range"]


# ---------------------------------------------------------------- arithmetic by hand
def test_round_product_corners():
    p = DEFAULTS                      # W = 19, BK = 16: k has 15 fraction bits
    w_min = -(1 << (p.W - 1))
    # k = -1 times -2^(W-1) is +2^(W-1), one bit more than W, kept exact.
    assert round_product(p, p.k_min, w_min) == 1 << (p.W - 1)
    assert round_product(p, p.k_min, 5) == -5
    assert round_product(p, p.k_max, w_min) == -(1 << (p.W - 1)) + 8    # (1 - 2^-15) * -2^18
    half = 1 << (p.BK - 2)            # k = 0.5
    assert round_product(p, half, 1) == 1      # 0.5 rounds up
    assert round_product(p, half, -1) == 0     # -0.5 rounds up to 0
    assert round_product(p, half, 3) == 2      # 1.5 -> 2
    assert round_product(p, half, -3) == -1    # -1.5 -> -1
    assert round_product(p, 1, 1 << 14) == 1   # 2^14 / 2^15 = 0.5 -> 1
    assert round_product(p, 1, (1 << 14) - 1) == 0
    assert round_product(p, -1, 1 << 14) == 0  # -0.5 -> 0
    assert round_product(p, -1, (1 << 14) + 1) == -1
    tiny = LatParams(BK=2, BIN=4, GUARD=0)     # k in {-1, -0.5, 0, 0.5}
    assert round_product(tiny, 1, 3) == 2 and round_product(tiny, 1, -3) == -1
    assert round_product(tiny, -2, -8) == 8


def test_stage_saturation():
    p = DEFAULTS
    w_max = (1 << (p.W - 1)) - 1
    w_min = -(1 << (p.W - 1))
    assert stage(p, 0, 123, -45) == (123, -45, False, False)
    assert stage(p, p.k_max, w_max, w_max) == (w_max, w_max, True, True)
    assert stage(p, p.k_min, 0, w_min) == (w_max, w_min, True, False)   # f = 0 + 2^(W-1)
    assert stage(p, p.k_min, w_min, 0) == (w_min, w_max, False, True)   # g = 2^(W-1) + 0
    assert stage(p, p.k_min, w_min, w_min) == (0, 0, False, False)      # the exact sums cancel
    half = 1 << (p.BK - 2)
    assert stage(p, half, 100, 7) == (104, 57, False, False)             # 3.5 -> 4


def test_output_alignment_and_rounding():
    p = DEFAULTS                                   # BOUT = BIN: f_M saturated to 16 bits
    assert output_value(p, 12345) == (12345, False)
    assert output_value(p, 1 << 15) == ((1 << 15) - 1, True)
    assert output_value(p, -(1 << 15) - 1) == (-(1 << 15), True)
    wide = LatParams(BOUT=20)                      # shift up by 4
    assert output_value(wide, -3) == (-48, False)
    assert output_value(wide, 1 << 16) == ((1 << 19) - 1, True)
    narrow = LatParams(BOUT=12)                    # round half up by 4
    assert output_value(narrow, 8) == (1, False)   # 0.5 -> 1
    assert output_value(narrow, -8) == (0, False)  # -0.5 -> 0
    assert output_value(narrow, 24) == (2, False)
    assert output_value(narrow, -24) == (-1, False)
    assert output_value(narrow, 7) == (0, False)
    assert output_value(narrow, (1 << 15) - 8) == ((1 << 11) - 1, True)   # rounds to 2^11
    no_guard = LatParams(GUARD=0, BOUT=24)
    assert output_value(no_guard, -(1 << 15)) == (-(1 << 23), False)


def test_zero_coefficients_pass_the_input():
    rng = random.Random(SEED_EXACT)
    for params in (DEFAULTS, LatParams(BOUT=20), LatParams(M=3, BOUT=12, E=3)):
        samples = [rng.randint(params.x_min, params.x_max) for _ in range(200)]
        outputs, sat = lattice_outputs(params, [0] * params.M, samples)
        expected = [output_value(params, x)[0] for x in samples]
        assert outputs == expected and not sat
    outputs, _ = lattice_outputs(DEFAULTS, [0] * DEFAULTS.M, samples)
    assert outputs == samples


def test_single_stage_closed_form():
    p = LatParams(M=1)
    rng = random.Random(SEED_EXACT + 1)
    for _ in range(20):
        k = rng.randint(p.k_min, p.k_max)
        samples = [rng.randint(p.x_min, p.x_max) for _ in range(100)]
        outputs, _ = lattice_outputs(p, [k], samples)
        previous = 0
        for x, y in zip(samples, outputs):
            f_value = saturate(x + ((k * previous + (1 << 14)) >> 15), p.W)[0]
            assert y == saturate(f_value, p.BOUT)[0]
            previous = x


def matched_full_scale(params, k, count):
    """Full-scale samples whose signs match the time-reversed taps: the largest |f_M| growth."""
    taps = step_up(k_to_float(params, k))
    signs = [1 if tap >= 0 else -1 for tap in taps[::-1]]
    return [params.x_max if signs[n % len(signs)] > 0 else params.x_min for n in range(count)]


def test_k_minus_one_full_scale_growth():
    """k = -1 everywhere: A_2(z) = 1 - z^-2, and sum |a_i| = 70 for M = 8, beyond 3 guard bits."""
    p = LatParams(M=2, GUARD=3, BOUT=20)
    x = p.x_max
    filt = LatFilter(p, [p.k_min] * 2)
    outputs = filt.filter([x, x, -x, -x, x, x])
    # f_2(n) = x(n) - x(n-2) = x, x, -2x, -2x, 2x, 2x; shifted up by 4 it saturates at 20 bits.
    y_max = (1 << 19) - 1
    assert outputs == [16 * x, 16 * x, -y_max - 1, -y_max - 1, y_max, y_max]
    assert filt.sat and filt.sat_counts == {"f": 0, "g": 0, "g_last": 0, "out": 4}
    assert np.abs(step_up([-1.0] * 8)).sum() == 70
    defaults = LatFilter(DEFAULTS, [DEFAULTS.k_min] * 8)
    defaults.filter(matched_full_scale(DEFAULTS, defaults.k, 90))
    assert defaults.sat_counts["f"] > 0 and defaults.sat_counts["out"] > 0
    no_guard = LatFilter(LatParams(M=2, GUARD=0), [-(1 << 15)] * 2)
    no_guard.filter([p.x_min, p.x_max])
    # g_1(0) = 2^15 and f_1(1) = x_max - x_min both leave 16 bits.
    assert no_guard.sat_counts["f"] > 0 and no_guard.sat_counts["g"] > 0


# ---------------------------------------------------------------- an independent integer path
def exact_reference(params, k, samples):
    """The recursion stage by stage over whole sequences (numpy object arrays, Python ints)."""
    half = 1 << (params.BK - 2)
    shift = params.BK - 1
    high = (1 << (params.W - 1)) - 1
    low = -(1 << (params.W - 1))
    f_seq = np.array([int(x) for x in samples], dtype=object)
    g_seq = f_seq.copy()
    saturated = False
    for value in k:
        g_delayed = np.concatenate([np.array([0], dtype=object), g_seq[:-1]])
        f_raw = f_seq + (value * g_delayed + half) // (1 << shift)
        g_raw = (value * f_seq + half) // (1 << shift) + g_delayed
        saturated = saturated or any(v > high or v < low for v in list(f_raw) + list(g_raw))
        f_seq = np.array([min(high, max(low, v)) for v in f_raw], dtype=object)
        g_seq = np.array([min(high, max(low, v)) for v in g_raw], dtype=object)
    if params.BOUT >= params.BIN:
        wide = [v * (1 << (params.BOUT - params.BIN)) for v in f_seq]
    else:
        drop = params.BIN - params.BOUT
        wide = [(v + (1 << (drop - 1))) // (1 << drop) for v in f_seq]
    y_high = (1 << (params.BOUT - 1)) - 1
    y_low = -(1 << (params.BOUT - 1))
    saturated = saturated or any(v > y_high or v < y_low for v in wide)
    return [min(y_high, max(y_low, v)) for v in wide], saturated


EXACT_SETS = list(TOP_SETS.values()) + [
    LatParams(M=6, BIN=8, BK=4, GUARD=0, BOUT=6, E=2),
    LatParams(M=3, BIN=2, BK=2, GUARD=1, BOUT=2, E=1),
    LatParams(M=12, BIN=12, BK=20, GUARD=2, BOUT=24, E=5),
]


@pytest.mark.parametrize("params", EXACT_SETS, ids=repr)
def test_model_matches_exact_reference(params):
    rng = random.Random(SEED_EXACT + params.M * 131 + params.BIN)
    for case in range(4):
        if case == 0:
            k = [params.k_min] * params.M
            samples = [params.x_max if n % 2 else params.x_min for n in range(120)]
        else:
            k = [rng.randint(params.k_min, params.k_max) for _ in range(params.M)]
            samples = [rng.choice([params.x_min, params.x_max, rng.randint(params.x_min, params.x_max)])
                       for _ in range(120)]
        outputs, sat = lattice_outputs(params, k, samples)
        expected, expected_sat = exact_reference(params, k, samples)
        assert outputs == expected, f"case {case}: model and sequence-wise reference differ"
        assert sat == expected_sat


def test_switched_outputs():
    p = LatParams(M=5, E=2)
    rng = random.Random(SEED_SWITCH)
    k_old = random_k(p, rng)
    k_new = random_k(p, rng)
    samples = [rng.randint(p.x_min, p.x_max) for _ in range(50)]
    old, _ = lattice_outputs(p, k_old, samples)
    for switch in (0, 1, 17, 50):
        outputs, _ = switched_outputs(p, k_old, k_new, samples, switch)
        assert outputs[:switch] == old[:switch]
        filt = LatFilter(p, k_old)
        for x in samples[:switch]:
            filt.step(x)
        filt.set_bank(k_new)
        assert outputs[switch:] == filt.filter(samples[switch:])


# ---------------------------------------------------------------- registers
def test_register_images():
    p = DEFAULTS
    assert k_image(p, -1) == 0xFFFFFFFF
    assert k_image(p, p.k_min) == 0xFFFF8000
    assert k_image(p, 0x1234) == 0x1234
    assert merge_strobes(0x11223344, 0xAABBCCDD, 0b0101) == 0x11BB33DD
    assert k_after_write(p, 0, 0xFFFF8001, 0xF) == -32767
    assert k_after_write(p, 0x0102, 0x0000FF00, 0b0010) == -254       # 0xFF02
    assert k_after_write(p, -1, 0x00000000, 0b0100) == -1             # above the field: ignored
    assert register_kind(p, REG_STATUS) == "status"
    assert register_kind(p, REG_COMMIT + 3) == "commit"
    assert register_kind(p, REG_K_BASE) == ("k", 1)
    assert register_kind(p, REG_K_BASE + 4 * 7 + 2) == ("k", 8)
    assert register_kind(p, REG_K_BASE + 4 * 8) is None
    assert register_kind(p, 0x008) is None and register_kind(p, 0x0FC) is None
    assert to_signed(to_unsigned(-5, 19), 19) == -5


# ---------------------------------------------------------------- float reference
def test_step_up_by_hand():
    assert np.allclose(step_up([0.5]), [1.0, 0.5])
    k1, k2 = 0.3, -0.6
    assert np.allclose(step_up([k1, k2]), [1.0, k1 + k1 * k2, k2])
    assert np.allclose(step_up([-1.0] * 2), [1.0, 0.0, -1.0])
    assert np.allclose(step_up([-1.0] * 3), [1.0, 1.0, -1.0, -1.0])
    rng = np.random.default_rng(SEED_FLOAT)
    for order in (1, 5, 32):
        k_values = rng.uniform(-0.95, 0.95, order)
        assert np.allclose(step_down(step_up(k_values)), k_values)


@pytest.mark.parametrize("order", [1, 5, 8, 32])
def test_float_lattice_is_lfilter(order):
    rng = np.random.default_rng(SEED_FLOAT + order)
    k_values = rng.uniform(-0.95, 0.95, order)
    x = rng.uniform(-1.0, 1.0, 300)
    y, _, _ = lattice_float(k_values, x)
    assert np.allclose(y, signal.lfilter(step_up(k_values), 1.0, x), atol=1e-9)


def test_predicted_error_by_hand():
    p = DEFAULTS
    q = 2.0 ** -15
    # k = 0: only the input quantization, at gain one.
    assert predicted_error_power(p, [0] * p.M) == pytest.approx(q * q / 12)
    # M = 1, k = 0.5: one dropped bit per product; g_1 does not reach the output.
    single = LatParams(M=1)
    k_half = 1 << 14
    expected_var = q * q / 12 * (1 + 0.25) + q * q / 12 * (1 - 0.25)
    expected_mean = q / 4
    assert predicted_error_power(single, [k_half]) == pytest.approx(expected_var + expected_mean ** 2)
    narrow = LatParams(M=1, BOUT=12)
    q_out = 2.0 ** -11
    assert predicted_error_power(narrow, [0]) == pytest.approx(
        q * q / 12 + q_out * q_out / 12 * (1 - 2.0 ** -8) + (q_out / 32) ** 2)


FLOAT_SETS = list(TOP_SETS.items()) + [
    ("bk4", LatParams(BK=4)),
    ("bk2", LatParams(BK=2)),
    ("bout10", LatParams(BOUT=10)),
    ("guard0", LatParams(GUARD=0)),
    ("m16_narrow", LatParams(M=16, BIN=14, BK=10, BOUT=8)),
]


@pytest.mark.parametrize("name, params", FLOAT_SETS, ids=[name for name, _ in FLOAT_SETS])
def test_float_reference_error_power(name, params):
    """Model against lfilter with the step-up taps, unquantized input: within TOLERANCE_DB."""
    rng = random.Random(SEED_FLOAT)
    for set_index, (set_name, k) in enumerate(coefficient_sets(params, rng)):
        x_float, x_int = make_input(params, k, FLOAT_SAMPLES, SEED_FLOAT + set_index)
        outputs, sat = model_run(params, k, x_int)
        assert not sat, f"{name}/{set_name}: the float check input saturated"
        measured, predicted, ratio_db = error_ratio_db(params, k, outputs, x_float)
        assert abs(ratio_db) <= TOLERANCE_DB, (
            f"{name}/{set_name}: error power {measured:.3e}, predicted {predicted:.3e} "
            f"({ratio_db:+.2f} dB, tolerance {TOLERANCE_DB} dB)")


def test_float_check_detects_a_missing_rounding():
    """The tolerance is tight enough: truncating the products moves the error power by > 1 dB."""
    import lat_model

    params = DEFAULTS
    k = coefficient_sets(params, random.Random(SEED_FLOAT))[0][1]
    x_float, x_int = make_input(params, k, FLOAT_SAMPLES, SEED_FLOAT)
    original = lat_model.round_product
    try:
        lat_model.round_product = lambda p, k_value, value: (k_value * value) >> (p.BK - 1)
        outputs = LatFilter(params, k).filter(x_int)
    finally:
        lat_model.round_product = original
    _, _, ratio_db = error_ratio_db(params, k, outputs, x_float)
    assert ratio_db > TOLERANCE_DB, f"truncation only moved the error power by {ratio_db:+.2f} dB"
