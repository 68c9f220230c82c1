"""Elaboration checks of dsp_axil_slave with Verilator, slang, Yosys and Icarus.

ADDR_W outside 3..32 and OUTSTANDING outside 1..2 stop each tool with the missing module that
names the broken rule (and not the other one); the corners of both ranges build.
"""

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "tests" / "lib"))
import dspelab  # noqa: E402
from dspelab import set_id  # noqa: E402

SOURCE = "rtl/common/dsp_axil_slave.v"
# The cell stands alone: its one source is named directly, with no include folder.
SOURCES = [SOURCE]
INCLUDE_DIRS = []
TOP = "dsp_axil_slave"
TIMEOUT_S = 120

ADDR_W_RANGE = "dsp_illegal_addr_w_out_of_range"
OUTSTANDING_RANGE = "dsp_illegal_outstanding_out_of_range"
RULE_MODULES = [ADDR_W_RANGE, OUTSTANDING_RANGE]

ILLEGAL_SETS = [
    ({"ADDR_W": 2}, ADDR_W_RANGE),
    ({"ADDR_W": 33}, ADDR_W_RANGE),
    ({"OUTSTANDING": 0}, OUTSTANDING_RANGE),
    ({"OUTSTANDING": 3}, OUTSTANDING_RANGE),
]
LEGAL_SETS = [{}, {"ADDR_W": 3, "OUTSTANDING": 1}, {"ADDR_W": 32, "OUTSTANDING": 2}]
TOOLS = dspelab.TOOLS


def elaborate(tool, params):
    """Run one tool on dsp_axil_slave from the repository root; return (exit code, all output)."""
    return dspelab.elaborate(tool, TOP, SOURCES, INCLUDE_DIRS, params, TIMEOUT_S)


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params,rule_module", ILLEGAL_SETS, ids=[set_id(p) for p, _ in ILLEGAL_SETS])
def test_illegal_set_stops_elaboration(params, rule_module, tool):
    returncode, output = elaborate(tool, params)
    assert returncode != 0, f"{tool} accepted the illegal set {params}:\n{output}"
    assert rule_module in output, f"{tool} failed on {params} without naming {rule_module}:\n{output}"
    others = [name for name in RULE_MODULES if name != rule_module and name in output]
    assert not others, f"{tool} on {params} also names {others}:\n{output}"


@pytest.mark.parametrize("tool", TOOLS)
@pytest.mark.parametrize("params", LEGAL_SETS, ids=[set_id(p) for p in LEGAL_SETS])
def test_legal_set_elaborates(params, tool):
    returncode, output = elaborate(tool, params)
    assert returncode == 0, f"{tool} failed on the legal set {params}:\n{output}"
    assert not [name for name in RULE_MODULES if name in output], f"{tool} names a rule on {params}:\n{output}"
