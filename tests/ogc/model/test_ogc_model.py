"""Tests of the bit-true model against independent references: the correction in double
precision (numpy) within the rounding bound, the worked numbers of the specification, the
contract's pass-through, an exact integer mean for the calibration, the framing table and the
register rules."""

import random
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ogc_model import (  # noqa: E402
    CTRL_CAL_START, OKAY, REG_COMMIT, REG_CTRL, REG_GAIN_BASE, REG_OFFSET_BASE, REG_STATUS,
    REG_CAL_RESULT_BASE, SLVERR, STATUS_BUSY, STATUS_CAL_DONE, STATUS_FRAME_ERR, FrameCounter,
    OgcParams, RegModel, bypass, bypass_contract, cal_accumulator, cal_mean, cal_results, correct,
    frame_channels, process, to_unsigned)

SETS = {
    "defaults": OgcParams(4, 16, 18, 16),
    "nch1": OgcParams(1, 16, 18, 16),
    "bout_above_bin": OgcParams(4, 12, 18, 20),
    "bout_below_bin": OgcParams(4, 16, 18, 10),
    "wide": OgcParams(8, 24, 24, 32),
    "shift_left": OgcParams(2, 8, 4, 32),     # SH = -22: exact left shift
    "sh_zero": OgcParams(2, 8, 10, 16),       # SH = 0
    "smallest": OgcParams(1, 2, 4, 2),
}


def float_reference(x, offset, gain, params):
    """(x - OFFSET) * GAIN in output LSBs, in double precision, and its saturated value."""
    value = (np.float64(x) - np.float64(offset)) * np.float64(gain) / np.float64(params.UNITY)
    value *= np.float64(2.0) ** (params.BOUT - params.BIN)
    return value, min(max(value, params.y_min), params.y_max)


def corner_values(params, rng, count):
    xs = [params.x_min, params.x_max, 0, -1, 1] + [rng.randint(params.x_min, params.x_max) for _ in range(count)]
    offsets = [params.offset_min, params.offset_max, 0, -1, 1] + \
        [rng.randint(params.offset_min, params.offset_max) for _ in range(count)]
    gains = [params.gain_min, params.gain_max, params.UNITY, 0, -params.UNITY, 1, -1] + \
        [rng.randint(params.gain_min, params.gain_max) for _ in range(count)]
    return xs, offsets, gains


@pytest.mark.parametrize("name", sorted(SETS))
def test_correction_against_float(name):
    """Error against the double-precision reference below 1/2 output LSB (0 when SH <= 0);
    saturation exactly when the reference leaves the output range; SAT flag with every clamp."""
    params = SETS[name]
    rng = random.Random(0x0C0FFEE ^ hash(name) & 0xFFFF)
    xs, offsets, gains = corner_values(params, rng, 40)
    bound = 0.5 if params.SH > 0 else 0.0
    checked = 0
    for x in xs:
        for offset in offsets[:12]:
            for gain in gains[:14]:
                y, sat = correct(x, offset, gain, params)
                exact, clipped = float_reference(x, offset, gain, params)
                assert params.y_min <= y <= params.y_max
                if exact > params.y_max + bound or exact < params.y_min - bound:
                    assert sat and y == clipped, (x, offset, gain, y, exact)
                elif not sat:
                    error = y - exact
                    # Round half up: -1/2 < error <= 1/2.
                    assert -bound < error <= bound or (bound == 0 and error == 0), (x, offset, gain, y, exact)
                else:
                    # Clamped by rounding at the range edge: within half an LSB of the edge.
                    assert abs(exact - y) <= bound + 1e-9 or (exact > params.y_max or exact < params.y_min)
                checked += 1
    assert checked > 1000


@pytest.mark.parametrize("name", sorted(name for name, params in SETS.items() if params.SH > 0))
def test_rounding_ties_go_up(name):
    """A product exactly half an output LSB above an integer rounds toward plus infinity."""
    params = SETS[name]
    # GAIN = 2^j and d = odd * 2^(SH-1-j) make p = odd * 2^(SH-1): a tie of odd/2 output LSBs.
    checked = False
    j = min(params.SH - 1, params.BGAIN - 2)
    for odd in (3, -3, 1, -1, 5, -5):
        x = odd << (params.SH - 1 - j)
        if not params.x_min <= x <= params.x_max:
            continue
        y, _ = correct(x, 0, 1 << j, params)
        assert y == (odd + 1) // 2, f"tie {odd}/2 rounded to {y}"
        checked = True
    assert checked, "no tie case was representable"


