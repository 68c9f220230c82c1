"""Tests of the bit-true FIR model against hand-computed values from doc/fir/spec.rst."""

import random
import sys
from pathlib import Path

import pytest

# The model modules sit beside this file (pytest runs in importlib mode).
sys.path.insert(0, str(Path(__file__).resolve().parent))

from fir_model import (
    FirFilter,
    FirParams,
    commit_accepts,
    round_saturate,
    tap_abs_sum,
    to_signed,
    to_unsigned,
)

DEFAULTS = FirParams()


# ---------------------------------------------------------------- derived values

@pytest.mark.parametrize(
    "params, passes, last_lanes, tree_stages, k_stages, latency",
    [
        (FirParams(), 8, 4, 1, 7, 15),              # 32/4 = 8 passes, all lanes in the last
        (FirParams(N=33, L=4), 9, 1, 1, 7, 16),     # ceil(33/4) = 9, 33 - 8*4 = 1
        (FirParams(N=8, L=8), 1, 8, 2, 8, 9),       # N = L: one pass, L > 4 needs two stages
        (FirParams(N=4, L=4), 1, 4, 1, 7, 8),       # N = L = 4: one pass, one tree stage
        (FirParams(N=32, L=1), 32, 1, 0, 6, 38),    # L = 1: no tree
        (FirParams(N=256, L=16), 16, 16, 2, 8, 24),  # largest supported
        (FirParams(N=2, L=2), 1, 2, 1, 7, 8),       # smallest N
        (FirParams(N=37, L=5), 8, 2, 2, 8, 16),     # ceil(37/5) = 8, 37 - 7*5 = 2
    ],
)
def test_derived_schedule(params, passes, last_lanes, tree_stages, k_stages, latency):
    assert params.P == passes
    assert params.R == last_lanes
    assert params.tree_stages == tree_stages
    assert params.K == k_stages
    assert params.latency == latency


def test_derived_defaults_widths():
    assert DEFAULTS.as_dict() == {"N": 32, "BIN": 8, "BCOEFF": 12, "BACC": 24, "BOUT": 12, "L": 4}
    assert DEFAULTS.s_width == 8          # 8*ceil(8/8)
    assert DEFAULTS.m_width == 16         # 8*ceil(12/8)
    assert DEFAULTS.qout_width == 5       # ceil(log2 24) = 5 (16 < 24 <= 32)
    assert DEFAULTS.qout_reset == 7       # 8 + 12 - 1 - 12
    assert DEFAULTS.sum_bound == 65536    # 2^(24 - 8)
    assert DEFAULTS.illegal_reasons() == []


def test_derived_other_widths():
    wide = FirParams(N=16, BIN=16, BCOEFF=16, BACC=40, BOUT=20, L=2)
    assert wide.s_width == 16             # 8*ceil(16/8)
    assert wide.m_width == 24             # 8*ceil(20/8)
    assert wide.qout_width == 6           # ceil(log2 40) = 6
    assert wide.qout_reset == 11          # 16 + 16 - 1 - 20
    assert wide.sum_bound == 1 << 24      # 2^(40 - 16)
    assert FirParams(BACC=32, BOUT=24).qout_width == 5   # ceil(log2 32) = 5 holds 0..31
    assert FirParams(BACC=33, BOUT=24).qout_width == 6   # ceil(log2 33) = 6 holds 0..32
    assert FirParams(BIN=9, BACC=24).s_width == 16       # 8*ceil(9/8)
    narrow = FirParams(N=4, BIN=2, BCOEFF=2, BACC=4, BOUT=4, L=1)
    assert narrow.qout_reset == 0         # max(0, 2 + 2 - 1 - 4) = max(0, -1)
    assert narrow.illegal_reasons() == []


# ---------------------------------------------------------------- illegal parameters

