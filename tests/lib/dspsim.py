"""Build and run one cocotb test module on Verilator, for any block of the repository.

Every simulation starts from random register values, runs with assertions and the bound checkers
on, and records Verilator line and branch coverage into coverage.dat in its own build folder,
which `make coverage` later merges. Builds land in <build>/sim/<block>/<name>; <build> is the
repository's build/ folder unless DSP_BUILD_DIR names another.
"""

import json
import os
import sys
import zlib
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
COMMON_RTL = REPO / "rtl" / "common"
COVERAGE_FILE = "coverage.dat"
BUILD_ENV = "DSP_BUILD_DIR"
# pytest-xdist already runs one simulation per core: two compiler jobs per build keep the
# machine busy without multiplying the compilers' memory.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def build_root():
    """The build folder: DSP_BUILD_DIR (absolute or relative to the repository) or build/."""
    value = os.environ.get(BUILD_ENV, "")
    if not value:
        return REPO / "build"
    path = Path(value)
    return path if path.is_absolute() else REPO / path


def sim_root(block):
    return build_root() / "sim" / block


def read_file_list(list_path):
    """Paths of a file list (one path a line, relative to the repository root), made absolute."""
    files = []
    for line in Path(list_path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            files.append(REPO / line)
    missing = [str(f) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError(f"{list_path}: missing " + ", ".join(missing))
    return files


def rtl_sources(block):
    """The synthesis file list of a block, rtl/<block>/<block>_rtl.f."""
    return read_file_list(REPO / "rtl" / block / f"{block}_rtl.f")


def checker_sources(block):
    """The bound checkers of a block, rtl/<block>/checkers/<block>_checkers.f."""
    return read_file_list(REPO / "rtl" / block / "checkers" / f"{block}_checkers.f")


def python_paths(block):
    """Folders a block's cocotb modules import from: its test folders and tests/lib."""
    tests = REPO / "tests" / block
    return [str(tests)] + [str(tests / sub) for sub in ("unit", "top", "model", "common")] + [
        str(REPO / "tests" / "lib")]


def foreign_test_folder(entry, block):
    """True for a folder of another block's tests (or of this block's, placed again in front)."""
    try:
        relative = Path(entry).resolve().relative_to(REPO / "tests")
    except ValueError:
        return False
    return bool(relative.parts) and relative.parts[0] != "lib"


def run_cocotb(block, toplevel, sources, test_module, build_name, parameters=None, seed=1,
               testcase=None, extra_env=None, include_dirs=()):
    """Build `toplevel` of `block` from `sources` and run the cocotb module `test_module`.

    Fails (raises) unless at least one cocotb test ran, none failed and coverage was written.
    """
    build_dir = sim_root(block) / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    incdirs = [REPO / "rtl" / block, COMMON_RTL] + [Path(d) for d in include_dirs]
    build_args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "--coverage-line",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-O1",
        "-CFLAGS", "-O1",
    ] + [f"+incdir+{d}" for d in incdirs]
    coverage_file = build_dir / COVERAGE_FILE
    if coverage_file.exists():
        coverage_file.unlink()
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                f"+verilator+coverage+file+{coverage_file}"]
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=dict(parameters or {}),
        build_args=build_args,
        build_dir=str(build_dir),
        always=True,
        log_file=str(build_dir / "build.log"),
    )
    results_xml = build_dir / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    # The cocotb runner hands the simulator its own sys.path as PYTHONPATH. One pytest worker
    # runs the tests of several blocks, whose cocotb modules share names (test_top), so the
    # simulation sees this block's test folders first and no other block's.
    saved_path = list(sys.path)
    sys.path[:] = python_paths(block) + [entry for entry in saved_path
                                         if not foreign_test_folder(entry, block)]
    try:
        runner.test(
            hdl_toplevel=toplevel,
            test_module=test_module,
            testcase=testcase,
            build_dir=str(build_dir),
            test_dir=str(build_dir),
            seed=seed,
            plusargs=plusargs,
            extra_env=dict(extra_env or {}),
            results_xml=str(results_xml),
            log_file=str(build_dir / "sim.log"),
        )
    finally:
        sys.path[:] = saved_path
    num_tests, num_failed = get_results(results_xml)
    assert num_tests > 0, f"{block}/{build_name}: no cocotb test ran"
    assert num_failed == 0, f"{block}/{build_name}: {num_failed} of {num_tests} cocotb tests failed"
    assert coverage_file.is_file(), f"{block}/{build_name}: the simulation wrote no {COVERAGE_FILE}"
    return num_tests


PARAMS_ENV = "DSP_PARAMS"
SET_ENV = "DSP_SET"


def run_param_set(block, toplevel, sources, test_module, set_name, params, build_prefix,
                  seed=None, testcase=None):
    """Build one named parameter set of `toplevel` and run `test_module` on it.

    The cocotb module reads the set back with dspbench.env_params() and dspbench.env_set_name();
    the build lands in <build>/sim/<block>/<build_prefix>_<set_name>, and without `seed` the
    simulator seed is derived from the set name.
    """
    if seed is None:
        seed = zlib.crc32(set_name.encode()) & 0x7FFFFFFF
    return run_cocotb(block, toplevel, sources, test_module, f"{build_prefix}_{set_name}",
                      params, seed=seed, testcase=testcase,
                      extra_env={PARAMS_ENV: json.dumps(params), SET_ENV: set_name})
