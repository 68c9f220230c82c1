"""Build and run one cocotb test module on Verilator with the bound checkers on.

Every simulation starts from random register values and runs with assertions enabled. With
FIR_COVERAGE=1 every model is built with Verilator's line and branch coverage into build/cov/sim and
each simulation writes coverage.dat into its own build folder.
"""

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[3]
RTL_DIR = REPO / "rtl" / "fir"
CHK_DIR = RTL_DIR / "checkers"
COVERAGE_ENV = "FIR_COVERAGE"
COVERAGE_FILE = "coverage.dat"


def coverage_enabled():
    """True when FIR_COVERAGE is 1; unset, empty or 0 is the normal mode, anything else an error."""
    value = os.environ.get(COVERAGE_ENV, "")
    if value not in ("", "0", "1"):
        raise ValueError(f"{COVERAGE_ENV} must be 0 or 1, not {value!r}")
    return value == "1"


COVERAGE = coverage_enabled()
BUILD_ROOT = REPO / "build" / ("cov/sim" if COVERAGE else "sim")
TESTS_DIR = REPO / "tests" / "fir"

# Checker modules that the bound checkers instantiate; always compiled.
GENERIC_CHECKERS = ["fir_axis_chk.sv", "fir_axil_chk.sv", "fir_skid_ref.sv"]

DEFAULT_PARAMS = {"N": 32, "BIN": 8, "BCOEFF": 12, "BACC": 24, "BOUT": 12, "L": 4}


def read_file_list(list_path):
    """Paths of a file list, relative to the repository root, as absolute paths."""
    files = []
    for line in Path(list_path).read_text().splitlines():
        line = line.strip()
        if line:
            files.append(REPO / line)
    return files


def rtl_sources():
    return read_file_list(RTL_DIR / "fir_rtl.f")


def checker_sources():
    return read_file_list(CHK_DIR / "fir_checkers.f")


def unit_sources(units):
    """RTL files of the named units plus their bound checkers (all must exist)."""
    files = [RTL_DIR / f"{unit}.v" for unit in units]
    files += [CHK_DIR / name for name in GENERIC_CHECKERS]
    files += [CHK_DIR / f"{unit}_chk.sv" for unit in units]
    missing = [str(f) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def run_cocotb(toplevel, sources, test_module, build_name, parameters=None, seed=1,
               extra_sources=(), testcase=None, extra_env=None):
    """Build `toplevel` from `sources` and run the cocotb module `test_module`.

    Fails (raises) unless at least one cocotb test ran and none failed.
    """
    build_dir = BUILD_ROOT / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    build_args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-O1",
        "-CFLAGS", "-O1",
        f"+incdir+{RTL_DIR}",
    ]
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    coverage_file = build_dir / COVERAGE_FILE
    if COVERAGE:
        build_args.append("--coverage-line")
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
        if coverage_file.exists():
            coverage_file.unlink()
    runner.build(
        sources=[str(s) for s in list(sources) + list(extra_sources)],
        hdl_toplevel=toplevel,
        parameters=dict(parameters or {}),
        build_args=build_args,
        build_dir=str(build_dir),
        always=True,
        log_file=str(build_dir / "build.log"),
    )
    env = dict(extra_env or {})
    python_path = [str(TESTS_DIR / "unit"), str(TESTS_DIR / "top"), str(TESTS_DIR / "model"),
                   str(TESTS_DIR / "common")]
    if os.environ.get("PYTHONPATH"):
        python_path.append(os.environ["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(python_path)
    # The cocotb runner hands the simulator its own sys.path as PYTHONPATH.
    for entry in reversed(python_path):
        if entry not in sys.path:
            sys.path.insert(0, entry)
    results_xml = build_dir / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        build_dir=str(build_dir),
        test_dir=str(build_dir),
        seed=seed,
        plusargs=plusargs,
        extra_env=env,
        results_xml=str(results_xml),
        log_file=str(build_dir / "sim.log"),
    )
    num_tests, num_failed = get_results(results_xml)
    assert num_tests > 0, f"{build_name}: no cocotb test ran"
    assert num_failed == 0, f"{build_name}: {num_failed} of {num_tests} cocotb tests failed"
    if COVERAGE:
        assert coverage_file.is_file(), f"{build_name}: the simulation wrote no {coverage_file.name}"
    return num_tests
