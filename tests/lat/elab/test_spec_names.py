"""The registers and signals that the specification's unit list and observation points name exist
in the elaborated design under those names (the top-level testbench and the idle-toggle walk rely
on them).

One Yosys run elaborates lat_top at a set with two engines and lists every wire of the flattened
design; each name is one test.
"""

import functools
import os
import re
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
FILE_LIST = "rtl/lat/lat_rtl.f"
INCLUDE_DIRS = ["rtl/lat", "rtl/common"]
TOP = "lat_top"
TIMEOUT_S = 120
# Two engines, so the per-engine names appear in both engine instances.
PARAMS = {"M": 5, "E": 2}

SPEC_NAMES = [
    # lat_seq
    "seq_advance", "seq_inbuf_pop", "seq_x_s0", "seq_valid_s0", "seq_stage_s0", "seq_valid_s1",
    "seq_stage_s1", "seq_waited_s0", "seq_waited_s1", "seq_head_waited", "seq_out_waited_s2",
    # lat_coeff_bank
    "bank_busy", "bank_k_active", "bank_wave_idx", "bank_wave_odd", "bank_k_load",
    # lat_engine
    "eng_state", "eng_fq_s1", "eng_fr_s1", "eng_gq_s1", "eng_gr_s1", "eng_f_s1", "eng_d_s1",
    "eng_f_s2", "eng_g_s2", "eng_sat_s2",
    # lat_out
    "out_y_s3", "out_valid_s3", "out_waited_s3", "out_y_s4", "out_valid_s4", "out_sat_s3",
    # lat_regs
    "regs_commit_start", "regs_shadow_k",
]


def rtl_files():
    return [line.strip() for line in (REPO / FILE_LIST).read_text().splitlines()
            if line.strip() and not line.strip().startswith(("//", "#"))]


@functools.lru_cache(maxsize=1)
def design_wires():
    """Every wire name (hierarchy path dropped) of the flattened design, from Yosys."""
    if shutil.which("yosys") is None:
        pytest.fail("yosys is not on PATH: the name check cannot run")
    includes = " ".join(f"-I{d}" for d in INCLUDE_DIRS)
    sets = " ".join(f"-set {name} {value}" for name, value in PARAMS.items())
    script = (f"read_verilog {includes} {' '.join(rtl_files())}; chparam {sets} {TOP}; "
              f"hierarchy -top {TOP} -check; proc; flatten; select -list w:*")
    try:
        result = subprocess.run(["yosys", "-p", script], cwd=REPO, capture_output=True,
                                text=True, timeout=TIMEOUT_S, check=False,
                                env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        pytest.fail(f"yosys timed out after {TIMEOUT_S} s")
    assert result.returncode == 0, f"yosys failed:\n{result.stdout}{result.stderr}"
    names = set()
    for line in result.stdout.splitlines():
        if not line.startswith(f"{TOP}/"):
            continue
        leaf = re.split(r"[./]", line.strip()[len(TOP) + 1:].lstrip("\\"))[-1]
        names.add(re.sub(r"\[\d+\]$", "", leaf))
    assert len(names) > 50, f"yosys listed only {len(names)} wires:\n{result.stdout}"
    return frozenset(names)


@pytest.mark.parametrize("name", SPEC_NAMES)
def test_specified_name_exists(name):
    wires = design_wires()
    assert name in wires, (
        f"no signal named {name} in the elaborated lat_top; the specification's unit list names it")
