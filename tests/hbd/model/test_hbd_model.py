"""Tests of the bit-true half-band decimator model against independent references.

* Exact: numpy convolution of the input with the expanded integer taps (NT taps, centre
  2^(BCOEFF-2)), kept at samples 0, 2, 4, ..., equals the model's accumulator before rounding.
* Float: scipy.signal.lfilter then [::2] on three remez half-band designs, the measured SQNR within
  1 dB of the reference document's SQNR expression ("Behavioral IP Specification and Integration
  Framework for High-Level Design Reuse", section 4.3).
* Hand-computed corners: derived values, the illegal rules, y(0), the centre delay, rounding ties,
  the commit check's bound at a tight BACC, full-scale alternating input, saturation, registers.
"""

import random
import sys
from pathlib import Path

import numpy as np
import pytest
from scipy import signal

# The model modules sit beside this file (pytest runs in importlib mode).
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hbd_sqnr  # noqa: E402
from hbd_model import (  # noqa: E402
    REG_COEFF_BASE, REG_COMMIT, REG_QOUT, REG_STATUS, RESP_OKAY, RESP_SLVERR, RULE_BACC_MIN,
    RULE_BACC_RANGE, RULE_BCOEFF_RANGE, RULE_BIN_RANGE, RULE_BOUT_OVER_BACC, RULE_BOUT_RANGE,
    RULE_L_OVER_K, RULE_L_RANGE, RULE_MODULES, RULE_NT_FORM, RULE_NT_RANGE, STATUS_BUSY,
    STATUS_REJECTED, STATUS_SAT, HbdDecimator, HbdParams, HbdRegisters, commit_accepts,
    commit_check, decimate, design_halfband_remez, even_read_addrs, expand_taps_float,
    expand_taps_int, force_halfband, lane_tap, quantize_halfband, quantize_taps, round_saturate,
    signed_fits, to_signed, to_unsigned, tree_stages, tree_sum, unique_taps_float)

DEFAULTS = HbdParams()
TIGHT = HbdParams(BACC=35)          # BACC = BIN + BCOEFF + 1: bound 2^19
SQNR_TOLERANCE_DB = 1.0
SQNR_SAMPLES = 20000
SQNR_SEED = 20261219


# ---------------------------------------------------------------- derived values

@pytest.mark.parametrize(
    "fields, k, p, r, t, latency, cycles, ew, ow, pw",
    [
        ({}, 6, 2, 3, 1, 9, 2, 4, 3, 1),                      # defaults: 6 taps on 3 lanes
        ({"NT": 7, "L": 1}, 2, 2, 1, 1, 9, 2, 2, 1, 1),       # smallest NT, one lane
        ({"NT": 7, "L": 2}, 2, 1, 2, 1, 8, 2, 2, 1, 1),       # one pass: still 2 cycles/output
        ({"NT": 127, "L": 16}, 32, 2, 16, 3, 11, 2, 6, 5, 1),  # 17 addends: three tree stages
        ({"NT": 127, "L": 15}, 32, 3, 2, 2, 11, 3, 6, 5, 2),  # 16 addends: two stages
        ({"NT": 127, "L": 1}, 32, 32, 1, 1, 39, 32, 6, 5, 5),  # 32 passes
        ({"NT": 23, "L": 4}, 6, 2, 2, 2, 10, 2, 4, 3, 1),     # 5 addends: two stages
        ({"NT": 23, "L": 6}, 6, 1, 6, 2, 9, 2, 4, 3, 1),      # L = K
        ({"NT": 47, "L": 5}, 12, 3, 2, 2, 11, 3, 5, 4, 2),    # K not a multiple of L
        ({"NT": 31, "L": 3}, 8, 3, 2, 1, 10, 3, 4, 3, 2),     # K = 8 on 3 lanes
    ],
)
def test_derived_schedule(fields, k, p, r, t, latency, cycles, ew, ow, pw):
    params = HbdParams(**fields)
    assert params.legal, params.illegal_reasons()
    assert (params.K, params.P, params.R, params.T) == (k, p, r, t)
    assert params.latency == latency == params.P + params.LAT_K
    assert params.LAT_K == 6 + t
    assert params.cycles_per_output == cycles
    assert (params.EW, params.OW, params.PW) == (ew, ow, pw)
    assert params.centre == 2 * k - 1
    assert params.NIN == params.L + 1


def test_derived_defaults_widths():
    assert DEFAULTS.as_dict() == {"NT": 23, "BIN": 16, "BCOEFF": 18, "BACC": 40, "BOUT": 16, "L": 3}
    assert DEFAULTS.QW == 6            # ceil(log2 40): holds 0..39
    assert DEFAULTS.SW == 16 and DEFAULTS.MW == 16
    assert DEFAULTS.XW == 17           # pre-added pair of 16-bit samples
    assert DEFAULTS.PROD_W == 35       # 17 x 18
    assert DEFAULTS.qout_reset == 17   # 16 + 18 - 1 - 16
    assert DEFAULTS.centre_tap == 65536   # 1/2 with 17 fraction bits
    assert DEFAULTS.sum_bound == 1 << 24
    assert DEFAULTS.latency == 9       # the contract's a + 9 at the defaults
    assert DEFAULTS.illegal_reasons() == [] and DEFAULTS.illegal_reason() is None


