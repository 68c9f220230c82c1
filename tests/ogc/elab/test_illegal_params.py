"""Elaboration checks of ogc_top with Verilator, slang, Yosys and Icarus.

Every illegal parameter set of the specification must stop each tool with the missing module
that names the broken rule (and no other range rule); the defaults and the legal corners must
build. The 4,096-bit array rule cannot fire inside the ranges (the largest array is 8 x 40 bits),
so it is reached with an NCH far out of range, which breaks the NCH rule as well.
"""

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "tests" / "lib"))
import dspelab  # noqa: E402
from dspelab import set_id  # noqa: E402

FILE_LIST = "rtl/ogc/ogc_rtl.f"
INCLUDE_DIRS = ["rtl/ogc", "rtl/common"]
TOP = "ogc_top"
TIMEOUT_S = 120

# Missing module of each elaboration rule, as the specification names them.
NCH_RANGE = "ogc_illegal_nch_out_of_range"
BIN_RANGE = "ogc_illegal_bin_out_of_range"
BGAIN_RANGE = "ogc_illegal_bgain_out_of_range"
BOUT_RANGE = "ogc_illegal_bout_out_of_range"
ARRAY_RULE = "ogc_illegal_array_over_4096_bits"
RULE_MODULES = [NCH_RANGE, BIN_RANGE, BGAIN_RANGE, BOUT_RANGE, ARRAY_RULE]

# Each set breaks one rule (parameters not named keep their defaults: NCH=4 BIN=16 BGAIN=18
# BOUT=16), both ends of every range; the array set (NCH = 103: 103 x 40 = 4,120 bits) also
# breaks the NCH range, which it may name too.
ILLEGAL_SETS = [
    ({"NCH": 0}, NCH_RANGE, ()),
    ({"NCH": 9}, NCH_RANGE, ()),
    ({"BIN": 1}, BIN_RANGE, ()),
    ({"BIN": 25}, BIN_RANGE, ()),
    ({"BGAIN": 3}, BGAIN_RANGE, ()),
    ({"BGAIN": 25}, BGAIN_RANGE, ()),
    ({"BOUT": 1}, BOUT_RANGE, ()),
    ({"BOUT": 33}, BOUT_RANGE, ()),
    ({"NCH": 103, "BIN": 24}, ARRAY_RULE, (NCH_RANGE,)),
]

LEGAL_SETS = [
    {},
    {"NCH": 8, "BIN": 24, "BGAIN": 24, "BOUT": 32},
    {"NCH": 1, "BIN": 2, "BGAIN": 4, "BOUT": 2},
]

TOOLS = dspelab.TOOLS


def elaborate(tool, params):
    """Run one tool on ogc_top from the repository root; return (exit code, all output)."""
    return dspelab.elaborate(tool, TOP, FILE_LIST, INCLUDE_DIRS, params, TIMEOUT_S)


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params,rule_module,also_broken", ILLEGAL_SETS,
                         ids=[set_id(params) for params, _, _ in ILLEGAL_SETS])
def test_illegal_set_stops_elaboration(params, rule_module, also_broken, tool):
    returncode, output = elaborate(tool, params)
    assert returncode != 0, f"{tool} accepted the illegal set {params}:\n{output}"
    # Yosys stops at the first missing module: on a set that breaks two rules it may name only
    # the other one (the array set, whose NCH is out of range as well).
    named = rule_module in output or (tool == "yosys" and any(name in output for name in also_broken))
    assert named, f"{tool} failed on {params} without naming {rule_module}:\n{output}"
    other_rules = [name for name in RULE_MODULES
                   if name != rule_module and name not in also_broken and name in output]
    assert not other_rules, f"{tool} on {params} also names {other_rules}:\n{output}"


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params", LEGAL_SETS, ids=[set_id(params) for params in LEGAL_SETS])
def test_legal_set_elaborates(params, tool):
    returncode, output = elaborate(tool, params)
    assert returncode == 0, f"{tool} failed on the legal set {params}:\n{output}"
    named_rules = [name for name in RULE_MODULES if name in output]
    assert not named_rules, f"{tool} on the legal set {params} names {named_rules}:\n{output}"
