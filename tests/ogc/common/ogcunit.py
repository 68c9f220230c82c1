"""Helpers shared by the unit tests of the offset and gain correction block: parameter sets,
named seeds, the unit's sources with their bound checkers, and the pytest entry that builds one
unit and runs its cocotb module (through dspsim.run_param_set, which hands the set to the
simulation for dspbench.env_params and dspbench.env_set_name).
"""

import sys
from pathlib import Path

from cocotb.handle import Immediate

TESTS = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(TESTS.parent / "lib"))
sys.path.insert(0, str(TESTS / "model"))
import dspsim  # noqa: E402
from dspbench import env_params, env_set_name  # noqa: E402,F401  (env_params re-exported)
from dspbench import named_rng as _named_rng  # noqa: E402
from ogc_model import DEFAULT_PARAMS, OgcParams  # noqa: E402

BLOCK = "ogc"
REPO = dspsim.REPO
RTL_DIR = REPO / "rtl" / BLOCK
CHK_DIR = RTL_DIR / "checkers"
COMMON_DIR = REPO / "rtl" / "common"
GENERIC_CHECKERS = [COMMON_DIR / "checkers" / name
                    for name in ("dsp_axis_chk.sv", "dsp_axil_chk.sv", "dsp_skid_ref.sv")]


def with_defaults(overrides):
    params = dict(DEFAULT_PARAMS)
    params.update(overrides)
    return params


def unit_params():
    return OgcParams(**env_params())


def named_rng(seed):
    return _named_rng(seed, env_set_name())


def hold_reset_from_time_zero(dut):
    """Reset high at time zero, low 1 ns later: the falling edge clears the random power-up
    state before the first clock edge."""
    dut.rst_n.value = Immediate(1)
    dut.clk.value = Immediate(0)


def unit_sources(units, common_cells=()):
    """RTL of the named units and common cells, the generic checkers and every bound checker."""
    files = [RTL_DIR / f"{unit}.v" for unit in units]
    files += [COMMON_DIR / f"{cell}.v" for cell in common_cells]
    files += GENERIC_CHECKERS
    files += [CHK_DIR / f"{unit}_chk.sv" for unit in units]
    files += [COMMON_DIR / "checkers" / f"{cell}_chk.sv" for cell in common_cells]
    missing = [str(f.relative_to(REPO)) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def run_unit(units, toplevel, test_module, set_name, params, common_cells=(), seed=None):
    """Build `toplevel` and run `test_module`; the build lands in <build>/sim/ogc/ut_<top>_<set>."""
    here = str(TESTS / "unit")
    if here not in sys.path:
        sys.path.insert(0, here)
    return dspsim.run_param_set(BLOCK, toplevel, unit_sources(units, common_cells), test_module, set_name,
                                params, f"ut_{toplevel}", seed=seed)