def test_worked_numbers():
    """The worked numbers of the specification's Arithmetic section."""
    p = SETS["defaults"]
    assert (p.SH, p.PW, p.RW, p.UNITY, p.CAL_W) == (16, 36, 20, 65536, 32)
    assert correct(1000, 200, 81920, p) == (1000, False)
    assert correct(3, 0, 32768, p) == (2, False)
    assert correct(-3, 0, 32768, p) == (-1, False)
    assert correct(-32768, 0, -131072, p) == (32767, True)
    assert correct(32767, 0, 131071, p) == (32767, True)
    assert correct(-32768, 65535, 131071, p) == (-32768, True)
    p10 = SETS["bout_below_bin"]
    assert correct(32767, 0, p10.UNITY, p10) == (511, True)
    assert bypass(32767, p10) == (511, True)
    assert bypass(-32768, p10) == (-512, False)
    wide = SETS["wide"]
    assert (wide.SW, wide.MW, wide.OW, wide.DW, wide.PW, wide.SH, wide.RW, wide.UNITY, wide.CAL_W) == \
        (24, 32, 25, 26, 50, 14, 36, 4194304, 40)


@pytest.mark.parametrize("name", sorted(SETS))
def test_bypass_is_the_contract_pass_through(name):
    params = SETS[name]
    rng = random.Random(7)
    if params.BIN <= 12:
        xs = range(params.x_min, params.x_max + 1)
    else:
        xs = [params.x_min, params.x_max, 0, -1, 1] + [rng.randint(params.x_min, params.x_max) for _ in range(3000)]
    for x in xs:
        assert bypass(x, params) == bypass_contract(x, params), x


def test_gain_extremes_full_scale():
    """Gain -2 and the largest gain below 2 at full scale saturate with SAT, both signs."""
    for params in SETS.values():
        for x in (params.x_min, params.x_max):
            for gain in (params.gain_min, params.gain_max):
                y, sat = correct(x, 0, gain, params)
                exact, clipped = float_reference(x, 0, gain, params)
                if abs(exact) > params.y_max + 1:
                    assert sat and y == clipped


def test_frame_counter_table():
    """The table of "Channels and framing": early TLAST, missing TLAST, NCH = 1."""
    counter = FrameCounter(4)
    assert counter.admit(False) == (0, False)
    assert counter.admit(True) == (1, True)        # early TLAST ends the frame
    assert counter.admit(False) == (0, False)
    assert counter.admit(False) == (1, False)
    assert counter.admit(False) == (2, False)
    assert counter.admit(False) == (3, True)       # missing TLAST on NCH-1
    assert counter.admit(False) == (3, True)       # held at NCH-1
    assert counter.admit(True) == (3, False)       # the TLAST beat ends it
    assert counter.admit(False) == (0, False)
    one = FrameCounter(1)
    assert [one.admit(t) for t in (True, False, True, True)] == [(0, False), (0, True), (0, False), (0, False)]
    channels, errors, starts = frame_channels([0, 0, 0, 1, 0, 1, 0, 0, 0, 0, 0, 1], 4)
    assert channels == [0, 1, 2, 3, 0, 1, 0, 1, 2, 3, 3, 3]
    assert errors == [False, False, False, False, False, True, False, False, False, True, True, False]
    assert starts == [0, 4, 6, 12]


def test_process_lasts_and_sat():
    params = SETS["defaults"]
    xs = [params.x_max, 0, 0, params.x_min, 5, 6]
    tlasts = [0, 0, 0, 1, 0, 1]
    offsets = [0, 0, 0, 0]
    gains = [params.gain_max, params.UNITY, params.UNITY, params.gain_max]
    ys, lasts, sats, frame_err = process(xs, tlasts, [(offsets, gains)] * len(xs), params)
    assert ys[0] == params.y_max and ys[3] == params.y_min
    # The early TLAST on channel 1 is not channel NCH-1: m_axis_tlast stays low there.
    assert lasts == [0, 0, 0, 1, 0, 0] and sats == {0, 3} and frame_err


@pytest.mark.parametrize("log2", [0, 1, 5, 16])
def test_cal_mean_exact(log2):
    """The calibration mean against an exact numpy floor division, at the accumulator's width."""
    rng = np.random.default_rng(1234 + log2)
    for params in (SETS["defaults"], SETS["wide"], SETS["smallest"]):
        count = 1 << log2
        cases = [np.full(count, params.x_min), np.full(count, params.x_max),
                 rng.integers(params.x_min, params.x_max + 1, count)]
        for samples in cases:
            samples = [int(v) for v in samples]
            expected = int(np.floor_divide(np.sum(np.asarray(samples, dtype=np.int64)), np.int64(count)))
            assert cal_mean(samples, log2) == expected
            assert cal_accumulator(samples, log2, params) == expected
            assert params.x_min <= expected <= params.x_max


def test_cal_results_windows():
    xs = list(range(100, 124))
    channels, _, _ = frame_channels([(i % 4) == 3 for i in range(24)], 4)
    assert cal_results(xs, channels, 4, 1, 4) == [(104 + 108) >> 1, (105 + 109) >> 1, (106 + 110) >> 1,
                                                  (107 + 111) >> 1]
    assert cal_results(xs, channels, 0, 3, 4) is None
    # Negative sums floor toward minus infinity.
    assert cal_mean([-3, 0], 1) == -2


