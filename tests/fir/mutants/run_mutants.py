"""Mutation check of the FIR core: apply each one-line RTL fault of mutants.tsv to a copy of the
tree and run the test that must catch it.

Every mutant is a deliberate test bug. It is applied only to a copy in <build>/mutants/<id>/
(<build> is build/ unless DSP_BUILD_DIR names another), never to the product. A row's file is
relative to rtl/fir/, so a line of a shared cell is ../common/<cell>.v. Each named test first runs once on an unmutated copy and must pass there. A mutant
is killed when its test fails in simulation (a testbench assertion or scoreboard mismatch, a bound
checker's assertion or the cycle watchdog); a build error, a crash or a wall-clock time-out makes
it invalid, which is no kill. The check fails unless every mutant is killed or is listed as
waived (at most two, each with a reason) and survives as stated.

`--candidates` prints the lines the mutants were drawn from (see the table's header).
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
RTL_DIR = REPO / "rtl" / "fir"
TABLE = HERE / "mutants.tsv"
BUILD_ENV = "DSP_BUILD_DIR"


def build_root():
    """The build folder: DSP_BUILD_DIR (absolute or relative to the repository) or build/."""
    value = os.environ.get(BUILD_ENV, "")
    if not value:
        return REPO / "build"
    path = Path(value)
    return path if path.is_absolute() else REPO / path


WORK = build_root() / "mutants"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "expect", "note"]
KINDS = ("control", "datapath")
EXPECTS = ("killed", "waived")
MUTANTS_PER_KIND = 15
MAX_WAIVED = 2
# Wall-clock limit of one mutant run: a multiple of its test's unmutated run, plus a margin.
TIMEOUT_FACTOR = 4
TIMEOUT_MARGIN_S = 120
BASELINE_TIMEOUT_S = 1800
CHECKER_MESSAGE = "Assertion failed"  # Verilator, on a failing bound-checker assertion
WATCHDOG = re.compile(r"watchdog( expired|: .* exceeded)")  # unitbench, top-level testbench
PREMATURE_END = "simulation ended prematurely"  # cocotb, when the simulator stopped
# A failing cocotb test names the Python exception that ended it.
TEST_ASSERTION = re.compile(r"^\s*AssertionError\b")

# Candidate lines: statements in the unit RTL. Not candidates: fir_top.v (wiring only), the
# module header (parameters and ports), comments, blank lines, `include, constant and
# variable declarations (localparam, parameter, genvar, integer, wire/reg without an
# assignment, with their continuation lines), lint sinks for unused bits, always headers,
# instance headers and lines of block keywords or punctuation only (begin, end, else,
# endcase, default:, generate, `);`).
DECLARATION = re.compile(r"^(localparam|parameter|genvar|integer)\b")
NET_DECLARATION = re.compile(r"^(wire|reg)\b")
LINT_SINK = re.compile(r"^(wire|assign)\b[^=]*unused\w*\s*=")
INSTANCE_HEADER = re.compile(r"^(\w+\s+#\(|\)\s+\w+\s+\()$")
BLOCK_KEYWORDS = re.compile(r"^((begin|end|else|endcase|generate|endgenerate|endmodule|default\s*:)"
                            r"\s*(:\s*\w+)?\s*)+$|^[();,]+$")


def code_of(text):
    """A source line without its comment and surrounding blanks."""
    return text.split("//", 1)[0].strip()


def candidate_lines():
    """The candidate lines of every unit file as (file name, line number, stripped text)."""
    rows = []
    for path in sorted(RTL_DIR.glob("*.v")):
        if path.name == "fir_top.v":
            continue
        in_header = False
        in_excluded_statement = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = code_of(text)
            if code.startswith("module "):
                in_header = True
            if in_header:
                in_header = code != ");"
                continue
            if in_excluded_statement:
                in_excluded_statement = not code.endswith(";")
                continue
            if not code or code.startswith("`"):
                continue
            declaration = DECLARATION.match(code) or (NET_DECLARATION.match(code) and "=" not in code)
            if declaration or LINT_SINK.match(code):
                in_excluded_statement = not code.endswith(";")
                continue
            if code.startswith("always @") or INSTANCE_HEADER.match(code) or BLOCK_KEYWORDS.match(code):
                continue
            rows.append((path.name, number, text.strip()))
    return rows


def read_table():
    """The mutant rows of the table, checked for shape; raises on any malformed row."""
    rows = []
    with TABLE.open(newline="") as table:
        lines = [line for line in table if line.strip() and not line.startswith("#")]
    reader = csv.reader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    header = next(reader)
    if header != COLUMNS:
        raise ValueError(f"{TABLE.name}: header {header}, expected {COLUMNS}")
    for fields in reader:
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{TABLE.name}: row {fields[:1]} has {len(fields)} fields")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        if row["kind"] not in KINDS or row["expect"] not in EXPECTS:
            raise ValueError(f"{row['id']}: bad kind or expect")
        if row["old"] == row["new"]:
            raise ValueError(f"{row['id']}: new text equals old text")
        if row["expect"] != "killed" and not row["note"].strip():
            raise ValueError(f"{row['id']}: {row['expect']} without a reason")
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        raise ValueError(f"{TABLE.name}: duplicate ids")
    return rows


def table_problems(rows):
    """What keeps the table from meeting the mutant plan (counts, waivers)."""
    problems = []
    for kind in KINDS:
        count = sum(row["kind"] == kind for row in rows)
        if count != MUTANTS_PER_KIND:
            problems.append(f"{count} {kind} mutants, expected {MUTANTS_PER_KIND}")
    waived = sum(row["expect"] == "waived" for row in rows)
    if waived > MAX_WAIVED:
        problems.append(f"{waived} waived mutants, at most {MAX_WAIVED}")
    return problems


def copy_tree(dest):
    """A fresh copy of the repository's rtl/ and tests/ in dest."""
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", ".pytest_cache")
    for folder in ("rtl", "tests"):
        shutil.copytree(REPO / folder, dest / folder, ignore=ignore)


