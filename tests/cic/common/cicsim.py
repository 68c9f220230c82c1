"""The CIC decimator's view of the shared simulation runner (tests/lib/dspsim.py): file lists,
default parameters, and the pytest entries that build one parameter set and run a cocotb module.

The parameter set reaches the simulation in two environment variables: the HDL parameters as
JSON and the name of the set, which keeps the named seeds distinct per set.
"""

import json
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import dspsim  # noqa: E402
from cic_model import CicParams  # noqa: E402

BLOCK = "cic"
REPO = dspsim.REPO
RTL_DIR = REPO / "rtl" / BLOCK
CHK_DIR = RTL_DIR / "checkers"
COMMON_DIR = REPO / "rtl" / "common"
COMMON_CHK_DIR = COMMON_DIR / "checkers"
PARAMS_ENV = "CIC_PARAMS"
SET_ENV = "CIC_SET"
# Assertion rewriting only for the test files: rewriting every imported module (SciPy) costs
# seconds of CPU per simulation.
REWRITE_FILES = "test_*.py cic_tb.py"

# Protocol checkers that the bound checkers instantiate; always compiled with a unit.
GENERIC_CHECKERS = [COMMON_CHK_DIR / name for name in ("dsp_axis_chk.sv", "dsp_axil_chk.sv")]

DEFAULT_PARAMS = {"ORDER": 5, "D": 1, "RMAX": 64, "BIN": 4, "BOUT": 24, "NCH": 1}


def with_defaults(overrides):
    params = dict(DEFAULT_PARAMS)
    params.update(overrides)
    return params


def env_params():
    """The HDL parameters of the running simulation, as CicParams."""
    return CicParams(**json.loads(os.environ[PARAMS_ENV]))


def env_set_name():
    return os.environ.get(SET_ENV, "")


def unit_sources(units, common=()):
    """RTL files of the named units, the common cells they instantiate, and the checkers."""
    files = [RTL_DIR / f"{unit}.v" for unit in units]
    files += [COMMON_DIR / f"{cell}.v" for cell in common]
    files += GENERIC_CHECKERS
    files += [CHK_DIR / f"{unit}_chk.sv" for unit in units]
    missing = [str(f) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def run(toplevel, sources, test_module, build_name, set_name, params, testcase=None):
    """Build `toplevel` with `params` and run `test_module`; the seed follows the set name."""
    return dspsim.run_cocotb(
        BLOCK, toplevel, sources, test_module, build_name, parameters=params,
        seed=dspsim_seed(set_name), testcase=testcase,
        extra_env={PARAMS_ENV: json.dumps(params), SET_ENV: set_name,
                   "COCOTB_REWRITE_ASSERTION_FILES": REWRITE_FILES})


def dspsim_seed(set_name):
    import zlib
    return zlib.crc32(f"cic/{set_name}".encode()) & 0x7FFFFFFF


def run_unit(units, toplevel, test_module, set_name, params, common=()):
    return run(toplevel, unit_sources(units, common), test_module, f"unit_{toplevel}_{set_name}",
               set_name, params)


def run_top(test_module, set_name, params, testcase=None):
    sources = dspsim.rtl_sources(BLOCK) + dspsim.checker_sources(BLOCK)
    return run("cic_top", sources, test_module, f"top_{set_name}", set_name, params,
               testcase=testcase)