@pytest.mark.parametrize(
    "fields, reasons",
    [
        ({"N": 1, "L": 1}, ["fir_illegal_n_out_of_range"]),
        ({"N": 257, "L": 4}, ["fir_illegal_n_out_of_range"]),
        ({"L": 0}, ["fir_illegal_l_out_of_range"]),
        ({"L": 17}, ["fir_illegal_l_out_of_range"]),
        ({"N": 4, "L": 5}, ["fir_illegal_l_greater_than_n"]),
        ({"BIN": 1}, ["fir_illegal_bin_out_of_range"]),
        ({"BIN": 17, "BACC": 30}, ["fir_illegal_bin_out_of_range"]),
        ({"BCOEFF": 1}, ["fir_illegal_bcoeff_out_of_range"]),
        ({"BCOEFF": 17, "BACC": 26}, ["fir_illegal_bcoeff_out_of_range"]),
        ({"BACC": 19}, ["fir_illegal_bacc_below_bin_plus_bcoeff"]),
        ({"BIN": 16, "BCOEFF": 16, "BACC": 41}, ["fir_illegal_bacc_out_of_range"]),
        ({"BOUT": 1}, ["fir_illegal_bout_out_of_range"]),
        ({"BACC": 40, "BOUT": 33}, ["fir_illegal_bout_out_of_range"]),
        ({"BOUT": 25}, ["fir_illegal_bout_greater_than_bacc"]),
        ({"N": 1, "L": 2}, ["fir_illegal_n_out_of_range", "fir_illegal_l_greater_than_n"]),
        (
            {"BIN": 17, "BACC": 24, "BOUT": 25},
            [
                "fir_illegal_bin_out_of_range",
                "fir_illegal_bacc_below_bin_plus_bcoeff",
                "fir_illegal_bout_greater_than_bacc",
            ],
        ),
    ],
)
def test_illegal_reasons(fields, reasons):
    assert FirParams(**fields).illegal_reasons() == reasons


@pytest.mark.parametrize(
    "fields",
    [
        {"N": 2, "L": 2},
        {"N": 256, "L": 16},
        {"N": 256, "L": 1},
        {"BIN": 2, "BCOEFF": 2, "BACC": 4, "BOUT": 2},
        {"BIN": 16, "BCOEFF": 16, "BACC": 32, "BOUT": 32},
        {"BIN": 16, "BCOEFF": 16, "BACC": 40, "BOUT": 32},
        {"BACC": 20},
        {"BOUT": 24},
    ],
)
def test_legal_edges(fields):
    assert FirParams(**fields).illegal_reasons() == []


# ---------------------------------------------------------------- two's complement conversions

def test_to_signed_to_unsigned_values():
    assert to_signed(0xFF, 8) == -1
    assert to_signed(0x80, 8) == -128
    assert to_signed(0x7F, 8) == 127
    assert to_signed(0x1FF, 8) == -1          # only the low 8 bits count
    assert to_signed(0x800, 12) == -2048
    assert to_unsigned(-1, 12) == 0xFFF
    assert to_unsigned(-2048, 12) == 0x800
    assert to_unsigned(2047, 12) == 0x7FF
    assert to_unsigned(-2048, 16) == 0xF800   # sign extension as on m_axis_tdata


@pytest.mark.parametrize("bits", [2, 8, 12, 24, 32, 40])
def test_to_signed_to_unsigned_round_trip(bits):
    rng = random.Random(f"round-trip-{bits}")
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    values = [low, low + 1, -1, 0, 1, high - 1, high] + [rng.randint(low, high) for _ in range(200)]
    for value in values:
        raw = to_unsigned(value, bits)
        assert 0 <= raw < (1 << bits)
        assert to_signed(raw, bits) == value
    for raw in [0, 1, (1 << bits) - 1] + [rng.randrange(1 << bits) for _ in range(200)]:
        assert to_unsigned(to_signed(raw, bits), bits) == raw


# ---------------------------------------------------------------- commit bound

def test_bound_defaults():
    at_bound = [-2048] * 31 + [2047]        # 31*2048 + 2047 = 63488 + 2047 = 65535
    over_bound = [-2048] * 32               # 32*2048 = 65536 = 2^16
    assert tap_abs_sum(at_bound) == 65535
    assert tap_abs_sum(over_bound) == 65536
    assert commit_accepts(DEFAULTS, at_bound)
    assert not commit_accepts(DEFAULTS, over_bound)
    assert commit_accepts(DEFAULTS, [0] * 32)
    assert commit_accepts(DEFAULTS, [2047] * 32)            # 32*2047 = 65504
    assert commit_accepts(DEFAULTS, [-2048] * 16 + [2047] * 16)   # 32768 + 32752 = 65520
    # 32 taps of magnitude at most 2048 reach 65536 only when every tap is -2048,
    # so all 32 at -2048 is the only set of one LSB over the bound.


