"""The FIR core's view of the shared simulation runner (tests/lib/dspsim.py): its file lists,
its default parameters and the cocotb entry with the block fixed to fir.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
import dspsim  # noqa: E402

BLOCK = "fir"
REPO = dspsim.REPO
RTL_DIR = REPO / "rtl" / BLOCK
CHK_DIR = RTL_DIR / "checkers"
COMMON_CHK_DIR = REPO / "rtl" / "common" / "checkers"

# Checker modules that the bound checkers instantiate; always compiled.
GENERIC_CHECKERS = [COMMON_CHK_DIR / name
                    for name in ("dsp_axis_chk.sv", "dsp_axil_chk.sv", "dsp_skid_ref.sv")]

DEFAULT_PARAMS = {"N": 32, "BIN": 8, "BCOEFF": 12, "BACC": 24, "BOUT": 12, "L": 4}


def rtl_sources():
    return dspsim.rtl_sources(BLOCK)


def checker_sources():
    return dspsim.checker_sources(BLOCK)


def common_sources():
    """The common cells named in the block's file lists: their RTL and their bound checkers
    (the generic checkers excluded, they are always added)."""
    common = REPO / "rtl" / "common"
    cells = [f for f in rtl_sources() if f.parent == common]
    checkers = [f for f in checker_sources()
                if f.parent == COMMON_CHK_DIR and f not in GENERIC_CHECKERS]
    return cells, checkers


def unit_sources(units):
    """RTL files of the named units, the common cells the block uses, and all their bound
    checkers (all must exist). A common cell that the unit does not instantiate is harmless."""
    cells, cell_checkers = common_sources()
    files = [RTL_DIR / f"{unit}.v" for unit in units] + cells
    files += GENERIC_CHECKERS
    files += [CHK_DIR / f"{unit}_chk.sv" for unit in units] + cell_checkers
    missing = [str(f) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def run_cocotb(toplevel, sources, test_module, build_name, parameters=None, seed=1,
               extra_sources=(), testcase=None, extra_env=None):
    """Build `toplevel` from `sources` and run `test_module`; see dspsim.run_cocotb."""
    return dspsim.run_cocotb(BLOCK, toplevel, list(sources) + list(extra_sources), test_module,
                             build_name, parameters, seed=seed, testcase=testcase,
                             extra_env=extra_env)