def test_derived_other_widths():
    assert HbdParams(BACC=32, BOUT=16).QW == 5        # 0..31 in 5 bits
    assert HbdParams(BACC=33).QW == 6
    assert HbdParams(BIN=24, BCOEFF=24, BACC=56, BOUT=32).QW == 6
    assert HbdParams(BIN=17, BACC=40).SW == 24
    assert HbdParams(BOUT=17).MW == 24
    assert HbdParams(BIN=24, BCOEFF=24, BACC=56, BOUT=32).qout_reset == 15   # 24 + 24 - 1 - 32
    assert HbdParams(BIN=2, BCOEFF=2, BACC=5, BOUT=5).qout_reset == 0        # 2 + 2 - 1 - 5 < 0
    assert HbdParams(BCOEFF=2, BACC=19).centre_tap == 1                     # 1/2 with one fraction bit


def test_array_sizes_under_the_limit():
    # Largest legal set: 2K x BIN = 64 x 24 = 1536, K x BIN = 768, K x BCOEFF = 768 bits.
    big = HbdParams(NT=127, BIN=24, BCOEFF=24, BACC=56, BOUT=32, L=16)
    assert big.legal
    assert (big.even_buffer_bits, big.odd_line_bits, big.bank_bits) == (1536, 768, 768)
    assert max(big.even_buffer_bits, big.odd_line_bits, big.bank_bits) <= 4096


@pytest.mark.parametrize("nin, stages", [(1, 0), (2, 1), (4, 1), (5, 2), (16, 2), (17, 3), (64, 3)])
def test_tree_stages(nin, stages):
    assert tree_stages(nin) == stages


# ---------------------------------------------------------------- illegal parameters

@pytest.mark.parametrize(
    "fields, reasons",
    [
        ({"NT": 3, "L": 1}, [RULE_NT_RANGE]),
        ({"NT": 131}, [RULE_NT_RANGE]),
        ({"NT": 25}, [RULE_NT_FORM]),
        ({"NT": 24}, [RULE_NT_FORM]),
        ({"BIN": 1}, [RULE_BIN_RANGE]),
        ({"BIN": 25, "BACC": 50}, [RULE_BIN_RANGE]),
        ({"BCOEFF": 1}, [RULE_BCOEFF_RANGE]),
        ({"BCOEFF": 25, "BACC": 50}, [RULE_BCOEFF_RANGE]),
        ({"BACC": 34}, [RULE_BACC_MIN]),
        ({"BIN": 24, "BCOEFF": 24, "BACC": 57, "BOUT": 32}, [RULE_BACC_RANGE]),
        ({"BOUT": 1}, [RULE_BOUT_RANGE]),
        ({"BOUT": 33}, [RULE_BOUT_RANGE]),
        ({"BIN": 2, "BCOEFF": 2, "BACC": 5, "BOUT": 6}, [RULE_BOUT_OVER_BACC]),
        ({"L": 0}, [RULE_L_RANGE]),
        ({"NT": 127, "L": 17}, [RULE_L_RANGE]),
        ({"L": 7}, [RULE_L_OVER_K]),
        ({"NT": 7, "L": 3}, [RULE_L_OVER_K]),
        ({"NT": 3, "L": 2}, [RULE_NT_RANGE, RULE_L_OVER_K]),
        ({"L": 17}, [RULE_L_RANGE, RULE_L_OVER_K]),
    ],
)
def test_illegal_reasons(fields, reasons):
    params = HbdParams(**fields)
    assert params.illegal_reasons() == reasons
    assert params.illegal_reason() == reasons[0]
    assert not params.legal
    assert all(name in RULE_MODULES for name in reasons)


@pytest.mark.parametrize(
    "fields",
    [
        {"NT": 7, "L": 1},
        {"NT": 7, "L": 2},
        {"NT": 127, "L": 16},
        {"NT": 127, "L": 1},
        {"NT": 23, "L": 6},
        {"BACC": 35},
        {"BIN": 24, "BCOEFF": 24, "BACC": 56, "BOUT": 32},
        {"BIN": 2, "BCOEFF": 2, "BACC": 5, "BOUT": 2},
        {"BIN": 2, "BCOEFF": 2, "BACC": 5, "BOUT": 5},
        {"BIN": 8, "BCOEFF": 8, "BACC": 32, "BOUT": 32},
    ],
)
def test_legal_edges(fields):
    assert HbdParams(**fields).illegal_reasons() == []


