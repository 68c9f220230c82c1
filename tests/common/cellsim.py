"""Build and run support for the shared-cell unit tests: the sources of one cell with its bound
checker and the pytest entry (dspsim.run_param_set, which hands the parameter set to the
simulation for dspbench.env_params and dspbench.env_set_name).
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
import dspsim  # noqa: E402

BLOCK = "common"
REPO = dspsim.REPO
RTL_DIR = REPO / "rtl" / "common"
CHK_DIR = RTL_DIR / "checkers"

# Checker modules that the cells' bound checkers may instantiate; always compiled.
GENERIC_CHECKERS = [CHK_DIR / name for name in ("dsp_axis_chk.sv", "dsp_axil_chk.sv", "dsp_skid_ref.sv")]


def cell_sources(cell):
    """rtl/common/<cell>.v, the generic checkers and the cell's bound checker (all must exist)."""
    files = [RTL_DIR / f"{cell}.v"] + GENERIC_CHECKERS + [CHK_DIR / f"{cell}_chk.sv"]
    missing = [str(f.relative_to(REPO)) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def run_cell(cell, test_module, set_name, params, seed=None):
    """Build `cell` with `params` and run the cocotb module `test_module` on it.

    The build lands in <build>/sim/common/<cell>_<set_name>; without `seed` the simulator seed is
    derived from the set name.
    """
    # The cocotb module sits beside this file; the runner hands sys.path to the simulator.
    here = str(Path(__file__).resolve().parent)
    if here not in sys.path:
        sys.path.insert(0, here)
    return dspsim.run_param_set(BLOCK, cell, cell_sources(cell), test_module, set_name, params, cell,
                                seed=seed)

