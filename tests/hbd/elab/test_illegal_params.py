"""Elaboration checks of hbd_top with Verilator, slang, Yosys and Icarus.

Every illegal parameter set of the specification must stop each tool with the missing module that
names the broken rule (and no rule the set keeps); the defaults and the legal corners must build.
A set that breaks several rules names each of them (Yosys stops at the first missing module, so
there one of them is enough).
"""

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "tests" / "lib"))
import dspelab  # noqa: E402
from dspelab import set_id  # noqa: E402
sys.path.insert(0, str(REPO / "tests" / "hbd" / "model"))
from hbd_model import (  # noqa: E402
    RULE_BACC_MIN, RULE_BACC_RANGE, RULE_BCOEFF_RANGE, RULE_BIN_RANGE, RULE_BOUT_OVER_BACC,
    RULE_BOUT_RANGE, RULE_L_OVER_K, RULE_L_RANGE, RULE_MODULES, RULE_NT_FORM, RULE_NT_RANGE,
    HbdParams)

FILE_LIST = "rtl/hbd/hbd_rtl.f"
INCLUDE_DIRS = ["rtl/hbd", "rtl/common"]
TOP = "hbd_top"
TIMEOUT_S = 120
# Tools that report every missing module; Yosys's hierarchy pass stops at the first.
REPORTS_ALL = ("verilator", "slang", "iverilog")

# Each set breaks the named rule (parameters not named keep their defaults: NT=23 BIN=16
# BCOEFF=18 BACC=40 BOUT=16 L=3), both ends of every range included; the last set breaks two.
ILLEGAL_SETS = [
    ({"NT": 3, "L": 1}, [RULE_NT_RANGE]),
    ({"NT": 131}, [RULE_NT_RANGE]),
    ({"NT": 25}, [RULE_NT_FORM]),
    ({"NT": 24}, [RULE_NT_FORM]),
    ({"BIN": 1}, [RULE_BIN_RANGE]),
    ({"BIN": 25, "BACC": 50}, [RULE_BIN_RANGE]),
    ({"BCOEFF": 1}, [RULE_BCOEFF_RANGE]),
    ({"BCOEFF": 25, "BACC": 50}, [RULE_BCOEFF_RANGE]),
    ({"BACC": 34}, [RULE_BACC_MIN]),
    ({"BIN": 24, "BCOEFF": 24, "BACC": 48}, [RULE_BACC_MIN]),
    ({"BIN": 24, "BCOEFF": 24, "BACC": 57, "BOUT": 32}, [RULE_BACC_RANGE]),
    ({"BOUT": 1}, [RULE_BOUT_RANGE]),
    ({"BOUT": 33}, [RULE_BOUT_RANGE]),
    ({"BIN": 2, "BCOEFF": 2, "BACC": 5, "BOUT": 6}, [RULE_BOUT_OVER_BACC]),
    ({"L": 0}, [RULE_L_RANGE]),
    ({"NT": 127, "L": 17}, [RULE_L_RANGE]),
    ({"L": 7}, [RULE_L_OVER_K]),
    ({"NT": 7, "L": 3}, [RULE_L_OVER_K]),
    ({"NT": 3, "L": 3}, [RULE_NT_RANGE, RULE_L_OVER_K]),
]

LEGAL_SETS = [
    {},
    # Smallest NT (K = 2): one lane (P = 2) and L = K (P = 1).
    {"NT": 7, "L": 1},
    {"NT": 7, "L": 2},
    # Largest NT with L = 16 and the widest formats, BACC at its maximum of 56.
    {"NT": 127, "BIN": 24, "BCOEFF": 24, "BACC": 56, "BOUT": 32, "L": 16},
    # Largest NT with one lane (32 passes).
    {"NT": 127, "L": 1},
    # L = K at the defaults (P = 1) and the ragged NT = 19, L = 2.
    {"NT": 23, "L": 6},
    {"NT": 19, "L": 2},
    # BACC at its minimum BIN + BCOEFF + 1.
    {"BACC": 35},
    # The narrowest formats, BOUT = BACC.
    {"NT": 11, "BIN": 2, "BCOEFF": 2, "BACC": 5, "BOUT": 5, "L": 1},
]

TOOLS = dspelab.TOOLS


def elaborate(tool, params):
    """Run one tool on hbd_top from the repository root; return (exit code, all output)."""
    # Yosys runs quiet here: its output holds only the warnings and errors.
    return dspelab.elaborate(tool, TOP, FILE_LIST, INCLUDE_DIRS, params, TIMEOUT_S,
                             yosys_quiet=True)


def test_sets_break_what_they_say():
    """The model's rules agree with the tables: each illegal set breaks exactly its rules, the
    legal corners none."""
    for params, rules in ILLEGAL_SETS:
        assert HbdParams(**params).illegal_reasons() == rules, params
    for params in LEGAL_SETS:
        assert HbdParams(**params).illegal_reasons() == [], params
    # Every rule of the specification has at least one set.
    covered = {name for _, rules in ILLEGAL_SETS for name in rules}
    assert covered == set(RULE_MODULES)


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params,rules", ILLEGAL_SETS,
                         ids=[set_id(params) for params, _ in ILLEGAL_SETS])
def test_illegal_set_stops_elaboration(params, rules, tool):
    returncode, output = elaborate(tool, params)
    assert returncode != 0, f"{tool} accepted the illegal set {params}:\n{output}"
    named = [name for name in rules if name in output]
    if tool in REPORTS_ALL or len(rules) == 1:
        assert named == rules, f"{tool} failed on {params} naming {named}, expected {rules}:\n{output}"
    else:
        assert named, f"{tool} failed on {params} without naming any of {rules}:\n{output}"
    kept_rules = [name for name in RULE_MODULES if name not in rules and name in output]
    assert not kept_rules, f"{tool} on {params} also names {kept_rules}:\n{output}"


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params", LEGAL_SETS, ids=[set_id(params) for params in LEGAL_SETS])
def test_legal_set_elaborates(params, tool):
    returncode, output = elaborate(tool, params)
    assert returncode == 0, f"{tool} failed on the legal set {params}:\n{output}"
    named_rules = [name for name in RULE_MODULES if name in output]
    assert not named_rules, f"{tool} on the legal set {params} names {named_rules}:\n{output}"