# ---------------------------------------------------------------- two's complement helpers

def test_to_signed_to_unsigned():
    assert to_signed(0xFFFF, 16) == -1
    assert to_signed(0x8000, 16) == -32768
    assert to_signed(0x1_7FFF, 16) == 32767
    assert to_signed(0x20000, 18) == -131072
    assert to_unsigned(-1, 18) == 0x3FFFF
    assert to_unsigned(-131072, 32) == 0xFFFE0000     # COEFF reads sign-extended
    rng = random.Random("hbd-round-trip")
    for bits in (2, 16, 18, 35, 56):
        for _ in range(100):
            value = rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)
            assert to_signed(to_unsigned(value, bits), bits) == value


# ---------------------------------------------------------------- taps: expansion and designs

def test_expand_taps_int_layout():
    params = HbdParams(NT=7, L=1)          # K = 2, c = 3
    assert expand_taps_int(params, [11, -22]) == [11, 0, -22, 65536, -22, 0, 11]
    full = expand_taps_int(DEFAULTS, list(range(1, 7)))
    assert len(full) == 23 and full[11] == 65536
    assert full[0:11:2] == [1, 2, 3, 4, 5, 6] and full[22:11:-2] == [1, 2, 3, 4, 5, 6]
    assert all(full[i] == 0 for i in range(1, 23, 2) if i != 11)
    assert full == full[::-1]


def test_expand_taps_float_and_unique():
    full = expand_taps_float([0.01, -0.05, 0.3])
    assert len(full) == 11 and full[5] == 0.5
    assert unique_taps_float(full) == [0.01, -0.05, 0.3]
    assert full == full[::-1]


@pytest.mark.parametrize("nt, edge", [(7, 0.1), (7, 0.2), (23, 0.1), (23, 0.2), (31, 0.15),
                                      (63, 0.18), (63, 0.22), (127, 0.21), (127, 0.23)])
def test_halfband_remez_design_property(nt, edge):
    h = np.asarray(design_halfband_remez(nt, edge))
    centre = (nt - 1) // 2
    assert len(h) == nt and h[centre] == 0.5
    assert all(h[i] == 0.0 for i in range(1, nt, 2) if i != centre)
    assert np.array_equal(h, h[::-1])
    # Half-band: H(f) + H(1/2 - f) = 1 in zero-phase amplitude, for every f.
    freqs = np.linspace(0, 0.5, 41)
    _, response = signal.freqz(h, worN=freqs, fs=1.0)
    amplitude = np.real(response * np.exp(2j * np.pi * freqs * centre))
    assert np.allclose(amplitude + amplitude[::-1], 1.0, atol=1e-9)
    # A low-pass: passband near 1, stopband near 0 (loose for the shortest design).
    tol = 0.25 if nt == 7 else 0.05
    assert abs(amplitude[0] - 1.0) < tol and abs(amplitude[-1]) < tol


def test_force_halfband_on_a_plain_remez():
    h = signal.remez(23, [0.0, 0.15, 0.35, 0.5], [1.0, 0.0], fs=1.0)
    forced = np.asarray(force_halfband(h))
    assert forced[11] == 0.5 and all(forced[i] == 0 for i in range(1, 23, 2) if i != 11)
    # The even taps of a symmetric design are kept.
    assert np.allclose(forced[0::2], h[0::2], atol=1e-12)


def test_quantize_taps_rounds_and_clips():
    params = HbdParams(NT=11, L=1, BCOEFF=4, BACC=21)   # K = 3; taps Q0.3 in -8..7
    assert quantize_taps(params, [0.0625, -0.0625, 0.99]) == [1, 0, 7]   # ties up, clip at 7/8
    assert quantize_taps(params, [-1.0, -1.2, 0.18]) == [-8, -8, 1]
    h = expand_taps_float([0.125, -0.25, 0.375])
    assert quantize_halfband(params, h) == [1, -2, 3]


# ---------------------------------------------------------------- exact reference: convolution