def test_reg_model_rules():
    p = SETS["defaults"]
    regs = RegModel(p)
    assert regs.read(REG_STATUS) == (0, OKAY)
    assert regs.read(REG_GAIN_BASE) == (p.UNITY, OKAY)
    assert regs.read(REG_OFFSET_BASE + 4 * p.NCH) == (0, SLVERR)
    # OFFSET: BIN+1 bits, sign-extended; upper bits ignored; partial strobes on the image.
    assert regs.write(REG_OFFSET_BASE + 4, 0x0001FFFF, 0xF)[0] == OKAY
    assert regs.read(REG_OFFSET_BASE + 4) == (0xFFFFFFFF, OKAY)
    assert regs.write(REG_OFFSET_BASE + 4, 0x00000012, 0x2)[0] == OKAY   # byte 1 = 0x00
    assert regs.read(REG_OFFSET_BASE + 4)[0] == to_unsigned(-(1 << 16) | 0xFF, 32)
    # Lock while BUSY.
    assert regs.write(REG_GAIN_BASE, 1, 0xF, busy=True)[0] == SLVERR
    assert regs.write(REG_COMMIT, 1, 0xF, busy=True)[0] == SLVERR
    assert regs.write(REG_COMMIT, 1, 0xF) == (OKAY, True, None)
    assert regs.write(REG_COMMIT, 1, 0x2) == (OKAY, False, None)
    # CTRL: CAL_LOG2 range, CAL_START refused while running, CAL_START reads 0.
    assert regs.write(REG_CTRL, 17 << 8, 0x2)[0] == SLVERR
    assert regs.write(REG_CTRL, (16 << 8) | CTRL_CAL_START | 1, 0x3) == (OKAY, False, 16)
    assert regs.read(REG_CTRL) == ((16 << 8) | 1, OKAY)
    assert regs.write(REG_CTRL, CTRL_CAL_START, 0x1, cal_busy=True)[0] == SLVERR
    assert regs.read(REG_CTRL) == ((16 << 8) | 1, OKAY)
    assert regs.write(REG_CTRL, 0, 0x1, cal_busy=True)[0] == OKAY
    assert regs.read(REG_CTRL) == (16 << 8, OKAY)
    assert regs.write(REG_CTRL, 31 << 8, 0x1)[0] == OKAY   # byte 1 not strobed: no range check
    # STATUS W1C by byte; BUSY read only; always OKAY.
    regs.set_sat([0, 3])
    regs.set_frame_err()
    regs.post_cal([1, 2, 3, 4])
    assert regs.read(REG_STATUS, busy=True)[0] == STATUS_BUSY | STATUS_CAL_DONE | STATUS_FRAME_ERR | (9 << 8)
    assert regs.write(REG_STATUS, 0xFFFFFFFF, 0x1)[0] == OKAY
    assert regs.read(REG_STATUS)[0] == 9 << 8
    assert regs.write(REG_STATUS, 1 << 8, 0x2)[0] == OKAY
    assert regs.read(REG_STATUS)[0] == 8 << 8
    assert regs.read(REG_CAL_RESULT_BASE + 8) == (3, OKAY)
    assert regs.write(REG_CAL_RESULT_BASE, 0, 0xF)[0] == SLVERR
    for offset in regs.unmapped_offsets():
        assert regs.read(offset) == (0, SLVERR) and regs.write(offset, 0, 0xF)[0] == SLVERR


def test_illegal_sets():
    assert OgcParams().broken_rules() == []
    assert OgcParams(8, 24, 24, 32).broken_rules() == []
    assert OgcParams(1, 2, 4, 2).broken_rules() == []
    assert OgcParams(0, 16, 18, 16).broken_rules() == ["ogc_illegal_nch_out_of_range"]
    assert OgcParams(9, 16, 18, 16).broken_rules() == ["ogc_illegal_nch_out_of_range"]
    assert OgcParams(4, 1, 18, 16).broken_rules() == ["ogc_illegal_bin_out_of_range"]
    assert OgcParams(4, 25, 18, 16).broken_rules() == ["ogc_illegal_bin_out_of_range"]
    assert OgcParams(4, 16, 3, 16).broken_rules() == ["ogc_illegal_bgain_out_of_range"]
    assert OgcParams(4, 16, 25, 16).broken_rules() == ["ogc_illegal_bgain_out_of_range"]
    assert OgcParams(4, 16, 18, 1).broken_rules() == ["ogc_illegal_bout_out_of_range"]
    assert OgcParams(4, 16, 18, 33).broken_rules() == ["ogc_illegal_bout_out_of_range"]
    # The array rule cannot fire in range: the largest array is 8 x 40 bits.
    assert max(OgcParams(n, b, 4, 2).array_bits for n in range(1, 9) for b in range(2, 25)) == 320