def test_bound_at_defaults_is_the_accumulator_range():
    # Worst case for the set at the bound: x = -128 under the 31 negative taps and x = +127
    # under b_31 = 2047 gives 31*262144 + 127*2047 = 8126464 + 259969 = 8386433 <= 2^23 - 1.
    at_bound = [-2048] * 31 + [2047]
    model = FirFilter(DEFAULTS, at_bound, 7)
    for sample in [127] + [-128] * 31:       # oldest sample meets b_31
        acc = model.accumulate(sample)
    assert acc == 8386433
    # Opposite signs: 31*(-2048*127) + 2047*(-128) = -8062976 - 262016 = -8324992.
    for sample in [-128] + [127] * 31:
        acc = model.accumulate(sample)
    assert acc == -8324992
    # One LSB over the bound: 32 * 2^18 = 2^23 does not fit in 24 signed bits.
    over = FirFilter(DEFAULTS, [-2048] * 32, 7)
    with pytest.raises(AssertionError):
        over.filter([-128] * 32)


def test_bound_other_parameters():
    params = FirParams(N=4, BIN=16, BCOEFF=16, BACC=32, BOUT=16, L=2)
    assert params.sum_bound == 65536          # 2^(32 - 16)
    assert commit_accepts(params, [-32768, 32767, 0, 0])          # 65535
    assert not commit_accepts(params, [-32768, -32768, 0, 0])     # 65536
    small = FirParams(N=2, BIN=8, BCOEFF=12, BACC=20, BOUT=12, L=1)
    assert small.sum_bound == 4096            # 2^(20 - 8)
    assert commit_accepts(small, [-2048, 2047])                   # 4095
    assert not commit_accepts(small, [-2048, -2048])              # 4096