def _random_legal_taps(rng, params):
    taps = [rng.randint(params.tap_min, params.tap_max) for _ in range(params.K)]
    while not commit_accepts(params, taps):
        taps = [tap // 2 for tap in taps]
    return taps


def _numpy_reference(params, taps, samples):
    """Exact full-rate convolution with the NT integer taps, kept at even n (object integers)."""
    full = np.array(expand_taps_int(params, taps), dtype=object)
    x = np.array([int(v) for v in samples], dtype=object)
    yfull = np.convolve(x, full)[:len(samples)]
    return [int(v) for v in yfull[::2]]


EXACT_SETS = {
    "defaults": {},
    "nt7_l1": {"NT": 7, "L": 1},
    "nt7_l2": {"NT": 7, "L": 2},
    "nt31_l3": {"NT": 31, "L": 3},
    "nt47_l5": {"NT": 47, "L": 5},
    "nt127_l16_widest": {"NT": 127, "BIN": 24, "BCOEFF": 24, "BACC": 56, "BOUT": 32, "L": 16},
    "narrowest": {"NT": 11, "BIN": 2, "BCOEFF": 2, "BACC": 5, "BOUT": 2, "L": 1},
    "tight_bacc": {"BACC": 35},
}


@pytest.mark.parametrize("set_name", sorted(EXACT_SETS))
def test_accumulator_equals_numpy_convolution(set_name):
    params = HbdParams(**EXACT_SETS[set_name])
    rng = random.Random(f"hbd-exact-{set_name}")
    for trial in range(4):
        taps = _random_legal_taps(rng, params)
        count = rng.choice([2 * params.NT + 1, 3 * params.NT, 200])
        if trial == 0:
            samples = [params.in_min if rng.random() < 0.5 else params.in_max for _ in range(count)]
        else:
            samples = [rng.randint(params.in_min, params.in_max) for _ in range(count)]
        qout = rng.randint(0, params.BACC - 1) if trial == 3 else params.qout_reset
        results = HbdDecimator(params, taps, qout).feed(samples)
        reference = _numpy_reference(params, taps, samples)
        assert len(results) == (count + 1) // 2 == len(reference)
        assert [r.acc for r in results] == reference, f"{set_name} trial {trial}"
        # Rounding and saturation from the reference accumulator, written out independently.
        for result, acc in zip(results, reference):
            shifted = acc if qout == 0 else (acc + (1 << (qout - 1))) // (1 << qout)
            clamped = min(max(shifted, params.out_min), params.out_max)
            assert (result.y, result.sat) == (clamped, clamped != shifted)
        ys, sats = decimate(params, taps, qout, samples)
        assert ys == [r.y for r in results] and sats == [r.sat for r in results]


def test_swap_keeps_history():
    # A set switched in after output s applies from output s on: the history is kept.
    params = DEFAULTS
    rng = random.Random("hbd-swap")
    old, new = _random_legal_taps(rng, params), _random_legal_taps(rng, params)
    samples = [rng.randint(params.in_min, params.in_max) for _ in range(120)]
    switch = 17                                        # output index of the first new-set output
    model = HbdDecimator(params, old, 17)
    outputs = model.feed(samples[:2 * switch])
    model.set_bank(new, 15)
    outputs += model.feed(samples[2 * switch:])
    ref_old, ref_new = _numpy_reference(params, old, samples), _numpy_reference(params, new, samples)
    assert [r.acc for r in outputs[:switch]] == ref_old[:switch]
    assert [r.acc for r in outputs[switch:]] == ref_new[switch:]
    assert outputs[switch].y == round_saturate(params, ref_new[switch], 15)[0]


def test_phase_kept_across_chunks():
    # Feeding in chunks of odd and even length (gaps, stalls) gives the same outputs.
    rng = random.Random("hbd-chunks")
    taps = _random_legal_taps(rng, DEFAULTS)
    samples = [rng.randint(-32768, 32767) for _ in range(101)]
    whole = [r.y for r in HbdDecimator(DEFAULTS, taps).feed(samples)]
    model = HbdDecimator(DEFAULTS, taps)
    pieces, pos = [], 0
    for size in [1, 3, 2, 5, 1, 1, 7]:
        pieces += model.feed(samples[pos:pos + size])
        pos += size
        assert model.phase == pos % 2
    pieces += model.feed(samples[pos:])
    assert [r.y for r in pieces] == whole


def test_reset_clears_history_and_bank():
    model = HbdDecimator(DEFAULTS, [1000] * 6, 3)
    model.feed([32767] * 9)
    model.reset()
    assert model.phase == 0 and model.qout == 17 and model.taps == [0] * 6
    assert not model.sat_sticky
    assert all(r.acc == 0 for r in model.feed([32767] * 10))


# ---------------------------------------------------------------- float reference: SQNR

SQNR_SETS = {
    "defaults": HbdParams(),                                   # both noise terms equal
    "bin12_bout16": HbdParams(BIN=12, BCOEFF=18, BACC=36, BOUT=16, L=3),   # input noise dominates
    "bin16_bout12_nt63": HbdParams(NT=63, BIN=16, BCOEFF=18, BACC=40, BOUT=12, L=5),  # rounding
}


@pytest.mark.parametrize("set_index", [0, 1, 2])
@pytest.mark.parametrize("params_name", sorted(SQNR_SETS))
def test_sqnr_matches_prediction(params_name, set_index):
    params = SQNR_SETS[params_name]
    name, full_float, taps, qout = hbd_sqnr.design_sets(params)[set_index]
    # The quantized taps are within half an LSB of the design, the centre exact.
    lsb = 1.0 / (1 << (params.BCOEFF - 1))
    assert np.max(np.abs(np.asarray(expand_taps_int(params, taps)) * lsb - full_float)) <= lsb / 2
    x_float, x_int = hbd_sqnr.test_input(params, SQNR_SAMPLES, SQNR_SEED + set_index)
    ys, sats = decimate(params, taps, qout, x_int)
    assert not any(sats), f"{name}: output saturated"
    y_ref = hbd_sqnr.reference_output(params, taps, x_float)
    assert len(y_ref) == len(ys)
    input_variance = float(np.mean(x_float ** 2))
    predicted = hbd_sqnr.predicted_sqnr_db(params, taps, qout, input_variance)
    measured = hbd_sqnr.measured_sqnr_db(params, ys, y_ref, qout)
    print(f"{params_name} {name}: predicted {predicted:.2f} dB, measured {measured:.2f} dB")
    assert abs(measured - predicted) <= SQNR_TOLERANCE_DB, (
        f"{params_name} {name}: predicted {predicted:.2f} dB, measured {measured:.2f} dB")


def test_designs_pass_the_commit_check():
    for params in SQNR_SETS.values():
        sets = hbd_sqnr.design_sets(params)
        edges = hbd_sqnr.halfband_edges(params.NT)
        assert [s[0] for s in sets] == [f"remez_halfband_fp{edges[0]:.2f}",
                                        f"remez_halfband_fp{edges[1]:.2f}",
                                        f"remez_forced_halfband_fp{edges[1]:.2f}"]
        for name, full, taps, qout in sets:
            assert commit_accepts(params, taps), name
            assert qout == params.qout_reset
            assert full[params.centre] == 0.5


# ---------------------------------------------------------------- hand-computed corners

def test_first_output_is_c0_times_x0():
    # C_0 = 65536 (0.5): x(0) = 3 gives 196608 = 1.5 output LSBs (2^17), a tie that rounds up.
    taps = [65536, 32768, 0, 0, 0, 0]
    assert HbdDecimator(DEFAULTS, taps).push(3) == (2, False, 196608)
    assert HbdDecimator(DEFAULTS, taps).push(-3) == (-1, False, -196608)    # -1.5 -> -1
    # x = 3, 100, 5: y(1) = C_0 e(1) + C_1 e(0) = 65536*5 + 32768*3 = 425984 = 3.25 LSB -> 3;
    # the odd sample 100 reaches the centre only at output K = 6.
    model = HbdDecimator(DEFAULTS, taps)
    assert model.push(3).y == 2
    assert model.push(100) is None
    assert model.push(5) == (3, False, 425984)


def test_y0_with_designed_taps():
    taps = quantize_halfband(DEFAULTS, design_halfband_remez(23, 0.1))
    assert taps[0] == -24                  # outermost tap of this design, 18 bits
    # -24 * 32767 = -786408; (-786408 + 65536) >> 17 = floor(-5.4998) = -6.
    assert HbdDecimator(DEFAULTS, taps).push(32767) == (-6, False, -786408)


def test_centre_is_the_odd_sample_delayed_by_k():
    # Only x(1) = o(0) = 1000, all taps zero: acc(m) = 1000 * 2^16 at m = K = 6 only; y = 500.
    model = HbdDecimator(DEFAULTS, [0] * 6, 17)
    outputs = model.feed([0, 1000] + [0] * 30)
    assert [r.y for r in outputs] == [0] * 6 + [500] + [0] * 9
    assert outputs[6].acc == 65536000


def test_even_impulse_response():
    # Only x(0) = 1: y(m) = C_m for m < K, then C_(2K-1-m) for K <= m < 2K (Qout = 0).
    taps = [3, -5, 7, -11, 13, 17]
    outputs = HbdDecimator(DEFAULTS, taps, 0).feed([1] + [0] * 29)
    assert [r.y for r in outputs] == [3, -5, 7, -11, 13, 17, 17, 13, -11, 7, -5, 3, 0, 0, 0]


@pytest.mark.parametrize(
    "acc, qout, expected",
    [
        (3 << 16, 17, (2, False)),            # +1.5 LSB: tie up
        (-(3 << 16), 17, (-1, False)),        # -1.5 LSB -> -1
        (5 << 16, 17, (3, False)),            # +2.5 -> 3
        (-(5 << 16), 17, (-2, False)),        # -2.5 -> -2
        ((1 << 16) - 1, 17, (0, False)),      # just under +0.5
        (-(1 << 16) - 1, 17, (-1, False)),    # just under -0.5
        (1 << 32, 17, (32767, True)),         # (-1.0) x (-1.0) = +1.0 saturates
        (-(1 << 32), 17, (-32768, False)),    # -1.0 is representable
        (-(1 << 32) - (1 << 16) - 1, 17, (-32768, True)),   # -32768.5 - 1/2^17 -> -32769
        (32767, 0, (32767, False)),           # Qout = 0: no rounding, only the clamp
        (32768, 0, (32767, True)),
        (-32769, 0, (-32768, True)),
        ((1 << 39) - 1, 39, (1, False)),      # Qout = BACC - 1: (2^39 - 1 + 2^38) >> 39 = 1
        (-(1 << 39), 39, (-1, False)),        # (-2^39 + 2^38) >> 39 = -1
    ],
)
def test_round_saturate_defaults(acc, qout, expected):
    assert round_saturate(DEFAULTS, acc, qout) == expected


def test_round_add_is_one_bit_wider():
    # BOUT = BACC = 32: (2^31 - 1 + 1) >> 1 = 2^30 only comes out because the add has 33 bits.
    wide = HbdParams(BIN=8, BCOEFF=8, BACC=32, BOUT=32)
    assert wide.legal
    assert round_saturate(wide, (1 << 31) - 1, 1) == (1 << 30, False)
    assert round_saturate(wide, -(1 << 31), 1) == (-(1 << 30), False)
    assert round_saturate(wide, (1 << 31) - 1, 0) == ((1 << 31) - 1, False)
    with pytest.raises(AssertionError):
        round_saturate(DEFAULTS, 1 << 39, 17)     # accumulator outside 40 bits
    with pytest.raises(AssertionError):
        round_saturate(DEFAULTS, 0, 40)           # Qout above BACC - 1


def test_commit_bound_defaults_unreachable():
    # S <= 2^16 + 2 * 6 * 2^17 = 25 * 2^16 = 1638400 < 2^24: every set passes at the defaults.
    worst = [-131072] * 6
    assert commit_check(DEFAULTS, worst) == (1638400, 1 << 24, True)
    assert commit_check(DEFAULTS, [0] * 6) == (65536, 1 << 24, True)


def test_commit_bound_and_bound_plus_one_tight_bacc():
    # BACC = 35: bound 2^19 = 524288. S = 65536 + 2 sum|C| is even, so S = 524286 is the largest
    # accepted (sum|C| = 229375) and one more LSB on any tap gives S = 524288, rejected.
    at_bound = [-131072, 98303, 0, 0, 0, 0]       # 131072 + 98303 = 229375
    over = [-131072, 98304, 0, 0, 0, 0]           # 229376
    assert commit_check(TIGHT, at_bound) == (524286, 524288, True)
    assert commit_check(TIGHT, over) == (524288, 524288, False)
    assert commit_check(TIGHT, [0, 0, 0, 0, 0, -229375]) == (524286, 524288, True)
    # The same verdict as the FIR core's rule on the full set: 2^(BIN-1) sum|h| <= 2^(BACC-1) - 1.
    for taps, accepted in ((at_bound, True), (over, False)):
        full_abs = sum(abs(h) for h in expand_taps_int(TIGHT, taps))
        assert ((1 << 15) * full_abs <= (1 << 34) - 1) == accepted


def test_tight_bound_worst_case_fits():
    # The accepted set at the bound under the worst sign pattern. K = 6: tap 0 meets e(m), e(m-11),
    # tap 1 e(m-1), e(m-10), the centre o(m-6). Output m = 11: e(11) = x(22), e(0) = x(0),
    # e(10) = x(20), e(1) = x(2), o(5) = x(11).
    at_bound = [-131072, 98303, 0, 0, 0, 0]
    high = [0] * 23
    high[0] = high[22] = -32768
    high[2] = high[20] = 32767
    high[11] = 32767
    # 131072*65536 + 98303*65534 + 65536*32767 = 17179541506 < 2^34 = 17179869184.
    outputs = HbdDecimator(TIGHT, at_bound, 0).feed(high)
    assert outputs[11].acc == 17179541506
    assert outputs[11] == (32767, True, 17179541506)
    low = [0] * 23
    low[0] = low[22] = 32767
    low[2] = low[20] = -32768
    low[11] = -32768
    # -131072*65534 - 98303*65536 - 65536*32768 = -17179541504 >= -2^34.
    assert HbdDecimator(TIGHT, at_bound, 0).feed(low)[11].acc == -17179541504


def test_rejected_set_can_overflow():
    # All taps -2^17 at BACC = 35 (S = 1638400, rejected): e = -32768 on every tap and
    # o(m-6) = +32767 give 12*2^32 + 65536*32767 = 53687025664, beyond 2^34: the model refuses.
    assert not commit_accepts(TIGHT, [-131072] * 6)
    model = HbdDecimator(TIGHT, [-131072] * 6, 18)
    samples = [-32768 if n % 2 == 0 else 32767 for n in range(40)]
    with pytest.raises(AssertionError, match="leaves 35"):
        model.feed(samples)


def test_full_scale_alternating_near_nyquist_null():
    # x(n) = +32767 at even n, -32768 at odd n. Taps C_5 = 32768 (0.25, twice = the centre 0.5):
    # steady state acc = 2*32768*32767 - 65536*32768 = -65536 -> (-65536 + 65536) >> 17 = 0.
    samples = [32767 if n % 2 == 0 else -32768 for n in range(60)]
    outputs = HbdDecimator(DEFAULTS, [0, 0, 0, 0, 0, 32768], 17).feed(samples)
    assert all(r.acc == -65536 and r.y == 0 for r in outputs[12:])
    # Before the odd line fills: m < K only even terms; m = 5: 32768*32767 = 1073709056 -> 8192.
    assert outputs[5] == (8192, False, 1073709056)


def test_full_scale_alternating_saturates():
    # All taps -2^17 (accepted at the defaults): steady state
    # acc = 12*(-131072)*32767 + 65536*(-32768) = -53685518336 -> -409588 -> -32768, SAT.
    samples = [32767 if n % 2 == 0 else -32768 for n in range(60)]
    model = HbdDecimator(DEFAULTS, [-131072] * 6, 17)
    outputs = model.feed(samples)
    assert all(r == (-32768, True, -53685518336) for r in outputs[12:])
    assert model.sat_sticky


def test_dc_saturation_edges():
    # Taps C_5 = 65536 (0.5 twice) + centre 0.5: DC gain 1.5.
    taps = [0, 0, 0, 0, 0, 65536]
    # x = 32767: acc = 3*65536*32767 = 6442254336 -> 49151 -> 32767, SAT.
    assert HbdDecimator(DEFAULTS, taps).feed([32767] * 30)[-1] == (32767, True, 6442254336)
    # x = 21845: 4294901760 + 65536 = 2^32 -> 32768, one over -> SAT; x = 21844 -> 32766.
    assert HbdDecimator(DEFAULTS, taps).feed([21845] * 30)[-1] == (32767, True, 4294901760)
    assert HbdDecimator(DEFAULTS, taps).feed([21844] * 30)[-1] == (32766, False, 4294705152)
    # x = -32768: acc = -3*2^31 -> -49152 -> -32768, SAT; the sticky flag holds.
    model = HbdDecimator(DEFAULTS, taps)
    assert model.feed([-32768] * 30)[-1] == (-32768, True, -6442450944)
    model.feed([0] * 30)
    assert model.sat_sticky


# ---------------------------------------------------------------- schedule helpers

@pytest.mark.parametrize("fields", [{}, {"NT": 47, "L": 5}, {"NT": 7, "L": 1}, {"NT": 127, "L": 16}])
def test_lane_schedule_covers_every_tap_once(fields):
    params = HbdParams(**fields)
    served = []
    for p in range(params.P):
        active = [j for j in range(params.L) if lane_tap(params, p, j) is not None]
        expected_lanes = params.R if p == params.P - 1 else params.L
        assert active == list(range(expected_lanes))
        served += [lane_tap(params, p, j) for j in active]
    assert served == list(range(params.K))


@pytest.mark.parametrize("fields", [{}, {"NT": 7, "L": 1}, {"NT": 47, "L": 5}])
def test_even_buffer_addresses(fields):
    # A 2K-slot circular buffer written at slot m mod 2K: port a finds e(m-k), port b e(m-2K+1+k);
    # pass-by-pass stepping (a down by L, b up by L, mod 2K) reaches the same slots.
    params = HbdParams(**fields)
    size = 2 * params.K
    slots = [None] * size
    for m in range(5 * size):
        we = m % size
        slots[we] = m
        for j in range(params.L):
            a, b = (we - j) % size, (we + 1 + j) % size
            for p in range(params.P):
                k = p * params.L + j
                if k < params.K:
                    assert (a, b) == even_read_addrs(params, we, k)
                    want_a, want_b = m - k, m - 2 * params.K + 1 + k
                    assert slots[a] == (want_a if want_a >= 0 else None)
                    assert slots[b] == (want_b if want_b >= 0 else None)
                a, b = (a - params.L) % size, (b + params.L) % size


def test_tree_sum_grouping_and_overflow():
    params = HbdParams(L=16, NT=127)
    values = list(range(-8, 9))
    assert tree_sum(params, values) == sum(values)
    # Two 39-bit halves: the pair sum leaves 40 bits.
    big = (1 << 38) + (1 << 37)
    with pytest.raises(AssertionError):
        tree_sum(params, [big, big] + [0] * 15)
    assert tree_sum(params, [big, -big] + [big] * 1 + [0] * 14) == big


# ---------------------------------------------------------------- registers

def test_register_reset_values():
    regs = HbdRegisters(DEFAULTS)
    values = regs.reset_values()
    assert values[REG_STATUS] == 0 and values[REG_COMMIT] == 0 and values[REG_QOUT] == 17
    assert [values[REG_COEFF_BASE + 4 * k] for k in range(6)] == [0] * 6
    assert len(values) == 3 + 6
    for offset, value in values.items():
        assert regs.read(offset) == (value, RESP_OKAY)
    assert HbdRegisters(HbdParams(BIN=2, BCOEFF=2, BACC=5, BOUT=5)).reset_values()[REG_QOUT] == 0


def test_register_accesses():
    regs = HbdRegisters(DEFAULTS)
    assert regs.read(0x00C) == (0, RESP_SLVERR)
    assert regs.read(REG_COEFF_BASE + 4 * 6) == (0, RESP_SLVERR)        # COEFF[K]
    assert regs.write(0x3FC, 1) == (RESP_SLVERR, False)
    # COEFF: BCOEFF bits signed, read sign-extended; partial strobes merge byte by byte.
    assert regs.write(REG_COEFF_BASE + 4, 0x0003FFFF) == (RESP_OKAY, False)
    assert regs.read(REG_COEFF_BASE + 4) == (0xFFFFFFFF, RESP_OKAY)
    assert regs.write(REG_COEFF_BASE + 4, 0x00000012, strb=0x1) == (RESP_OKAY, False)
    assert regs.shadow_taps[1] == -238                  # 0x3FF12 as 18-bit signed
    assert regs.write(REG_COEFF_BASE + 4, 0x00010000, strb=0x4) == (RESP_OKAY, False)
    assert regs.shadow_taps[1] == to_signed(0x1FF12, 18)
    # QOUT: 0..BACC-1, else SLVERR and unchanged; the check applies to the merged field.
    assert regs.write(REG_QOUT, 40) == (RESP_SLVERR, False)
    assert regs.read(REG_QOUT) == (17, RESP_OKAY)
    assert regs.write(REG_QOUT, 39) == (RESP_OKAY, False)
    assert regs.write(REG_QOUT, 0xFFFFFF00 | 5, strb=0x1) == (RESP_OKAY, False)
    assert regs.shadow_qout == 5
    assert regs.write(REG_QOUT, 63, strb=0x0) == (RESP_OKAY, False)   # no byte: unchanged
    assert regs.shadow_qout == 5
    # Locked while BUSY: COEFF, QOUT, COMMIT get SLVERR; STATUS W1C still works.
    regs.sat = True
    assert regs.write(REG_COEFF_BASE, 1, busy=True) == (RESP_SLVERR, False)
    assert regs.write(REG_QOUT, 1, busy=True) == (RESP_SLVERR, False)
    assert regs.write(REG_COMMIT, 1, busy=True) == (RESP_SLVERR, False)
    assert regs.read(REG_STATUS, busy=True) == (STATUS_BUSY | STATUS_SAT, RESP_OKAY)
    assert regs.write(REG_STATUS, STATUS_BUSY | STATUS_REJECTED, busy=True) == (RESP_OKAY, False)
    assert regs.sat
    assert regs.write(REG_STATUS, STATUS_SAT) == (RESP_OKAY, False)
    assert not regs.sat
    # COMMIT starts only with byte 0 strobed and bit 0 set; reads 0.
    assert regs.write(REG_COMMIT, 1, strb=0x2) == (RESP_OKAY, False)
    assert regs.write(REG_COMMIT, 2) == (RESP_OKAY, False)
    assert regs.write(REG_COMMIT, 1) == (RESP_OKAY, True)
    assert regs.read(REG_COMMIT) == (0, RESP_OKAY)


def test_register_verdict_sets_and_clears_rejected():
    regs = HbdRegisters(TIGHT)
    regs.shadow_taps = [-131072, 98304, 0, 0, 0, 0]
    assert not regs.verdict().accepted and regs.rejected
    assert regs.read(REG_STATUS)[0] == STATUS_REJECTED
    regs.shadow_taps = [-131072, 98303, 0, 0, 0, 0]
    assert regs.verdict().accepted and regs.rejected      # kept until the swap
    regs.swapped()
    assert not regs.rejected


def test_signed_fits():
    assert signed_fits(-(1 << 39), 40) and not signed_fits(1 << 39, 40)


def test_specification_worked_numbers():
    # DC gain 1: 2 * sum C_k + 2^16 = 2^17, e.g. C_5 = 2^15; x = -32768 settles to -2^32, y exact.
    model = HbdDecimator(DEFAULTS, [0, 0, 0, 0, 0, 32768], 17)
    assert model.feed([-32768] * 30)[-1] == (-32768, False, -(1 << 32))
    # C_0 = -1.0 against x(0) = -1.0: acc = 2^32 rounds to 32768, saturates to 32767, SAT.
    assert HbdDecimator(DEFAULTS, [-131072, 0, 0, 0, 0, 0], 17).push(-32768) == (32767, True, 1 << 32)
    # The centre alone: o(m-6) = 1001 gives acc = 1001 * 2^16 and y = 501 (500.5 rounded up).
    outputs = HbdDecimator(DEFAULTS, [0] * 6, 17).feed([0, 1001] + [0] * 14)
    assert outputs[6] == (501, False, 1001 * 65536)