def mutate(row, tree):
    """Replace the row's old text by its new text on its line of the copy in tree."""
    path = tree / "rtl" / "fir" / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = row["line"] - 1
    if not 0 <= index < len(lines) or lines[index].strip() != row["old"]:
        raise ValueError(f"{row['id']}: old text not found on {row['file']}:{row['line']}")
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def one_line(text, limit=160):
    """A message on one line, cut to `limit` characters."""
    return " ".join(text.split())[:limit]


def simulation_verdict(tree):
    """How a failed run failed in simulation: (cause, message), or None when no check failed.

    The causes are the cycle watchdog, a bound checker's assertion and a testbench assertion
    (scoreboard or directed check). A checker's $stop may abort the simulator before cocotb
    writes its results, so the simulation log is read as well as the results file.
    """
    for sim_log in sorted((tree / "build").rglob("sim.log")):
        build_dir = sim_log.parent
        log_lines = sim_log.read_text(errors="replace").splitlines()
        messages = []
        results = build_dir / "results.xml"
        if results.is_file():
            messages = [failure.get("message", "") for failure in ElementTree.parse(results).iter("failure")]
        for message in messages + log_lines:
            if WATCHDOG.search(message):
                return "cycle watchdog", one_line(message)
        for line in log_lines:
            if CHECKER_MESSAGE in line:
                return "checker", one_line(line)
        for message in messages:
            if PREMATURE_END not in message:
                return "test", one_line(message)
        for line in log_lines:
            if TEST_ASSERTION.search(line):
                return "test", one_line(line)
    return None


