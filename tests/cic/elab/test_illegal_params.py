"""Elaboration checks of cic_top with Verilator, slang, Yosys and Icarus.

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

FILE_LIST = "rtl/cic/cic_rtl.f"
INCLUDE_DIRS = ["rtl/cic", "rtl/common"]
TOP = "cic_top"
TIMEOUT_S = 120

# Missing module of each elaboration rule, as the specification names them.
ORDER_RANGE = "cic_illegal_order_out_of_range"
D_RANGE = "cic_illegal_d_out_of_range"
RMAX_RANGE = "cic_illegal_rmax_out_of_range"
BIN_RANGE = "cic_illegal_bin_out_of_range"
BOUT_RANGE = "cic_illegal_bout_out_of_range"
BOUT_OVER_BREG = "cic_illegal_bout_greater_than_breg"
NCH_RANGE = "cic_illegal_nch_out_of_range"
ARRAY_SIZE = "cic_illegal_state_array_over_4096_bits"
RULE_MODULES = [ORDER_RANGE, D_RANGE, RMAX_RANGE, BIN_RANGE, BOUT_RANGE, BOUT_OVER_BREG,
                NCH_RANGE, ARRAY_SIZE]

# Each set breaks the named rules only (parameters not named keep their defaults: ORDER=5 D=1
# RMAX=64 BIN=4 BOUT=24 NCH=1, BREG = 34). Where a broken range shrinks BREG, BOUT is lowered so
# that BOUT <= BREG still holds. The array rule cannot break within the ranges, so its set also
# breaks the NCH range.
ILLEGAL_SETS = [
    ({"ORDER": 0, "BOUT": 2}, [ORDER_RANGE]),
    ({"ORDER": 7}, [ORDER_RANGE]),
    ({"D": 0, "BOUT": 2}, [D_RANGE]),
    ({"D": 3}, [D_RANGE]),
    ({"RMAX": 1, "BOUT": 2}, [RMAX_RANGE]),
    ({"RMAX": 4097}, [RMAX_RANGE]),
    ({"BIN": 0}, [BIN_RANGE]),
    ({"BIN": 17}, [BIN_RANGE]),
    ({"BOUT": 1}, [BOUT_RANGE]),
    ({"BOUT": 33}, [BOUT_RANGE]),
    ({"ORDER": 1, "RMAX": 2, "BIN": 2, "BOUT": 4}, [BOUT_OVER_BREG]),
    ({"NCH": 0}, [NCH_RANGE]),
    ({"NCH": 9}, [NCH_RANGE]),
    ({"NCH": 121}, [NCH_RANGE, ARRAY_SIZE]),     # 121 x 34 = 4,114 bits in a comb's delays
]

LEGAL_SETS = [
    {},
    {"ORDER": 6, "D": 2, "RMAX": 4096, "BIN": 16, "BOUT": 32, "NCH": 8},
    {"ORDER": 1, "D": 1, "RMAX": 2, "BIN": 1, "BOUT": 2, "NCH": 1},
    {"ORDER": 1, "D": 1, "RMAX": 2, "BIN": 2, "BOUT": 3, "NCH": 3},   # BOUT = BREG = 3
]

TOOLS = dspelab.TOOLS


def elaborate(tool, params):
    """Run one tool on cic_top from the repository root; return (exit code, all output)."""
    # Yosys runs quiet here: its output holds only the warnings and errors.
    return dspelab.elaborate(tool, TOP, FILE_LIST, INCLUDE_DIRS, params, TIMEOUT_S,
                             yosys_quiet=True)


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params,rule_modules", ILLEGAL_SETS,
                         ids=[set_id(params) for params, _ in ILLEGAL_SETS])
def test_illegal_set_stops_elaboration(params, rule_modules, tool):
    returncode, output = elaborate(tool, params)
    assert returncode != 0, f"{tool} accepted the illegal set {params}:\n{output}"
    missing = [name for name in rule_modules if name not in output]
    if tool in ("yosys", "iverilog", "slang") and len(rule_modules) > 1:
        # Tools may stop at the first missing module; one of the named rules must appear.
        assert len(missing) < len(rule_modules), f"{tool} on {params} names none of {rule_modules}:\n{output}"
    else:
        assert not missing, f"{tool} failed on {params} without naming {missing}:\n{output}"
    other_rules = [name for name in RULE_MODULES if name not in rule_modules and name in output]
    assert not other_rules, f"{tool} on {params} also names {other_rules}:\n{output}"


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params", LEGAL_SETS, ids=[set_id(params) for params in LEGAL_SETS])
def test_legal_set_elaborates(params, tool):
    returncode, output = elaborate(tool, params)
    assert returncode == 0, f"{tool} failed on the legal set {params}:\n{output}"
    named_rules = [name for name in RULE_MODULES if name in output]
    assert not named_rules, f"{tool} on the legal set {params} names {named_rules}:\n{output}"
