"""Elaboration checks of lat_top with Verilator, slang, Yosys and Icarus.

Every illegal parameter set of the specification must stop each tool with the missing module that
names the broken rule; the defaults and the legal corners must build. The array rule (M*W or M*BK
over 4,096 bits) cannot be broken alone, since the ranges keep both products at or below 1,024
bits: its set also breaks the range of M, and a tool may name either of the two.
"""

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "tests" / "lib"))
import dspelab  # noqa: E402
from dspelab import set_id  # noqa: E402

FILE_LIST = "rtl/lat/lat_rtl.f"
INCLUDE_DIRS = ["rtl/lat", "rtl/common"]
TOP = "lat_top"
TIMEOUT_S = 120

# Missing module of each elaboration rule, as the specification names them.
M_RANGE = "lat_illegal_m_out_of_range"
E_RANGE = "lat_illegal_e_out_of_range"
E_OVER_M = "lat_illegal_e_greater_than_m"
BIN_RANGE = "lat_illegal_bin_out_of_range"
BK_RANGE = "lat_illegal_bk_out_of_range"
GUARD_RANGE = "lat_illegal_guard_out_of_range"
BOUT_RANGE = "lat_illegal_bout_out_of_range"
ARRAY_RULE = "lat_illegal_state_array_over_4096_bits"
RULE_MODULES = [M_RANGE, E_RANGE, E_OVER_M, BIN_RANGE, BK_RANGE, GUARD_RANGE, BOUT_RANGE, ARRAY_RULE]

# (overrides, the rule it breaks, other rules the same set necessarily breaks). Parameters not
# named keep their defaults: M=8 BIN=16 BK=16 GUARD=3 BOUT=16 E=1.
ILLEGAL_SETS = [
    ({"M": 0}, M_RANGE, [E_OVER_M]),            # E = 1 > M = 0 as well
    ({"M": 33}, M_RANGE, []),
    ({"E": 0}, E_RANGE, []),
    ({"M": 4, "E": 5}, E_OVER_M, []),
    ({"BIN": 1}, BIN_RANGE, []),
    ({"BIN": 25}, BIN_RANGE, []),
    ({"BK": 1}, BK_RANGE, []),
    ({"BK": 25}, BK_RANGE, []),
    ({"GUARD": -1}, GUARD_RANGE, []),
    ({"GUARD": 9}, GUARD_RANGE, []),
    ({"BOUT": 1}, BOUT_RANGE, []),
    ({"BOUT": 33}, BOUT_RANGE, []),
    ({"M": 130, "BIN": 24, "GUARD": 8}, ARRAY_RULE, [M_RANGE]),   # 130 x 32 = 4,160 bits
]

LEGAL_SETS = [
    {},
    {"M": 32, "BIN": 24, "BK": 24, "GUARD": 8, "BOUT": 32, "E": 32},
    {"M": 1, "BIN": 2, "BK": 2, "GUARD": 0, "BOUT": 2, "E": 1},
    {"M": 7, "E": 3},
    {"M": 5, "E": 4},       # S = 2: three engines built, the fourth would own no stage
]

TOOLS = dspelab.TOOLS


def elaborate(tool, params):
    """Run one tool on lat_top from the repository root; return (exit code, all output)."""
    return dspelab.elaborate(tool, TOP, FILE_LIST, INCLUDE_DIRS, params, TIMEOUT_S)


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params,rule_module,also_broken", ILLEGAL_SETS,
                         ids=[set_id(params) for params, _, _ in ILLEGAL_SETS])
def test_illegal_set_stops_elaboration(params, rule_module, also_broken, tool):
    returncode, output = elaborate(tool, params)
    assert returncode != 0, f"{tool} accepted the illegal set {params}:\n{output}"
    named = [name for name in RULE_MODULES if name in output]
    if also_broken:
        assert named and set(named) <= {rule_module, *also_broken}, (
            f"{tool} on {params} names {named}, expected {rule_module} (or {also_broken}):\n{output}")
        if tool in ("verilator", "slang"):
            # These report every missing module: the rule of the set must be among them.
            assert rule_module in named, f"{tool} on {params} does not name {rule_module}:\n{output}"
    else:
        assert named == [rule_module], (
            f"{tool} on {params} names {named}, expected exactly {rule_module}:\n{output}")


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params", LEGAL_SETS, ids=[set_id(params) for params in LEGAL_SETS])
def test_legal_set_elaborates(params, tool):
    returncode, output = elaborate(tool, params)
    assert returncode == 0, f"{tool} failed on the legal set {params}:\n{output}"
    named_rules = [name for name in RULE_MODULES if name in output]
    assert not named_rules, f"{tool} on the legal set {params} names {named_rules}:\n{output}"