def run_test(tree, test, timeout_s, log_name):
    """Run one pytest node in tree: (outcome, detail, seconds).

    outcome is "passed", "failed" (in simulation) or "invalid" (time-out, build error, crash).
    """
    log_path = tree / log_name
    start = time.monotonic()
    # Each copy's simulations land in the copy's own build folder, where the verdict looks.
    env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
    env[BUILD_ENV] = str(tree / "build")
    with log_path.open("w") as log:
        process = subprocess.Popen([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", test],
                                   cwd=tree, stdout=log, stderr=subprocess.STDOUT, env=env,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout_s)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "invalid", f"wall-clock time-out after {timeout_s:.0f} s", time.monotonic() - start
    seconds = time.monotonic() - start
    if code == 0:
        return "passed", "", seconds
    verdict = simulation_verdict(tree)
    if verdict is None:
        return "invalid", f"pytest exit {code} without a failing check (build error or crash), see {log_path}", seconds
    cause, message = verdict
    return "failed", f"{cause}: {message}", seconds


def run_baseline(tests, jobs):
    """Run each named test once on an unmutated copy: {test: seconds}; raises if one fails."""
    tree = WORK / "baseline"
    copy_tree(tree)
    durations = {}
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, tree, test, BASELINE_TIMEOUT_S, f"pytest_{index}.log"): test
                   for index, test in enumerate(tests)}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            outcome, detail, seconds = future.result()
            print(f"baseline {outcome:7s} {seconds:6.1f} s  {test}", flush=True)
            durations[test] = seconds
            if outcome != "passed":
                failed.append(f"{test}: {outcome} {detail}")
    if failed:
        raise RuntimeError("unmutated tree fails: " + "; ".join(failed))
    return durations


def run_mutant(row, timeout_s):
    """Apply one mutant to a fresh copy and run its test: (row, status, detail, seconds)."""
    tree = WORK / row["id"]
    copy_tree(tree)
    mutate(row, tree)
    outcome, detail, seconds = run_test(tree, row["test"], timeout_s, "pytest.log")
    status = {"failed": "killed", "passed": "survived"}.get(outcome, "invalid")
    return row, status, detail, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--candidates", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at a time")
    parser.add_argument("--only", nargs="*", default=None, help="run only these mutant ids")
    args = parser.parse_args()
    if args.candidates:
        for name, number, text in candidate_lines():
            print(f"{name}:{number}:{text}")
        return 0

    rows = read_table()
    problems = table_problems(rows)
    selected = [row for row in rows if args.only is None or row["id"] in args.only]
    unknown = set(args.only or []) - {row["id"] for row in rows}
    if unknown:
        raise ValueError(f"no such mutant: {sorted(unknown)}")
    # Every substitution must apply before anything runs.
    check_tree = WORK / "apply_check"
    for row in selected:
        copy_tree(check_tree)
        mutate(row, check_tree)
    shutil.rmtree(check_tree)

    started = time.monotonic()
    tests = sorted({row["test"] for row in selected})
    durations = run_baseline(tests, args.jobs)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, row,
                               TIMEOUT_FACTOR * durations.get(row["test"], 0.0) + TIMEOUT_MARGIN_S)
                   for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail, seconds = future.result()
            results.append((row, status, detail, seconds))
            print(f"{row['id']:4s} {status:10s} {seconds:6.1f} s  {row['test']}  {detail}", flush=True)

    results.sort(key=lambda result: [row["id"] for row in rows].index(result[0]["id"]))
    report = WORK / "results.tsv"
    with report.open("w") as out:
        out.write("id\tkind\tstatus\texpect\tseconds\ttest\tdetail\n")
        for row, status, detail, seconds in results:
            out.write(f"{row['id']}\t{row['kind']}\t{status}\t{row['expect']}\t{seconds:.1f}\t"
                      f"{row['test']}\t{detail}\n")
    for row, status, detail, _ in results:
        if status == "killed":
            continue
        if row["expect"] == "waived" and status == "survived":
            continue
        problems.append(f"{row['id']} {status} ({row['expect']} expected): {detail}")
    counts = {}
    for _, status, _, _ in results:
        counts[status] = counts.get(status, 0) + 1
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutants: {summary} in {time.monotonic() - started:.0f} s; report {report}")
    for problem in problems:
        print("mutants: FAIL " + problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
