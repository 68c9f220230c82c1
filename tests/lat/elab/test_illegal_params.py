"""Elaboration checks of lat_top with Verilator, slang, Yosys and Icarus.

Every illegal parameter set of the specification must stop each tool with the missing module that
names the broken rule; the defaults and the legal corners must build. The array rule (M*W or M*BK
over 4,096 bits) cannot be broken alone, since the ranges keep both products at or below 1,024
bits: its set also breaks the range of M, and a tool may name either of the two.
"""

import os
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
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

TOOLS = ["verilator", "slang", "yosys", "iverilog"]


def rtl_files():
    """Source paths of the RTL file list, relative to the repository root."""
    files = []
    for raw_line in (REPO / FILE_LIST).read_text().splitlines():
        line = raw_line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith(("-", "+")) or len(line.split()) != 1:
            raise ValueError(f"{FILE_LIST}: cannot parse line {raw_line!r}")
        files.append(line)
    if not files:
        raise ValueError(f"{FILE_LIST} lists no files")
    return files


def yosys_value(value):
    """chparam reads no minus sign: a negative value goes in as a signed 32-bit constant."""
    return f"32'sh{value & 0xFFFFFFFF:08X}" if value < 0 else str(value)


def build_command(tool, params):
    """Command line that elaborates lat_top with the given parameter overrides."""
    if tool == "verilator":
        overrides = [f"-G{name}={value}" for name, value in params.items()]
        return ["verilator", "--lint-only", "-Wno-fatal", *[f"-I{d}" for d in INCLUDE_DIRS],
                *overrides, "-f", FILE_LIST, "--top-module", TOP]
    if tool == "slang":
        overrides = []
        for name, value in params.items():
            overrides += ["-G", f"{name}={value}"]
        includes = []
        for directory in INCLUDE_DIRS:
            includes += ["-I", directory]
        return ["slang", *includes, *overrides, "-f", FILE_LIST, "--top", TOP]
    if tool == "yosys":
        includes = " ".join(f"-I{d}" for d in INCLUDE_DIRS)
        script = f"read_verilog {includes} {' '.join(rtl_files())}; "
        if params:
            sets = " ".join(f"-set {name} {yosys_value(value)}" for name, value in params.items())
            script += f"chparam {sets} {TOP}; "
        script += f"hierarchy -top {TOP} -check"
        return ["yosys", "-p", script]
    if tool == "iverilog":
        overrides = [f"-P{TOP}.{name}={value}" for name, value in params.items()]
        return ["iverilog", "-g2005", *[f"-I{d}" for d in INCLUDE_DIRS], *overrides, "-s", TOP,
                "-o", os.devnull, *rtl_files()]
    raise ValueError(f"unknown tool {tool}")


def elaborate(tool, params):
    """Run one tool on lat_top from the repository root; return (exit code, all output)."""
    if shutil.which(tool) is None:
        pytest.fail(f"{tool} is not on PATH: the elaboration check cannot run")
    command = build_command(tool, params)
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(command, cwd=REPO, env=env, capture_output=True, text=True,
                                timeout=TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        pytest.fail(f"{tool} timed out after {TIMEOUT_S} s: {' '.join(command)}")
    return result.returncode, result.stdout + result.stderr


def set_id(params):
    return "-".join(f"{name}={value}" for name, value in params.items()) or "defaults"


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
