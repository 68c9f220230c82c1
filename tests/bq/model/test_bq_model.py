"""Tests of the bit-true model against the specification's worked numbers, exact integer and
float references (numpy, scipy) and hand-computed corner values."""

import random
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

import bq_reference as ref  # noqa: E402
from bq_model import (  # noqa: E402
    C_A1, C_A2, C_B0, C_B1, C_B2, COMMIT_START, DEFAULT_PARAMS, REG_COEFF_BASE, REG_COMMIT,
    REG_SECTIONS, REG_SHIFT_BASE, REG_STATUS, RESP_OKAY, RESP_SLVERR, RULE_ARRAY, RULE_BACC_MIN,
    RULE_BACC_RANGE, RULE_BCOEFF_RANGE, RULE_BDATA_RANGE, RULE_BIN_RANGE, RULE_BOUT_RANGE,
    RULE_L_OVER_NSEC, RULE_L_RANGE, RULE_NSEC_RANGE, STATUS_BUSY, STATUS_REJECTED, STATUS_SAT,
    BqCascade, BqParams, BqRegisters, BqSet, coeff_rows_to_sos, commit_verdict, filter_with_switch,
    illegal_rules, last_stable_a1, reset_set, round_shift, saturate, section_stable, to_signed, to_unsigned)

DEFAULTS = BqParams()
SEED_RANDOM_SETS = 0xB0A0001
SEED_TRIANGLE = 0xB0A0002
SEED_FLOAT = 0xB0A0003
SEED_REGS = 0xB0A0004


def single_section(params, row, shift=None, sections=1):
    """A set with `row` in section 0 and zeros elsewhere."""
    active = reset_set(params)
    active.coeffs[0] = list(row)
    if shift is not None:
        active.shifts[0] = shift
    active.sections = sections
    return active


def random_stable_row(params, rng, pole_radius=0.9, gain=0.5):
    """A section with random poles of radius <= pole_radius and random b within +-gain."""
    radius = rng.uniform(0.1, pole_radius)
    theta = rng.uniform(0.0, np.pi)
    scale = 1 << params.F
    row = [int(rng.uniform(-gain, gain) * scale) for _ in range(3)]
    row += [int(round(-2 * radius * np.cos(theta) * scale)), int(round(radius * radius * scale))]
    return row


# ------------------------------------------------------------------ derived values
def test_derived_values_table():
    """The specification's derived-value table, defaults and NSEC = 3, L = 2."""
    p = DEFAULTS
    assert (p.GMAX, p.SW, p.MW, p.SHW, p.F, p.shift_reset) == (4, 16, 16, 6, 16, 16)
    assert (p.group(4), p.frame(4), p.latency(4)) == (4, 20, 28)
    assert p.latency(1) == 13
    r = BqParams(NSEC=3, L=2)
    assert (r.GMAX, r.SW, r.MW, r.SHW, r.F) == (2, 16, 16, 6, 16)
    assert (r.group(3), r.frame(3), r.latency(3)) == (2, 10, 23)
    assert r.engine_sections(3) == [[0, 1], [2]]
    assert r.engine_sections(1) == [[0], []]
    assert r.frame(1) == 5 and r.frame(2) == 5


