"""Elaboration checks shared by every block: the RTL file list, the Verilator, slang, Yosys and
Icarus command lines with parameter overrides, and one tool run with a time-out.

A block's elaboration test keeps its own tables of illegal and legal parameter sets, its rule
names and its assertions; it asks this module only to run a tool on its top at one set. A tool
that is missing or does not finish in time fails the test, never skips it.
"""

import os
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
TOOLS = ["verilator", "slang", "yosys", "iverilog"]
DEFAULT_TIMEOUT_S = 120
VERILATOR_FLAGS = ("--lint-only", "-Wno-fatal")
IVERILOG_STD = "-g2005"


def _is_file_list(file_list):
    """True for a file list (.f) path; False for a sequence of source files named directly."""
    return isinstance(file_list, (str, os.PathLike))


def rtl_files(file_list):
    """Source paths of an RTL file list (relative to the repository root, one per line).

    `file_list` may also be a sequence of source paths, which is returned as it is.
    """
    if not _is_file_list(file_list):
        files = [str(path) for path in file_list]
        if not files:
            raise ValueError("no source files named")
        return files
    files = []
    for raw_line in (REPO / file_list).read_text().splitlines():
        line = raw_line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith(("-", "+")) or len(line.split()) != 1:
            raise ValueError(f"{file_list}: cannot parse line {raw_line!r}")
        files.append(line)
    if not files:
        raise ValueError(f"{file_list} lists no files")
    return files


def yosys_value(value):
    """chparam reads no minus sign: a negative value goes in as a signed 32-bit constant."""
    return f"32'sh{value & 0xFFFFFFFF:08X}" if value < 0 else str(value)


def set_id(params):
    """The pytest id of a parameter set: its overrides, or "defaults"."""
    return "-".join(f"{name}={value}" for name, value in params.items()) or "defaults"


def build_command(tool, top, file_list, include_dirs, params, *, verilator_flags=VERILATOR_FLAGS,
                  yosys_quiet=False, iverilog_std=IVERILOG_STD):
    """Command line that elaborates `top` with the given parameter overrides.

    `file_list` is a file list (.f) relative to the repository root, or a sequence of source
    files named directly; `include_dirs` are relative to the repository root too.
    """
    include_dirs = [str(directory) for directory in include_dirs]
    if _is_file_list(file_list):
        source_args = ["-f", str(file_list)]
    else:
        source_args = rtl_files(file_list)
    if tool == "verilator":
        overrides = [f"-G{name}={value}" for name, value in params.items()]
        return ["verilator", *verilator_flags, *[f"-I{d}" for d in include_dirs], *overrides,
                *source_args, "--top-module", top]
    if tool == "slang":
        overrides = []
        for name, value in params.items():
            overrides += ["-G", f"{name}={value}"]
        includes = []
        for directory in include_dirs:
            includes += ["-I", directory]
        return ["slang", *includes, *overrides, *source_args, "--top", top]
    if tool == "yosys":
        read = " ".join(["read_verilog", *[f"-I{d}" for d in include_dirs], *rtl_files(file_list)])
        script = f"{read}; "
        if params:
            sets = " ".join(f"-set {name} {yosys_value(value)}" for name, value in params.items())
            script += f"chparam {sets} {top}; "
        script += f"hierarchy -top {top} -check"
        return ["yosys", *(["-q"] if yosys_quiet else []), "-p", script]
    if tool == "iverilog":
        overrides = [f"-P{top}.{name}={value}" for name, value in params.items()]
        return ["iverilog", iverilog_std, *[f"-I{d}" for d in include_dirs], *overrides, "-s", top,
                "-o", os.devnull, *rtl_files(file_list)]
    raise ValueError(f"unknown tool {tool}")


def elaborate(tool, top, file_list, include_dirs, params, timeout_s=DEFAULT_TIMEOUT_S, **options):
    """Run one tool on `top` from the repository root; return (exit code, all output).

    `options` go to build_command (verilator_flags, yosys_quiet, iverilog_std). A tool that is
    not on PATH or runs past `timeout_s` fails the calling test.
    """
    if shutil.which(tool) is None:
        pytest.fail(f"{tool} is not on PATH: the elaboration check cannot run")
    command = build_command(tool, top, file_list, include_dirs, params, **options)
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(command, cwd=REPO, env=env, capture_output=True, text=True,
                                timeout=timeout_s, check=False)
    except subprocess.TimeoutExpired:
        pytest.fail(f"{tool} timed out after {timeout_s} s: {' '.join(command)}")
    return result.returncode, result.stdout + result.stderr