def test_accepted_sets_never_overflow():
    # Random sets scaled under the bound, driven with the worst-case sign pattern.
    rng = random.Random("accepted-sets")
    for params in [FirParams(), FirParams(N=33, L=4), FirParams(N=8, BACC=20, L=8), FirParams(N=5, BACC=21, L=1)]:
        for _ in range(20):
            taps = [rng.randint(-2048, 2047) for _ in range(params.N)]
            while not commit_accepts(params, taps):
                taps = [tap // 2 for tap in taps]
            model = FirFilter(params, taps, params.qout_reset)
            worst = [-128 if tap >= 0 else 127 for tap in reversed(taps)]
            best = [127 if tap >= 0 else -128 for tap in reversed(taps)]
            model.filter(worst)
            model.filter(best)


# ---------------------------------------------------------------- overflow checks in folded order

def test_lane_partial_sum_overflow_is_caught():
    # BACC = 20 holds -524288..524287. N = 4, L = 2: lane 0 sums taps 0 and 2, lane 1 taps 1 and 3.
    params = FirParams(N=4, BIN=8, BCOEFF=12, BACC=20, BOUT=12, L=2)
    model = FirFilter(params, [-2048, 2047, -2048, 2047], 0)
    # x = -128 everywhere: products 262144, -262016, 262144, -262016.
    # Running sum in tap order: 262144, 128, 262272, 256 (fits), but lane 0 holds
    # 262144 + 262144 = 524288, one over the range.
    with pytest.raises(AssertionError, match="lane 0"):
        model.filter([-128] * 4)


def test_tree_partial_sum_overflow_is_caught():
    # N = L = 8, BACC = 20: two tree stages; stage 0 adds lanes (4, 5) as a pair.
    params = FirParams(N=8, BIN=8, BCOEFF=12, BACC=20, BOUT=12, L=8)
    model = FirFilter(params, [2047, 2047, 0, 0, -2048, -2048, 0, 0], 0)
    # x = -128: products -262016, -262016, 0, 0, 262144, 262144, 0, 0.
    # Running sums: -262016, -524032, ..., -261888, 256 (all fit); each lane holds one product.
    # The pair of lanes 4 and 5 is 524288, one over.
    with pytest.raises(AssertionError, match="tree stage 0"):
        model.filter([-128] * 8)


# ---------------------------------------------------------------- rounding and saturation

@pytest.mark.parametrize(
    "acc, expected",
    [
        (320, 3),      # +2.5 LSB (2.5 * 128): tie goes up, (320 + 64) >> 7 = 384 / 128 = 3
        (-320, -2),    # -2.5 LSB: (-320 + 64) >> 7 = floor(-256 / 128) = -2
        (-192, -1),    # -1.5 LSB: (-192 + 64) >> 7 = floor(-1.0) = -1 (spec example)
        (192, 2),      # +1.5 LSB: (192 + 64) >> 7 = 2 (spec example)
        (64, 1),       # +0.5 LSB: 128 >> 7 = 1
        (-64, 0),      # -0.5 LSB: 0 >> 7 = 0
        (63, 0),       # just under +0.5: 127 >> 7 = 0
        (-65, -1),     # just under -0.5: floor(-1 / 128) = -1
        (262144, 2047),    # +1.0 = 2^18: rounds to 2048, saturates to 2047 (spec example)
        (262080, 2047),    # 2047.5 LSB: rounds to 2048, saturates
        (262079, 2047),    # 2047.49 LSB: (262079 + 64) >> 7 = 262143 >> 7 = 2047, no saturation
        (-262144, -2048),  # -1.0: (-262080) >> 7 = floor(-2047.5) = -2048, exactly full scale
        (-262209, -2048),  # -2048.5 LSB - 1/128: (-262145) >> 7 = -2049, saturates to -2048
        (8388607, 2047),   # accumulator maximum
        (-8388608, -2048),  # accumulator minimum
    ],
)
def test_round_saturate_defaults(acc, expected):
    assert round_saturate(DEFAULTS, acc, 7) == expected


def test_round_saturate_qout_zero():
    # Qout = 0: no rounding add, only the clamp to [-2048, 2047].
    assert round_saturate(DEFAULTS, 5, 0) == 5
    assert round_saturate(DEFAULTS, -5, 0) == -5
    assert round_saturate(DEFAULTS, 2047, 0) == 2047
    assert round_saturate(DEFAULTS, 2048, 0) == 2047
    assert round_saturate(DEFAULTS, -2048, 0) == -2048
    assert round_saturate(DEFAULTS, -2049, 0) == -2048
    wide = FirParams(BOUT=24)
    assert round_saturate(wide, 8388607, 0) == 8388607      # BOUT = BACC: identity
    assert round_saturate(wide, -8388608, 0) == -8388608


def test_round_saturate_qout_max():
    # Qout = BACC - 1 = 23: the rounding constant is 2^22, the add is 25 bits wide.
    assert round_saturate(DEFAULTS, 1 << 22, 23) == 1          # +0.5: (2^22 + 2^22) >> 23 = 1
    assert round_saturate(DEFAULTS, -(1 << 22), 23) == 0       # -0.5: 0 >> 23 = 0
    assert round_saturate(DEFAULTS, (1 << 22) - 1, 23) == 0    # (2^23 - 1) >> 23 = 0
    assert round_saturate(DEFAULTS, (1 << 23) - 1, 23) == 1    # (2^23 - 1 + 2^22) >> 23 = 1
    assert round_saturate(DEFAULTS, -(1 << 23), 23) == -1      # (-2^22) >> 23 = -1
    assert round_saturate(DEFAULTS, -(1 << 22) - 1, 23) == -1  # (-1) >> 23 = -1


def test_round_saturate_rejects_out_of_contract():
    with pytest.raises(AssertionError):
        round_saturate(DEFAULTS, 0, 24)                 # QOUT above BACC - 1
    with pytest.raises(AssertionError):
        round_saturate(DEFAULTS, 1 << 23, 7)            # accumulator beyond 24 signed bits


def test_saturation_alternating_taps_full_scale_negative():
    # b_i = +2047, -2047, ... (sum |b| = 32*2047 = 65504, accepted). Input alternates
    # -128 (full-scale negative) and +127 starting with -128 at n = 0.
    taps = [2047 if index % 2 == 0 else -2047 for index in range(32)]
    assert commit_accepts(DEFAULTS, taps)
    model = FirFilter(DEFAULTS, taps, 7)
    samples = [-128 if n % 2 == 0 else 127 for n in range(40)]
    outputs = model.filter(samples)
    # n = 0: acc = 2047 * -128 = -262016, (-262016 + 64) >> 7 = floor(-2046.5) = -2047.
    assert outputs[0] == -2047
    # n = 1: 2047*127 + (-2047)*(-128) = 259969 + 262016 = 521985, (522049) >> 7 = 4078 -> 2047.
    assert outputs[1] == 2047
    # n >= 31, n even: 16 even taps see -128, 16 odd taps see +127:
    # 16*(2047*-128) + 16*(-2047*127) = -4192256 - 4159504 = -8351760 -> -65248 -> -2048.
    # n odd: +8351760 -> 65248 -> 2047. Both ends saturate, and the accumulator holds.
    for n in range(31, 40):
        acc_expected = -8351760 if n % 2 == 0 else 8351760
        assert outputs[n] == (-2048 if n % 2 == 0 else 2047), n
        assert acc_expected == sum(tap * samples[n - index] for index, tap in enumerate(taps))


def test_saturation_all_negative_taps_constant_negative_input():
    # Full-scale negative input under all-negative taps at the bound: x = -128, b_i = -2047:
    # acc = 32 * 262016 = 8384512 < 2^23, -> (8384576) >> 7 = 65504 -> 2047 (max positive).
    model = FirFilter(DEFAULTS, [-2047] * 32, 7)
    outputs = model.filter([-128] * 32)
    assert outputs[0] == 2047          # 262016 + 64 = 262080 -> 2047.5 floor 2047, no clamp needed
    assert outputs[-1] == 2047
    assert model.accumulate(-128) == 8384512


# ---------------------------------------------------------------- hand-computed streams

def test_hand_vector_exact_division():
    # N = 4, L = 2, defaults widths, Qout = 7. b = [512, 256, -128, 64].
    params = FirParams(N=4, L=2)
    model = FirFilter(params, [512, 256, -128, 64], 7)
    samples = [100, -50, 20, 127, 0]
    expected_acc = [
        51200,    # 512*100
        0,        # 512*-50 + 256*100 = -25600 + 25600
        -15360,   # 512*20 + 256*-50 - 128*100 = 10240 - 12800 - 12800
        82944,    # 512*127 + 256*20 - 128*-50 + 64*100 = 65024 + 5120 + 6400 + 6400
        26752,    # 512*0 + 256*127 - 128*20 + 64*-50 = 32512 - 2560 - 3200
    ]
    expected_y = [
        400,      # 51200 / 128 = 400 exactly
        0,
        -120,     # -15360 / 128
        648,      # 82944 / 128
        209,      # 26752 / 128 = 209.0
    ]
    for sample, acc in zip(samples, expected_acc):
        assert model.accumulate(sample) == acc
    model.reset()
    model.set_bank([512, 256, -128, 64], 7)
    assert model.filter(samples) == expected_y


def test_hand_vector_with_rounding():
    # N = 4, L = 4, Qout = 2 (quarter LSBs). b = [3, 5, -7, 11], x = 10, -3, 7, 2, 0.
    params = FirParams(N=4, L=4)
    model = FirFilter(params, [3, 5, -7, 11], 2)
    samples = [10, -3, 7, 2, 0]
    # acc0 = 3*10 = 30                         -> (30 + 2) >> 2 = 8        (7.5 -> 8, tie up)
    # acc1 = 3*-3 + 5*10 = 41                  -> (43) >> 2 = 10           (10.25 -> 10)
    # acc2 = 3*7 + 5*-3 - 7*10 = -64           -> (-62) >> 2 = -16         (-16 exactly)
    # acc3 = 3*2 + 5*7 - 7*-3 + 11*10 = 172    -> (174) >> 2 = 43          (43 exactly)
    # acc4 = 0 + 5*2 - 7*7 + 11*-3 = -72       -> (-70) >> 2 = -18         (-18 exactly)
    assert [model.accumulate(sample) for sample in samples] == [30, 41, -64, 172, -72]
    model.reset()
    model.set_bank([3, 5, -7, 11], 2)
    assert model.filter(samples) == [8, 10, -16, 43, -18]
    # One more sample, x = -1: 3*-1 + 5*0 - 7*2 + 11*7 = -3 - 14 + 77 = 60 -> 62 >> 2 = 15 (15.0)
    # and x = 1: 3*1 + 5*-1 - 7*0 + 11*2 = 20 -> 22 >> 2 = 5 (5.0);
    # x = -3: 3*-3 + 5*1 - 7*-1 + 11*0 = 3 -> 5 >> 2 = 1 (0.75 -> 1);
    # x = 0: 3*0 + 5*-3 - 7*1 + 11*-1 = -33 -> -31 >> 2 = -8 (-8.25 -> -8).
    assert model.filter([-1, 1, -3, 0]) == [15, 5, 1, -8]


def test_reset_zero_history():
    taps = [700, -300, 25, 9] * 8
    model = FirFilter(DEFAULTS, taps, 7)
    model.filter([100, -128, 127, 55, -3])
    model.reset()
    assert model.history == [0] * 32
    assert model.taps == [0] * 32
    assert model.qout == 7
    assert model.push(-128) == 0            # taps are zero after reset
    model.reset()
    model.set_bank(taps, 7)
    # y(0) = b0 x(0) rounded: 700 * 100 = 70000, (70064) >> 7 = 547 (546.875 -> 547).
    assert model.push(100) == 547
    assert model.history == [100] + [0] * 31


def test_impulse_response_reproduces_taps():
    # Qout = 0 and BOUT = BACC: the output is the accumulator, so a unit impulse returns b_i.
    params = FirParams(N=33, BOUT=24, L=4)
    rng = random.Random("impulse")
    taps = [rng.randint(-2048, 2047) for _ in range(33)]
    model = FirFilter(params, taps, 0)
    assert model.filter([1] + [0] * 40) == taps + [0] * 8
    # At the defaults x = -128 (-1.0) and Qout = 7 give -b_i exactly: (-128 b + 64) >> 7 = -b.
    taps = [rng.randint(-2047, 2047) for _ in range(32)]
    model = FirFilter(DEFAULTS, taps, 7)
    assert model.filter([-128] + [0] * 31) == [-tap for tap in taps]


def test_set_bank_keeps_history():
    rng = random.Random("swap")
    first = [rng.randint(-1024, 1023) for _ in range(33)]
    second = [rng.randint(-1024, 1023) for _ in range(33)]
    params = FirParams(N=33, L=4)
    model = FirFilter(params, first, 7)
    samples = [rng.randint(-128, 127) for _ in range(50)]
    model.filter(samples[:40])
    kept = list(model.history)
    model.set_bank(second, 5)
    assert model.history == kept
    for n in range(40, 50):
        output = model.push(samples[n])
        acc = sum(tap * samples[n - index] for index, tap in enumerate(second))
        assert output == max(-2048, min(2047, (acc + 16) >> 5))


def test_history_order():
    model = FirFilter(FirParams(N=4, L=2))
    model.filter([1, 2, 3])
    assert model.history == [3, 2, 1, 0]     # history[i] = x(n - i)
    model.push(4)
    model.push(5)
    assert model.history == [5, 4, 3, 2]


def test_random_stream_against_direct_sum():
    # Independent check: direct evaluation of equation 2 with floor division for the shift.
    for params in [FirParams(), FirParams(N=33, L=4), FirParams(N=8, L=8), FirParams(N=7, L=1)]:
        rng = random.Random(f"stream-{params.N}-{params.L}")
        taps = [rng.randint(-2048, 2047) for _ in range(params.N)]
        while not commit_accepts(params, taps):
            taps = [tap // 2 for tap in taps]
        qout = rng.randint(0, params.BACC - 1)
        model = FirFilter(params, taps, qout)
        samples = [rng.randint(-128, 127) for _ in range(300)]
        outputs = model.filter(samples)
        for n, output in enumerate(outputs):
            acc = sum(tap * samples[n - index] for index, tap in enumerate(taps) if n - index >= 0)
            shifted = (acc + (1 << qout) // 2) // (1 << qout) if qout else acc
            assert output == max(-2048, min(2047, shifted))


def test_filter_rejects_out_of_range_inputs():
    model = FirFilter(DEFAULTS)
    with pytest.raises(AssertionError):
        model.push(128)                      # BIN = 8: -128..127
    with pytest.raises(AssertionError):
        model.set_bank([2048] + [0] * 31, 7)  # BCOEFF = 12: -2048..2047
    with pytest.raises(AssertionError):
        model.set_bank([0] * 31, 7)           # N taps required
    with pytest.raises(AssertionError):
        model.set_bank([0] * 32, 24)          # QOUT legal 0..BACC-1
