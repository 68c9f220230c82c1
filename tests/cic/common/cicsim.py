"""The CIC decimator's view of the shared simulation runner (tests/lib/dspsim.py): file lists,
default parameters, and the pytest entries that build one parameter set and run a cocotb module.

The parameter set reaches the simulation through dspsim.run_param_set, which hands the HDL
parameters and the name of the set (which keeps the named seeds distinct per set) to
dspbench.env_params and dspbench.env_set_name.
"""

import contextlib
import os
import sys
import zlib
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import dspbench  # noqa: E402
import dspsim  # noqa: E402
from cic_model import CicParams  # noqa: E402

BLOCK = "cic"
REPO = dspsim.REPO
RTL_DIR = REPO / "rtl" / BLOCK
CHK_DIR = RTL_DIR / "checkers"
COMMON_DIR = REPO / "rtl" / "common"
COMMON_CHK_DIR = COMMON_DIR / "checkers"
# Assertion rewriting only for the test files: rewriting every imported module (SciPy) costs
# seconds of CPU per simulation.
REWRITE_ENV = "COCOTB_REWRITE_ASSERTION_FILES"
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
    return CicParams(**dspbench.env_params())


def env_set_name():
    """The name of the running simulation's parameter set ("" outside a simulation)."""
    try:
        return dspbench.env_set_name()
    except KeyError:
        return ""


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


@contextlib.contextmanager
def rewrite_only_tests():
    """Assertion rewriting limited to the test files for one simulation; a setting already in
    the environment stands, as it would over the runner's extra environment."""
    if REWRITE_ENV in os.environ:
        yield
        return
    os.environ[REWRITE_ENV] = REWRITE_FILES
    try:
        yield
    finally:
        os.environ.pop(REWRITE_ENV, None)


def run(toplevel, sources, test_module, build_prefix, set_name, params, testcase=None):
    """Build `toplevel` with `params` and run `test_module`; the seed follows the set name.

    The build lands in <build>/sim/cic/<build_prefix>_<set_name>.
    """
    with rewrite_only_tests():
        return dspsim.run_param_set(BLOCK, toplevel, sources, test_module, set_name, params,
                                    build_prefix, seed=dspsim_seed(set_name), testcase=testcase)


def dspsim_seed(set_name):
    """The simulator seed of a CIC parameter set (the block name keeps it apart from others)."""
    return zlib.crc32(f"cic/{set_name}".encode()) & 0x7FFFFFFF


def run_unit(units, toplevel, test_module, set_name, params, common=()):
    return run(toplevel, unit_sources(units, common), test_module, f"unit_{toplevel}", set_name,
               params)


def run_top(test_module, set_name, params, testcase=None):
    sources = dspsim.rtl_sources(BLOCK) + dspsim.checker_sources(BLOCK)
    return run("cic_top", sources, test_module, "top", set_name, params, testcase=testcase)
