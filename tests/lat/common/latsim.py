"""The lattice block's view of the shared simulation runner: its file lists, its default
parameters, the parameter set handed to a simulation and the pytest entries of unit and top tests.

The pytest entry hands the HDL parameters and the set name to the simulation through
dspsim.run_param_set, so the cocotb module sees the same set (dspbench.env_params and
dspbench.env_set_name) and keeps its named seeds distinct per set.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import dspsim  # noqa: E402
from dspbench import env_params, env_set_name, named_rng, set_seed  # noqa: E402,F401
from lat_model import LatParams  # noqa: E402

BLOCK = "lat"
REPO = dspsim.REPO
RTL_DIR = REPO / "rtl" / BLOCK
CHK_DIR = RTL_DIR / "checkers"
COMMON_RTL_DIR = REPO / "rtl" / "common"
COMMON_CHK_DIR = COMMON_RTL_DIR / "checkers"

DEFAULT_PARAMS = {"M": 8, "BIN": 16, "BK": 16, "GUARD": 3, "BOUT": 16, "E": 1}

# Checker modules that the bound checkers instantiate; always compiled.
GENERIC_CHECKERS = [COMMON_CHK_DIR / name
                    for name in ("dsp_axis_chk.sv", "dsp_axil_chk.sv", "dsp_skid_ref.sv")]


def with_defaults(overrides):
    params = dict(DEFAULT_PARAMS)
    params.update(overrides)
    return params


def sim_params():
    """The HDL parameters of the running simulation, as LatParams."""
    return LatParams(**env_params())


def set_name():
    """The name of the running simulation's parameter set."""
    return env_set_name()


def rng_for(seed):
    """A random stream for a named seed, different for each parameter set."""
    return named_rng(seed, set_name())


def unit_sources(units, cells=()):
    """RTL of the named lat units and common cells, the generic checkers and every bound checker.

    A common cell's bound checker (rtl/common/checkers/<cell>_chk.sv) comes with the cell where
    it exists. Every named file must exist: a missing one fails the build, never skips it.
    """
    files = [RTL_DIR / f"{unit}.v" for unit in units]
    files += [COMMON_RTL_DIR / f"{cell}.v" for cell in cells]
    files += GENERIC_CHECKERS
    files += [CHK_DIR / f"{unit}_chk.sv" for unit in units]
    files += [COMMON_CHK_DIR / f"{cell}_chk.sv" for cell in cells
              if (COMMON_CHK_DIR / f"{cell}_chk.sv").is_file()]
    missing = [str(f.relative_to(REPO)) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def top_sources():
    """The synthesis file list and the checker file list of the block."""
    return dspsim.rtl_sources(BLOCK) + dspsim.checker_sources(BLOCK)


def run_sim(toplevel, sources, test_module, build_name, set_label, params, seed=None,
            testcase=None):
    """Build `toplevel` with `params` and run the cocotb module `test_module` on it.

    `build_name` is <prefix>_<set_label>; without `seed` the simulator seed is derived from the
    set name (dspbench.set_seed).
    """
    suffix = f"_{set_label}"
    if not build_name.endswith(suffix) or len(build_name) == len(suffix):
        raise ValueError(f"build name {build_name!r} does not end in {suffix!r}")
    if seed is None:
        seed = set_seed(set_label)
    return dspsim.run_param_set(BLOCK, toplevel, sources, test_module, set_label, params,
                                build_name[:-len(suffix)], seed=seed, testcase=testcase)


def run_unit(unit, test_module, set_label, params, cells=(), extra_units=()):
    """Build one unit (with the lat units and common cells it instantiates) and run its tests."""
    sources = unit_sources([unit] + list(extra_units), cells)
    return run_sim(unit, sources, test_module, f"ut_{unit}_{set_label}", set_label, params)
