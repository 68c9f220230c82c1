"""Elaboration checks of bq_top with Verilator, slang, Yosys and Icarus.

Every illegal parameter set of the specification must stop each tool with the missing module that
names the broken rule (and no rule the set keeps); the defaults and the legal corners must build.
"""

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "tests" / "lib"))
import dspelab  # noqa: E402
from dspelab import set_id  # noqa: E402
sys.path.insert(0, str(REPO / "tests" / "bq" / "model"))
from bq_model import (  # noqa: E402
    RULE_BACC_MIN, RULE_BACC_RANGE, RULE_BCOEFF_RANGE, RULE_BDATA_RANGE, RULE_BIN_RANGE,
    RULE_BOUT_RANGE, RULE_L_OVER_NSEC, RULE_L_RANGE, RULE_MODULES, RULE_NSEC_RANGE, illegal_rules)

FILE_LIST = "rtl/bq/bq_rtl.f"
INCLUDE_DIRS = ["rtl/bq", "rtl/common"]
TOP = "bq_top"
TIMEOUT_S = 120

# Each set breaks the named rule (parameters not named keep their defaults: NSEC=4 BIN=16
# BCOEFF=18 BDATA=24 BACC=48 BOUT=16 L=1), both ends of every range included. NSEC = 0 cannot
# keep L <= NSEC with a legal L, so that set breaks two rules and may name either.
ILLEGAL_SETS = [
    ({"NSEC": 0, "L": 1}, RULE_NSEC_RANGE),
    ({"NSEC": 9}, RULE_NSEC_RANGE),
    ({"L": 0}, RULE_L_RANGE),
    ({"NSEC": 2, "L": 3}, RULE_L_OVER_NSEC),
    ({"BDATA": 7, "BIN": 7, "BOUT": 7}, RULE_BDATA_RANGE),
    ({"BDATA": 33, "BACC": 60}, RULE_BDATA_RANGE),
    ({"BIN": 1}, RULE_BIN_RANGE),
    ({"BIN": 25}, RULE_BIN_RANGE),
    ({"BCOEFF": 3}, RULE_BCOEFF_RANGE),
    ({"BCOEFF": 25, "BACC": 60}, RULE_BCOEFF_RANGE),
    ({"BACC": 43}, RULE_BACC_MIN),
    ({"BDATA": 32, "BCOEFF": 24, "BACC": 57}, RULE_BACC_MIN),
    ({"BACC": 65}, RULE_BACC_RANGE),
    ({"BOUT": 1}, RULE_BOUT_RANGE),
    ({"BOUT": 25}, RULE_BOUT_RANGE),
]

LEGAL_SETS = [
    {},
    # The widest set, every engine with one section.
    {"NSEC": 8, "BIN": 32, "BCOEFF": 24, "BDATA": 32, "BACC": 64, "BOUT": 32, "L": 8},
    # The largest active bank (L = 7: 14 places of 5 * 24 bits), ragged groups.
    {"NSEC": 8, "BCOEFF": 24, "BDATA": 32, "BACC": 58, "L": 7},
    # The narrowest set, BACC at its minimum.
    {"NSEC": 1, "BIN": 2, "BCOEFF": 4, "BDATA": 8, "BACC": 14, "BOUT": 2, "L": 1},
]

TOOLS = dspelab.TOOLS


def elaborate(tool, params):
    """Run one tool on bq_top from the repository root; return (exit code, all output)."""
    # Yosys runs quiet here: its output holds only the warnings and errors.
    return dspelab.elaborate(tool, TOP, FILE_LIST, INCLUDE_DIRS, params, TIMEOUT_S,
                             yosys_quiet=True)


def test_sets_break_what_they_say():
    """The model's rules agree with the table: each illegal set breaks its rule, the legal
    corners none."""
    for params, rule_module in ILLEGAL_SETS:
        broken = illegal_rules(params)
        assert rule_module in broken, (params, broken)
        assert len(broken) == 1 or params.get("NSEC") == 0, (params, broken)
    for params in LEGAL_SETS:
        assert illegal_rules(params) == [], params


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params,rule_module", ILLEGAL_SETS,
                         ids=[set_id(params) for params, _ in ILLEGAL_SETS])
def test_illegal_set_stops_elaboration(params, rule_module, tool):
    returncode, output = elaborate(tool, params)
    assert returncode != 0, f"{tool} accepted the illegal set {params}:\n{output}"
    assert rule_module in output, f"{tool} failed on {params} without naming {rule_module}:\n{output}"
    broken = illegal_rules(params)
    kept_rules = [name for name in RULE_MODULES if name not in broken and name in output]
    assert not kept_rules, f"{tool} on {params} also names {kept_rules}:\n{output}"


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params", LEGAL_SETS, ids=[set_id(params) for params in LEGAL_SETS])
def test_legal_set_elaborates(params, tool):
    returncode, output = elaborate(tool, params)
    assert returncode == 0, f"{tool} failed on the legal set {params}:\n{output}"
    named_rules = [name for name in RULE_MODULES if name in output]
    assert not named_rules, f"{tool} on the legal set {params} names {named_rules}:\n{output}"
