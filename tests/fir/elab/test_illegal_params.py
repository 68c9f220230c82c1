"""Elaboration checks of fir_top with Verilator, slang, Yosys and Icarus.

Every illegal parameter set of the specification must stop each tool with the missing module
that names the broken rule (and no other rule); the defaults and the legal corners must build.
"""

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "tests" / "lib"))
import dspelab  # noqa: E402
from dspelab import set_id  # noqa: E402

FILE_LIST = "rtl/fir/fir_rtl.f"
# No common cells: the FIR core builds from its own folder only.
INCLUDE_DIRS = ["rtl/fir"]
TOP = "fir_top"
TIMEOUT_S = 120

# Missing module of each elaboration rule, as the specification names them.
N_RANGE = "fir_illegal_n_out_of_range"
L_RANGE = "fir_illegal_l_out_of_range"
L_OVER_N = "fir_illegal_l_greater_than_n"
BIN_RANGE = "fir_illegal_bin_out_of_range"
BCOEFF_RANGE = "fir_illegal_bcoeff_out_of_range"
BACC_MIN = "fir_illegal_bacc_below_bin_plus_bcoeff"
BACC_RANGE = "fir_illegal_bacc_out_of_range"
BOUT_RANGE = "fir_illegal_bout_out_of_range"
BOUT_OVER_BACC = "fir_illegal_bout_greater_than_bacc"
RULE_MODULES = [N_RANGE, L_RANGE, L_OVER_N, BIN_RANGE, BCOEFF_RANGE, BACC_MIN, BACC_RANGE,
                BOUT_RANGE, BOUT_OVER_BACC]

# Each set breaks exactly one rule (parameters not named keep their defaults:
# N=32 BIN=8 BCOEFF=12 BACC=24 BOUT=12 L=4), both ends of every range included.
ILLEGAL_SETS = [
    ({"N": 1, "L": 1}, N_RANGE),
    ({"N": 257}, N_RANGE),
    ({"L": 0}, L_RANGE),
    ({"L": 17}, L_RANGE),
    ({"N": 4, "L": 5}, L_OVER_N),
    ({"BIN": 1}, BIN_RANGE),
    ({"BIN": 17, "BACC": 40}, BIN_RANGE),
    ({"BCOEFF": 1}, BCOEFF_RANGE),
    ({"BCOEFF": 17, "BACC": 40}, BCOEFF_RANGE),
    ({"BIN": 8, "BCOEFF": 12, "BACC": 19}, BACC_MIN),
    ({"BIN": 16, "BCOEFF": 16, "BACC": 41}, BACC_RANGE),
    ({"BOUT": 1}, BOUT_RANGE),
    ({"BOUT": 33, "BACC": 40}, BOUT_RANGE),
    ({"BOUT": 25, "BACC": 24}, BOUT_OVER_BACC),
]

LEGAL_SETS = [
    {},
    {"N": 256, "BIN": 16, "BCOEFF": 16, "BACC": 40, "BOUT": 32, "L": 16},
    {"N": 2, "L": 2, "BIN": 2, "BCOEFF": 2, "BACC": 4, "BOUT": 2},
]

TOOLS = dspelab.TOOLS


def elaborate(tool, params):
    """Run one tool on fir_top from the repository root; return (exit code, all output)."""
    return dspelab.elaborate(tool, TOP, FILE_LIST, INCLUDE_DIRS, params, TIMEOUT_S)


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params,rule_module", ILLEGAL_SETS,
                         ids=[set_id(params) for params, _ in ILLEGAL_SETS])
def test_illegal_set_stops_elaboration(params, rule_module, tool):
    returncode, output = elaborate(tool, params)
    assert returncode != 0, f"{tool} accepted the illegal set {params}:\n{output}"
    assert rule_module in output, (
        f"{tool} failed on {params} without naming {rule_module}:\n{output}")
    other_rules = [name for name in RULE_MODULES if name != rule_module and name in output]
    assert not other_rules, f"{tool} on {params} also names {other_rules}:\n{output}"


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params", LEGAL_SETS, ids=[set_id(params) for params in LEGAL_SETS])
def test_legal_set_elaborates(params, tool):
    returncode, output = elaborate(tool, params)
    assert returncode == 0, f"{tool} failed on the legal set {params}:\n{output}"
    named_rules = [name for name in RULE_MODULES if name in output]
    assert not named_rules, f"{tool} on the legal set {params} names {named_rules}:\n{output}"
