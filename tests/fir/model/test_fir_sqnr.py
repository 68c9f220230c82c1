"""SQNR of the bit-true model against the reference document's expression, three tap sets."""

import sys
from pathlib import Path

import numpy as np
import pytest

# The model modules sit beside this file (pytest runs in importlib mode).
sys.path.insert(0, str(Path(__file__).resolve().parent))

import fir_sqnr
from fir_model import FirFilter, FirParams, commit_accepts, tap_abs_sum

SAMPLE_COUNT = 20000
INPUT_SEED = 20261218
SQNR_TOLERANCE_DB = 1.0   # the requirement's figure

# At the defaults the input quantization dominates the noise; with BIN = 16 the output
# rounding does, and with BIN = BOUT = 12 the two terms are of the same order.
PARAMETER_SETS = {
    "defaults": FirParams(),
    "n33_l4": FirParams(N=33, L=4),
    "bin16_bout12": FirParams(BIN=16, BCOEFF=16, BACC=36, BOUT=12),
    "bin12_bout12": FirParams(BIN=12, BCOEFF=16, BACC=32, BOUT=12),
}


@pytest.mark.parametrize("params_name", sorted(PARAMETER_SETS))
def test_coeff_sets_are_legal(params_name):
    params = PARAMETER_SETS[params_name]
    sets = fir_sqnr.design_coeff_sets(params)
    assert [name for name, _, _, _ in sets] == ["firwin_lowpass", "firwin_bandpass", "remez_lowpass"]
    tap_limit = 1 << (params.BCOEFF - 1)
    for name, float_taps, int_taps, qout in sets:
        assert len(int_taps) == params.N, name
        assert all(-tap_limit <= tap < tap_limit for tap in int_taps), name
        assert commit_accepts(params, int_taps), name
        assert qout == params.qout_reset, name
        assert np.max(np.abs(np.asarray(int_taps) / tap_limit - float_taps)) <= 0.5 / tap_limit, name


def test_coeff_sets_halved_under_a_tight_bound():
    # BACC = BIN + BCOEFF = 20 gives a bound of 2^12 = 4096 LSBs, sum|b| < 2.0 in [-1, 1) units.
    # At N = 128 the firwin lowpass has sum|b| of about 2.015 (4127 LSBs), so it must be halved.
    params = FirParams(N=128, BIN=8, BCOEFF=12, BACC=20, BOUT=12, L=16)
    sets = fir_sqnr.design_coeff_sets(params)
    name, float_taps, int_taps, qout = sets[0]
    assert name == "firwin_lowpass"
    assert tap_abs_sum(fir_sqnr.quantize_taps(params, float_taps * 2)) >= params.sum_bound
    assert commit_accepts(params, int_taps)
    assert qout == params.qout_reset
    for name, _, int_taps, _ in sets:
        assert commit_accepts(params, int_taps), name


@pytest.mark.parametrize("set_index", [0, 1, 2])
@pytest.mark.parametrize("params_name", sorted(PARAMETER_SETS))
def test_sqnr_matches_prediction(params_name, set_index):
    params = PARAMETER_SETS[params_name]
    name, _, int_taps, qout = fir_sqnr.design_coeff_sets(params)[set_index]
    x_float, x_int = fir_sqnr.test_input(params, SAMPLE_COUNT, INPUT_SEED)

    y_out = FirFilter(params, int_taps, qout).filter(x_int)
    y_ref = fir_sqnr.reference_output(params, int_taps, x_float)

    out_limit = 1 << (params.BOUT - 1)
    assert all(-out_limit < value < out_limit - 1 for value in y_out), f"{name}: output saturated"

    input_variance = float(np.mean(x_float ** 2))
    predicted = fir_sqnr.predicted_sqnr_db(params, int_taps, qout, input_variance)
    measured = fir_sqnr.measured_sqnr_db(y_out, y_ref, params, qout)
    print(f"{params_name} {name}: predicted {predicted:.2f} dB, measured {measured:.2f} dB")
    assert abs(measured - predicted) <= SQNR_TOLERANCE_DB, (
        f"{params_name} {name}: predicted {predicted:.2f} dB, measured {measured:.2f} dB"
    )