def test_largest_state_arrays():
    """NSEC = 8, BCOEFF = 24, BDATA = 32: 960, 960 (1,200 at L = 5..7) and 576 bits."""
    base = {"NSEC": 8, "BIN": 16, "BCOEFF": 24, "BDATA": 32, "BACC": 64, "BOUT": 16}
    for l_eng in range(1, 9):
        p = BqParams(L=l_eng, **base)
        assert p.shadow_bits == 960
        assert p.active_bits == l_eng * -(-8 // l_eng) * 5 * 24
        assert p.active_bits <= 1680 and p.history_bits <= 576
    assert BqParams(L=1, **base).history_bits == 576


def test_frame_is_five_times_ceil():
    for nsec in range(1, 9):
        for l_eng in range(1, nsec + 1):
            p = BqParams(NSEC=nsec, L=l_eng)
            for sections in range(1, nsec + 1):
                assert p.frame(sections) == 5 * -(-sections // l_eng)
                owned = p.engine_sections(sections)
                assert sum(owned, []) == list(range(sections))
                used = [group for group in owned if group]
                assert all(len(group) == p.group(sections) for group in used[:-1])
                assert len(used) == p.engines_used(sections)


@pytest.mark.parametrize("params,rule", [
    ({"NSEC": 9}, RULE_NSEC_RANGE),
    ({"L": 0}, RULE_L_RANGE), ({"NSEC": 2, "L": 3}, RULE_L_OVER_NSEC),
    ({"BDATA": 7, "BIN": 7, "BOUT": 7, "BACC": 48}, RULE_BDATA_RANGE),
    ({"BDATA": 33, "BACC": 60}, RULE_BDATA_RANGE),
    ({"BIN": 1}, RULE_BIN_RANGE), ({"BIN": 25}, RULE_BIN_RANGE),
    ({"BCOEFF": 3}, RULE_BCOEFF_RANGE), ({"BCOEFF": 25, "BACC": 60}, RULE_BCOEFF_RANGE),
    ({"BACC": 43}, RULE_BACC_MIN), ({"BACC": 65}, RULE_BACC_RANGE),
    ({"BOUT": 1}, RULE_BOUT_RANGE), ({"BOUT": 25}, RULE_BOUT_RANGE),
])
def test_illegal_rules(params, rule):
    assert illegal_rules(params) == [rule]
    with pytest.raises(ValueError):
        BqParams(**{**DEFAULT_PARAMS, **params})


def test_nsec_zero():
    """NSEC = 0 breaks its range and, with any legal L, L <= NSEC as well."""
    assert illegal_rules({"NSEC": 0, "L": 1}) == [RULE_NSEC_RANGE, RULE_L_OVER_NSEC]


def test_array_rule_unreachable_in_range():
    """Every set inside the ranges keeps its arrays within 4,096 bits (the rule never fires)."""
    for nsec in range(1, 9):
        for l_eng in range(1, nsec + 1):
            assert RULE_ARRAY not in illegal_rules(
                {"NSEC": nsec, "L": l_eng, "BCOEFF": 24, "BDATA": 32, "BACC": 64})


# ------------------------------------------------------------------ arithmetic
def test_worked_numbers():
    """The specification's worked numbers at the defaults."""
    p = DEFAULTS
    cascade = BqCascade(p, single_section(p, [0x10000, 0, 0, 0, 0], shift=16))
    result = cascade.step(0x4000)
    assert result.section_acc[0] == (1 << 22) * (1 << 16)
    assert result.section_outputs[0] == 1 << 22
    cascade = BqCascade(p, single_section(p, [-(1 << 17), 0, 0, 0, 0], shift=16))
    result = cascade.step(-(1 << 15))
    assert result.section_acc[0] == 1 << 40
    assert result.section_outputs[0] == (1 << 23) - 1 and result.saturated and cascade.sat
    assert saturate(round_shift(3 << 15, 16), 24) == (2, False)
    assert round_shift(-3 << 15, 16) == -1
    assert round_shift(128, 8) == 1
    assert round_shift(to_signed(0xFFFF80, 24), 8) == 0
    assert saturate(round_shift(0x7FFF80, 8), 16) == (0x7FFF, True)


def test_round_half_up_exhaustive():
    """round_shift against exact fractions: floor(v / 2^s + 1/2) for every small v and s."""
    for shift in range(0, 7):
        for value in range(-300, 301):
            expected = int(np.floor(Fraction(value, 1 << shift) + Fraction(1, 2))) if shift else value
            assert round_shift(value, shift) == expected


def test_shift_zero_and_small_shift():
    """SHIFT = 0 saturates the accumulator itself; SHIFT < F multiplies by 2^(F - SHIFT)."""
    p = DEFAULTS
    cascade = BqCascade(p, single_section(p, [1, 0, 0, 0, 0], shift=0))
    assert cascade.step(3).section_outputs[0] == 3 << p.align
    cascade = BqCascade(p, single_section(p, [1 << p.F, 0, 0, 0, 0], shift=p.F - 2))
    result = cascade.step(100)
    assert result.section_outputs[0] == (100 << p.align) * 4
    cascade = BqCascade(p, single_section(p, [1 << p.F, 0, 0, 0, 0], shift=0))
    result = cascade.step(1)
    assert result.section_outputs[0] == (1 << 23) - 1 and result.saturated


def exact_cascade(params, active, samples):
    """Independent integer reference: per-section arrays and numpy integer dot products."""
    data = [int(x) << params.align for x in samples]
    for section in range(active.sections):
        b0, b1, b2, a1, a2 = active.coeffs[section]
        shift = active.shifts[section]
        x_hist = [0, 0] + data
        y_hist = [0, 0]
        for index in range(len(data)):
            acc = int(np.dot(np.array([b0, b1, b2, -a1, -a2], dtype=object),
                             np.array([x_hist[index + 2], x_hist[index + 1], x_hist[index],
                                       y_hist[-1], y_hist[-2]], dtype=object)))
            value = (acc + (1 << (shift - 1))) // (1 << shift) if shift else acc
            value = min(max(value, -(1 << (params.BDATA - 1))), (1 << (params.BDATA - 1)) - 1)
            y_hist.append(value)
        data = y_hist[2:]
    drop = params.BDATA - params.BOUT
    out = []
    for value in data:
        rounded = (value + (1 << (drop - 1))) // (1 << drop) if drop else value
        out.append(min(max(rounded, -(1 << (params.BOUT - 1))), (1 << (params.BOUT - 1)) - 1))
    return out


@pytest.mark.parametrize("params", [DEFAULTS, BqParams(NSEC=3, L=2),
                                    BqParams(NSEC=1, BIN=12, BCOEFF=12, BDATA=16, BACC=30, BOUT=10),
                                    BqParams(NSEC=8, L=3, BIN=20, BCOEFF=24, BDATA=32, BACC=64, BOUT=22)])
def test_cascade_against_exact_reference(params):
    """Random stable sets, random shifts near unity, loud inputs (saturation included)."""
    rng = random.Random(SEED_RANDOM_SETS)
    for _ in range(4):
        active = reset_set(params)
        active.sections = rng.randint(1, params.NSEC)
        for section in range(params.NSEC):
            active.coeffs[section] = random_stable_row(params, rng, gain=1.5)
            active.shifts[section] = rng.randint(max(0, params.F - 3), params.F + 2)
        low, high = params.in_range()
        samples = [rng.randint(low, high) for _ in range(300)]
        cascade = BqCascade(params, active)
        assert cascade.filter(samples) == exact_cascade(params, active, samples)


def test_saturation_flags():
    p = DEFAULTS
    # Output saturation only: y_0 = 0x7FFF80 rounds to 0x8000 at BOUT = 16.
    row = [1 << p.F, 0, 0, 0, 0]
    cascade = BqCascade(p, single_section(p, row))
    result = cascade.step(0x7FFF)
    assert result.sat_points == [] and result.output == 0x7FFF
    cascade = BqCascade(p, single_section(p, [(1 << p.F) + 1, 0, 0, 0, 0]))
    result = cascade.step(0x7FFF)
    assert result.section_outputs[0] == 0x7FFF80
    assert result.sat_points == ["out"] and result.output == 0x7FFF
    # A section saturation in the middle of the cascade.
    active = reset_set(p)
    active.coeffs[0] = [-(1 << 17), 0, 0, 0, 0]
    active.coeffs[1] = [1 << 14, 0, 0, 0, 0]
    active.sections = 2
    cascade = BqCascade(p, active)
    result = cascade.step(-(1 << 15))
    assert result.sat_points == [0]
    assert result.output == round_shift(round_shift(((1 << 23) - 1) << 14, 16), 8) == 8192
    assert cascade.sat


def test_history_rules():
    """Keep every history word on a swap that keeps SECTIONS, clear all on a change."""
    p = DEFAULTS
    rng = random.Random(SEED_RANDOM_SETS + 1)
    set_a = reset_set(p)
    set_b = reset_set(p)
    for section in range(p.NSEC):
        set_a.coeffs[section] = random_stable_row(p, rng)
        set_b.coeffs[section] = random_stable_row(p, rng)
    samples = [rng.randint(-30000, 30000) for _ in range(40)]
    kept = filter_with_switch(p, samples, set_a, set_b, 20)
    # Reference: one cascade keeping history through the swap.
    cascade = BqCascade(p, set_a)
    expected = [cascade.step(x).output for x in samples[:20]]
    cascade.active = set_b.copy()
    expected += [cascade.step(x).output for x in samples[20:]]
    assert kept == expected
    set_c = set_b.copy()
    set_c.sections = 2
    cleared = filter_with_switch(p, samples, set_a, set_c, 20)
    fresh = BqCascade(p, set_c).filter(samples[20:])
    assert cleared[20:] == fresh
    assert cleared[:20] == kept[:20]


# ------------------------------------------------------------------ commit check
# The specification's table at the defaults: (SHIFT, A2, accepted A1 range or None, first
# rejected A1 values). "every" is every BCOEFF-bit A1.
STABILITY_TABLE = [
    (16, 65535, (-131070, 131070), [131071, -131071]),
    (16, 0, (-65535, 65535), [65536, -65536]),
    (16, -65535, (0, 0), [1, -1]),
    (16, 65536, None, []),
    (16, -65536, None, []),
    (15, 32767, (-65534, 65534), [65535, -65535]),
    (15, 32768, None, []),
    (17, 0, (-131071, 131071), [-131072]),
    (17, 131071, "every", []),
    (18, -131072, (-131071, 131071), [-131072]),
    (0, 0, (0, 0), [1, -1]),
    (0, 1, None, []),
    (0, -1, None, []),
]


def test_stability_table_defaults():
    """The specification's table of accepted and first rejected A1 at the defaults, SHIFT by
    SHIFT, the BCOEFF-bit field's ends included."""
    low, high = DEFAULTS.coeff_range()
    for shift, a2, accepted, rejected in STABILITY_TABLE:
        if accepted is None:
            assert last_stable_a1(DEFAULTS, a2, shift) is None, (shift, a2)
            assert not any(section_stable(a1, a2, shift) for a1 in (low, -1, 0, 1, high)), (shift, a2)
            continue
        if accepted == "every":
            assert all(section_stable(a1, a2, shift) for a1 in (low, low + 1, -1, 0, 1, high)), (shift, a2)
            continue
        first, last = accepted
        assert section_stable(first, a2, shift) and section_stable(last, a2, shift), (shift, a2)
        assert min(last_stable_a1(DEFAULTS, a2, shift), high) == last, (shift, a2)
        for a1 in rejected:
            assert not section_stable(a1, a2, shift), (shift, a2, a1)
    # From SHIFT = 19 on every stored pair is accepted; at SHIFT = 18 the corner pair is not.
    for shift in range(DEFAULTS.BCOEFF + 1, DEFAULTS.BACC):
        assert all(section_stable(a1, a2, shift) for a1 in (low, high) for a2 in (low, high)), shift
    assert not section_stable(low, low, DEFAULTS.BCOEFF)
    assert section_stable(low + 1, low, DEFAULTS.BCOEFF)


def roots_inside(a1, a2):
    """Independent reference: both poles of z^2 + a1 z + a2 strictly inside the unit circle."""
    return bool(np.max(np.abs(np.roots([1.0, a1, a2]))) < 1.0 - 1e-9)


def test_triangle_exhaustive_small():
    """Every coefficient pair at BCOEFF = 4 and 6, at every SHIFT from 0 to BCOEFF + 2, against
    numpy's roots of z^2 + (A1/2^SHIFT) z + A2/2^SHIFT."""
    for bcoeff in (4, 6):
        for shift in range(0, bcoeff + 3):
            scale = 1 << shift
            for a1 in range(-(1 << (bcoeff - 1)), 1 << (bcoeff - 1)):
                for a2 in range(-(1 << (bcoeff - 1)), 1 << (bcoeff - 1)):
                    assert section_stable(a1, a2, shift) == roots_inside(a1 / scale, a2 / scale), (
                        bcoeff, shift, a1, a2)


def test_triangle_random_defaults():
    rng = random.Random(SEED_TRIANGLE)
    for shift in (0, DEFAULTS.F - 1, DEFAULTS.F, DEFAULTS.F + 1, DEFAULTS.BCOEFF):
        scale = 1 << shift
        for _ in range(4000):
            a1 = rng.randint(-(1 << 17), (1 << 17) - 1)
            a2 = rng.randint(-(1 << 17), (1 << 17) - 1)
            assert section_stable(a1, a2, shift) == roots_inside(a1 / scale, a2 / scale), (shift, a1, a2)


def test_clamped_scale_gives_the_same_verdict():
    """The specification's clamp: the verdict at P = 2^min(SHIFT, BCOEFF+1) equals the verdict at
    2^SHIFT for every SHIFT in 0 .. BACC-1 and every pair (exhaustive at BCOEFF = 4 and 6)."""
    for bcoeff, bacc in ((4, 14), (6, 20)):
        for shift in range(bacc):
            clamped = min(shift, bcoeff + 1)
            for a1 in range(-(1 << (bcoeff - 1)), 1 << (bcoeff - 1)):
                for a2 in range(-(1 << (bcoeff - 1)), 1 << (bcoeff - 1)):
                    assert section_stable(a1, a2, shift) == section_stable(a1, a2, clamped), (
                        bcoeff, shift, a1, a2)


def test_commit_verdict_uses_each_sections_shift():
    """Only sections below SECTIONS count, each at its own SHIFT; b coefficients are not checked."""
    p = DEFAULTS
    coeffs = [[0, 0, 0, 0, 0] for _ in range(p.NSEC)]
    shifts = [p.F] * p.NSEC
    coeffs[3][C_A2] = 1 << p.F      # unstable at SHIFT = F, but only below SECTIONS counts
    assert commit_verdict(p, coeffs, 3, shifts)
    assert not commit_verdict(p, coeffs, 4, shifts)
    shifts[3] = p.F + 1             # the same integers at SHIFT = F + 1: a2 = 1/2, stable
    assert commit_verdict(p, coeffs, 4, shifts)
    coeffs[3][C_A2] = 0
    coeffs[0][C_B0] = -(1 << 17)    # b is never checked
    assert commit_verdict(p, coeffs, 4, shifts)
    coeffs[1][C_A2] = (1 << (p.F - 1)) - 1   # stable at SHIFT = F, at F - 1 too ...
    assert commit_verdict(p, coeffs, 4, shifts)
    shifts[1] = p.F - 2                      # ... but not at F - 2 (a2 = 2 - 2^-(F-2))
    assert not commit_verdict(p, coeffs, 4, shifts)
    shifts[1] = p.F
    shifts[2] = 0                            # SHIFT = 0: only A1 = A2 = 0
    assert commit_verdict(p, coeffs, 4, shifts)
    coeffs[2][C_A1] = 1
    assert not commit_verdict(p, coeffs, 4, shifts)


# ------------------------------------------------------------------ float reference
@pytest.mark.parametrize("kind", ["butter", "cheby1", "ellip"])
@pytest.mark.parametrize("params", [DEFAULTS,
                                    BqParams(NSEC=1, BIN=12, BCOEFF=12, BDATA=16, BACC=30, BOUT=10)])
def test_model_against_sosfilt(params, kind):
    """Every output within the deterministic error bound of sosfilt with the quantized
    coefficients, and the error power within 1 dB of the rounding-point prediction."""
    sections = min(params.NSEC, 4)
    rows = ref.design_coeff_rows(params, kind, sections)
    active = reset_set(params)
    active.sections = sections
    for section, row in enumerate(rows):
        active.coeffs[section] = row
    gains = ref.cascade_l1_gains(params, rows)
    amplitude = min(0.5, 0.9 / max(gains))
    rng = np.random.default_rng(SEED_FLOAT)
    low, high = params.in_range()
    x_int = np.clip(np.round(rng.uniform(-amplitude, amplitude, 4000) * (1 << (params.BIN - 1))),
                    low, high).astype(int).tolist()
    cascade = BqCascade(params, active)
    outputs = cascade.filter(x_int)
    assert not cascade.sat, f"{kind}: the float check input saturates"
    reference = ref.reference_output(params, rows, x_int)
    error = ref.measured_error(params, outputs, reference)
    bound = ref.error_bound(params, rows)
    assert np.max(np.abs(error)) <= bound * (1 + 1e-9), (np.max(np.abs(error)), bound)
    measured_db, predicted_db = ref.error_power_db_gap(params, outputs, reference, rows,
                                                       active.shifts[:sections])
    assert abs(measured_db - predicted_db) <= 1.0, (measured_db, predicted_db)


def test_sosfilt_convention():
    """The a coefficients are stored as scipy gives them: y = ... - a1 y(n-1) - a2 y(n-2)."""
    p = DEFAULTS
    sos = signal.butter(2, 0.3, output="sos")
    rows = [[int(round(v * (1 << p.F))) for v in (r[0], r[1], r[2], r[4], r[5])] for r in sos]
    active = single_section(p, rows[0])
    impulse_int = BqCascade(p, active).filter([1 << 12] + [0] * 30)
    expected = signal.sosfilt(np.array(coeff_rows_to_sos(rows, p)),
                              np.array([1 << 12] + [0] * 30) / 2 ** 15)
    assert np.max(np.abs(np.array(impulse_int) / 2 ** 15 - expected)) < 2 ** -14


def test_high_q_saturates_and_decays():
    """Full-scale square wave into a high-Q section saturates; zero input then decays to within
    the stated limit-cycle bound."""
    p = DEFAULTS
    row = ref.high_q_rows(p, 0.97, 2 * np.pi / 16)
    assert section_stable(row[C_A1], row[C_A2], p.F)
    cascade = BqCascade(p, single_section(p, row))
    high = (1 << (p.BIN - 1)) - 1
    low = -(1 << (p.BIN - 1))
    square = ([high] * 8 + [low] * 8) * 20
    saturated = [cascade.step(x).saturated for x in square]
    assert any(saturated) and cascade.sat
    tail = cascade.filter([0] * 1500)
    bound = ref.limit_cycle_bound_lsb(p, [row])
    assert max(abs(v) for v in tail[-200:]) <= bound


# ------------------------------------------------------------------ registers
def test_register_reset_and_readback():
    p = DEFAULTS
    regs = BqRegisters(p)
    assert regs.read(REG_STATUS) == (0, RESP_OKAY)
    assert regs.read(REG_SECTIONS) == (p.NSEC, RESP_OKAY)
    assert regs.read(REG_COMMIT) == (0, RESP_OKAY)
    for section in range(p.NSEC):
        assert regs.read(REG_SHIFT_BASE + 4 * section) == (p.F, RESP_OKAY)
        for coeff in range(5):
            assert regs.read(REG_COEFF_BASE + 32 * section + 4 * coeff) == (0, RESP_OKAY)
    assert regs.write(REG_COEFF_BASE + 4 * C_A1, -5)[0] == RESP_OKAY
    assert regs.read(REG_COEFF_BASE + 4 * C_A1) == (to_unsigned(-5, 32), RESP_OKAY)
    assert regs.write(REG_COEFF_BASE, 0x0002_0000)[0] == RESP_OKAY   # bit 17 is the sign
    assert regs.read(REG_COEFF_BASE) == (0xFFFE_0000, RESP_OKAY)
    assert regs.read(REG_STATUS, busy=True)[0] == STATUS_BUSY


@pytest.mark.parametrize("addr", [0x00C, 0x03C, 0x040 + 4 * 4, 0x0FC, 0x100 + 4 * 5, 0x100 + 4 * 7,
                                  0x100 + 32 * 3 + 4 * 6, 0x100 + 32 * 4, 0xFFC])
def test_unmapped(addr):
    regs = BqRegisters(DEFAULTS)
    assert regs.read(addr) == (0, RESP_SLVERR)
    assert regs.write(addr, 0xFFFFFFFF) == (RESP_SLVERR, False)
    assert regs.write(addr, 0xFFFFFFFF, strb=0) == (RESP_SLVERR, False)


def test_range_and_lock():
    p = DEFAULTS
    regs = BqRegisters(p)
    for value in (0, p.NSEC + 1, 15):
        assert regs.write(REG_SECTIONS, value)[0] == RESP_SLVERR
    assert regs.write(REG_SECTIONS, 0x10 | 2)[0] == RESP_OKAY   # bits above 3:0 ignored
    assert regs.shadow.sections == 2
    assert regs.write(REG_SHIFT_BASE, p.BACC)[0] == RESP_SLVERR
    assert regs.write(REG_SHIFT_BASE, p.BACC - 1)[0] == RESP_OKAY
    assert regs.write(REG_SHIFT_BASE, 0)[0] == RESP_OKAY
    for addr in (REG_SECTIONS, REG_SHIFT_BASE, REG_COEFF_BASE, REG_COMMIT):
        before = regs.shadow.copy()
        assert regs.write(addr, 1, busy=True) == (RESP_SLVERR, False)
        assert regs.write(addr, 1, strb=0, busy=True) == (RESP_SLVERR, False)
        assert regs.shadow == before
    regs.sat = True
    assert regs.write(REG_STATUS, STATUS_SAT, strb=0x2, busy=True)[0] == RESP_OKAY and regs.sat
    assert regs.write(REG_STATUS, STATUS_SAT | STATUS_BUSY | STATUS_REJECTED, busy=True)[0] == RESP_OKAY
    assert not regs.sat
    assert regs.write(REG_COMMIT, COMMIT_START, strb=0x2) == (RESP_OKAY, False)
    assert regs.write(REG_COMMIT, 0) == (RESP_OKAY, False)
    assert regs.write(REG_COMMIT, COMMIT_START, strb=0x1) == (RESP_OKAY, True)


def test_partial_strobes():
    p = DEFAULTS
    regs = BqRegisters(p)
    rng = random.Random(SEED_REGS)
    addr = REG_COEFF_BASE + 32 + 4 * C_B2
    value = 0
    for _ in range(200):
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        image = to_unsigned(value, 32)
        merged = 0
        for lane in range(4):
            merged |= ((data if strb >> lane & 1 else image) >> (8 * lane) & 0xFF) << (8 * lane)
        value = to_signed(merged, p.BCOEFF)
        assert regs.write(addr, data, strb)[0] == RESP_OKAY
        assert regs.read(addr)[0] == to_unsigned(value, 32)
    # A partial SECTIONS write is checked on the merged field.
    assert regs.write(REG_SECTIONS, 0x0000_0300, strb=0x2)[0] == RESP_OKAY
    assert regs.write(REG_SECTIONS, 0x0, strb=0x1)[0] == RESP_SLVERR
    assert regs.write(REG_SECTIONS, 0x3, strb=0x1)[0] == RESP_OKAY and regs.shadow.sections == 3
    assert regs.write(REG_SHIFT_BASE, 0xFF, strb=0x1)[0] == RESP_SLVERR   # field 63 > BACC-1
    assert regs.write(REG_SHIFT_BASE, 0xFFFF_FF05, strb=0xE)[0] == RESP_OKAY
    assert regs.shadow.shifts[0] == p.F


def test_verdict_sets_rejected():
    p = DEFAULTS
    regs = BqRegisters(p)
    regs.write(REG_COEFF_BASE + 4 * C_A2, 1 << p.F)
    assert not regs.verdict() and regs.rejected
    assert regs.read(REG_STATUS)[0] == STATUS_REJECTED
    regs.write(REG_COEFF_BASE + 4 * C_A2, (1 << p.F) - 1)
    assert regs.verdict() and regs.rejected   # REJECTED keeps its value until the swap
    regs.write(REG_SHIFT_BASE, p.F - 1)       # the verdict follows the shadow SHIFT
    assert not regs.verdict()
    regs.write(REG_SHIFT_BASE, p.F + 1)
    regs.write(REG_COEFF_BASE + 4 * C_A2, 1 << p.F)
    assert regs.verdict()
    regs.swapped()
    assert not regs.rejected
    assert BqSet([[0] * 5], [0], 1).copy() == BqSet([[0] * 5], [0], 1)
    assert (C_B0, C_B1, C_B2, C_A1, C_A2) == (0, 1, 2, 3, 4)
    assert REG_COMMIT == 4
