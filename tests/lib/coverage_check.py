"""Line and branch coverage of a unit of the repository (a block, or the shared cells) from the
coverage.dat files and the pytest report that `make test` left.

verilator_coverage merges the simulations' files. The points of rtl/<unit>/*.v are kept (checkers
and testbench dropped) and the exclusions taken out; each point's instance path and module page
are set to its file's name, so that verilator_coverage merges every instance, parameter set and
test of a source line into one point, reports each file as one design unit and annotates the
sources. A block's points come from its own simulations, the shared cells' from every
simulation. Fails when the data are missing or older than a source they depend on, below the
threshold for line or branch points in total, on anything it cannot parse, when a pytest case of
the unit did not pass, and, for a unit with a cover-point test, unless that test ran and passed
in every top-level simulation.
"""

import argparse
import json
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
THRESHOLD_PERCENT = 90.0
COVER_TYPES = ("line", "branch")
TOP_PYTEST_CASE = "test_top_sim"
COMMON_UNIT = "common"
NOT_PASSED = ("failure", "error", "skipped")
DATA_HEADER = "# SystemC::Coverage-3"
# A point of a coverage.dat: C '<\x01key\x02value>...' count
POINT_LINE = re.compile(r"^C '((?:\x01[^\x01\x02']+\x02[^\x01\x02']*)+)' (\d+)$")
POINT_KEYS = ("f", "l", "t", "o")
# An exclusion: <file>:<line> <type>:<comment> <reason>
EXCLUSION_LINE = re.compile(
    r"^(rtl/[a-z]+/[A-Za-z0-9_]+\.v):(\d+)\s+(line|branch):([A-Za-z0-9_]+)\s+(\S.*)$")
FIGURE = r"([a-z_]+)\s*: +([0-9.]+)% \(\s*(\d+)/\s*(\d+)\)$"
REPORT_TOTAL = re.compile(r"^  " + FIGURE)
REPORT_FIGURE = re.compile(r"^    " + FIGURE)
REPORT_UNIT = re.compile(r"^  ([A-Za-z_][A-Za-z0-9_$]*)$")
SUMMARY, HIERARCHY, DESIGN_UNITS = (
    "Coverage Summary:", "Hierarchy Coverage Summary:", "Design Unit Coverage Summary:")
ANNOTATION_SUMMARY = re.compile(
    r"^  lines with all attached points covered : +([0-9.]+)% +\(\s*(\d+)/\s*(\d+)\)$", re.MULTILINE)


class CoverageError(Exception):
    """Anything that stops the check from giving its figures: the check fails."""


def run_tool(command):
    try:
        result = subprocess.run(command, capture_output=True, text=True, check=False)
    except FileNotFoundError as error:
        raise CoverageError(f"cannot run {command[0]}: {error}") from error
    if result.returncode != 0:
        raise CoverageError(
            f"{' '.join(command)} failed ({result.returncode}):\n{result.stdout}{result.stderr}")
    return result.stdout


def parse_points(data_file):
    """(keys, count) of every point of a coverage.dat; any other line is an error."""
    lines = data_file.read_text().splitlines()
    if not lines or lines[0] != DATA_HEADER:
        raise CoverageError(f"{data_file}: not a Verilator coverage file")
    points = []
    for number, text in enumerate(lines[1:], start=2):
        match = POINT_LINE.match(text)
        if not match:
            raise CoverageError(f"{data_file}:{number}: cannot parse {text!r}")
        keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:])
        absent = [key for key in POINT_KEYS if key not in keys]
        if absent:
            raise CoverageError(f"{data_file}:{number}: point without {absent}")
        points.append((keys, int(match.group(2))))
    return points


def point_text(keys, count):
    return "C '" + "".join(f"\x01{key}\x02{value}" for key, value in keys.items()) + f"' {count}"


def rtl_file_of(keys, rtl_dir):
    """rtl/<unit>/<name>.v for a point of the unit's RTL, None for anything else."""
    path = Path(keys["f"]).resolve()
    if path.parent == rtl_dir and path.suffix == ".v":
        return path.relative_to(REPO).as_posix()
    return None


def read_exclusions(exclusion_file):
    exclusions = []
    for number, text in enumerate(exclusion_file.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = EXCLUSION_LINE.match(text.strip())
        if not match:
            raise CoverageError(
                f"{exclusion_file}:{number}: not '<rtl file>:<line> <type>:<comment> <reason>'")
        path, line, cover_type, comment, reason = match.groups()
        if not (REPO / path).is_file():
            raise CoverageError(f"{exclusion_file}:{number}: {path} does not exist")
        exclusions.append({"where": f"{path}:{line}", "type": cover_type, "comment": comment,
                           "reason": reason, "source": f"{exclusion_file.name}:{number}", "points": 0})
    return exclusions


def rtl_points(points, exclusions, rtl_dir):
    """Points of the unit's RTL that are not excluded, named by their file. An exclusion must
    match points, and only points that no simulation hit."""
    kept = []
    for keys, count in points:
        path = rtl_file_of(keys, rtl_dir)
        if path is None:
            continue
        if keys["t"] not in COVER_TYPES:
            raise CoverageError(f"unexpected coverage type {keys['t']!r} at {path}:{keys['l']}")
        matched = [entry for entry in exclusions
                   if entry["where"] == f"{path}:{keys['l']}" and entry["type"] == keys["t"]
                   and entry["comment"] == keys["o"]]
        for entry in matched:
            if count:
                raise CoverageError(
                    f"{entry['source']}: excludes {entry['where']} {entry['type']}:{entry['comment']},"
                    f" hit {count} times in {keys.get('h', '?')}")
            entry["points"] += 1
        if not matched:
            stem = Path(path).stem
            keys["page"] = f"v_{keys['t']}/{stem}"
            keys["h"] = stem
            kept.append(point_text(keys, count))
    stale = [entry["source"] for entry in exclusions if entry["points"] == 0]
    if stale:
        raise CoverageError(f"exclusions matching no coverage point: {', '.join(stale)}")
    if not kept:
        raise CoverageError(f"no coverage point of {rtl_dir.relative_to(REPO)}/*.v in the simulations' data")
    return kept


def parse_report(report):
    """Totals {type: (hit, total)} and {design unit: {type: (hit, total)}} from
    verilator_coverage --report summary,hier."""
    totals = {}
    units = {}
    section = None
    unit = None
    for text in report.splitlines():
        if text in (SUMMARY, HIERARCHY, DESIGN_UNITS):
            section = text
            unit = None
            continue
        total = REPORT_TOTAL.match(text)
        figure = REPORT_FIGURE.match(text)
        named = REPORT_UNIT.match(text)
        if section == SUMMARY and total:
            totals[total.group(1)] = (int(total.group(3)), int(total.group(4)))
        elif section == HIERARCHY and (figure or named):
            continue
        elif section == DESIGN_UNITS and named:
            unit = named.group(1)
            units[unit] = {}
        elif section == DESIGN_UNITS and figure and unit is not None:
            units[unit][figure.group(1)] = (int(figure.group(3)), int(figure.group(4)))
        else:
            raise CoverageError(f"verilator_coverage report: cannot parse {text!r}")
    if not units or any(cover_type not in totals for cover_type in COVER_TYPES):
        raise CoverageError("verilator_coverage report lacks the totals or the design unit figures")
    for cover_type in COVER_TYPES:
        unit_sum = tuple(sum(figures.get(cover_type, (0, 0))[index] for figures in units.values())
                         for index in (0, 1))
        if unit_sum != totals[cover_type]:
            raise CoverageError(f"{cover_type}: the design units add up to {unit_sum}, "
                                f"the total is {totals[cover_type]}")
    return totals, units


def passed(case):
    return not any(child.tag in NOT_PASSED for child in case)


def check_fresh(junit, unit):
    """The pytest report exists and is newer than every source the unit's figures rest on."""
    if not junit.is_file():
        raise CoverageError(f"{junit} is missing: make test did not run")
    folders = [REPO / "rtl" / unit, REPO / "rtl" / COMMON_UNIT, REPO / "tests" / unit,
               REPO / "tests" / "lib"]
    report_time = junit.stat().st_mtime
    for folder in folders:
        for path in folder.rglob("*"):
            if path.is_file() and "__pycache__" not in path.parts and path.stat().st_mtime > report_time:
                raise CoverageError(f"stale data: {path.relative_to(REPO)} changed after the test run")


def unit_cases(junit, unit):
    """The pytest cases of the unit's test folder; each must have passed."""
    prefix = f"tests.{unit}."
    cases = [case for case in ElementTree.parse(junit).getroot().iter("testcase")
             if case.get("classname", "").startswith(prefix)]
    if not cases:
        raise CoverageError(f"no pytest case of tests/{unit} in {junit}: make test did not run them")
    for case in cases:
        if not passed(case):
            raise CoverageError(f"pytest case {case.get('classname')}::{case.get('name')} did not pass")
    return cases


def check_cover_points(cases, sim_dirs, cover_test):
    """In each top-level simulation the cover-point test ran and passed with every required cover
    point hit. Returns (simulation, cover counts) pairs."""
    top_cases = sum(case.get("name", "").startswith(TOP_PYTEST_CASE + "[") for case in cases)
    if top_cases == 0:
        raise CoverageError(f"no {TOP_PYTEST_CASE} case ran")
    summaries = []
    for sim_dir in sim_dirs:
        for case in ElementTree.parse(sim_dir / "results.xml").getroot().iter("testcase"):
            if case.get("name") != cover_test:
                continue
            if not passed(case):
                raise CoverageError(f"{sim_dir.name}: {cover_test} did not pass")
            counts = json.loads((sim_dir / "top_results.json").read_text())["cover"]
            missed = [name for name, hits in counts.items() if hits == 0]
            if not counts or missed:
                raise CoverageError(f"{sim_dir.name}: cover points not hit: {missed or 'none recorded'}")
            summaries.append((sim_dir.name, counts))
    if len(summaries) != top_cases:
        raise CoverageError(f"{cover_test} ran in {len(summaries)} simulations, expected {top_cases}")
    return summaries


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure_cell(hit, total):
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"


def check_unit(unit, cover_test, junit, sim_root, out_dir):
    """Figures of one unit; True when it meets the threshold."""
    rtl_dir = REPO / "rtl" / unit
    check_fresh(junit, unit)
    cases = unit_cases(junit, unit)
    pattern = "*/*/results.xml" if unit == COMMON_UNIT else f"{unit}/*/results.xml"
    sim_dirs = sorted(path.parent for path in sim_root.glob(pattern))
    if not sim_dirs:
        raise CoverageError(f"{unit}: no simulation results under {sim_root}")
    summaries = check_cover_points(cases, sim_dirs, cover_test) if cover_test else []
    missing = [path.name for path in sim_dirs if not (path / "coverage.dat").is_file()]
    if missing:
        raise CoverageError(f"simulations without coverage.dat: {missing}")
    out_dir.mkdir(parents=True, exist_ok=True)
    merged = out_dir / "merged.dat"
    run_tool(["verilator_coverage", "--write", str(merged)]
             + [str(path / "coverage.dat") for path in sim_dirs])

    exclusion_file = REPO / "tests" / unit / "coverage" / "exclusions.txt"
    exclusions = read_exclusions(exclusion_file)
    named_points = out_dir / "rtl_points.dat"
    named_points.write_text(
        "\n".join([DATA_HEADER] + rtl_points(parse_points(merged), exclusions, rtl_dir)) + "\n")
    rtl_data = out_dir / "rtl.dat"
    run_tool(["verilator_coverage", "--write", str(rtl_data), str(named_points)])
    report = run_tool(["verilator_coverage", "--report", "summary,hier", str(rtl_data)])
    (out_dir / "report.txt").write_text(report)
    totals, units = parse_report(report)
    annotate_dir = out_dir / "annotate"
    # A point hit once is covered, as in the report (the annotation's own default minimum is 10).
    annotation = run_tool(["verilator_coverage", "--annotate", str(annotate_dir), "--annotate-all",
                           "--annotate-min", "1", "--annotate-points", str(rtl_data)])
    source_lines = ANNOTATION_SUMMARY.search(annotation)
    if not source_lines:
        raise CoverageError(f"verilator_coverage --annotate printed no annotation summary:\n{annotation}")

    rtl_files = sorted(path.relative_to(REPO).as_posix() for path in rtl_dir.glob("*.v"))
    unknown = sorted(set(units) - {Path(path).stem for path in rtl_files})
    if unknown:
        raise CoverageError(f"design units without an rtl/{unit} file of their name: {unknown}")

    print(f"coverage {unit}: {len(sim_dirs)} simulations merged; {len(exclusions)} exclusions "
          f"({sum(entry['points'] for entry in exclusions)} points of the simulations)")
    print(f"{'file':<32} {'line points':>18} {'branch points':>18}")
    for path in rtl_files:
        figures = units.get(Path(path).stem)
        if not figures:
            print(f"{path:<32} {'no coverage point':>18}")
            continue
        cells = [figure_cell(*figures.get(cover_type, (0, 0))) for cover_type in COVER_TYPES]
        print(f"{path:<32} {cells[0]:>18} {cells[1]:>18}")
    cells = [figure_cell(*totals[cover_type]) for cover_type in COVER_TYPES]
    print(f"{'total':<32} {cells[0]:>18} {cells[1]:>18}")
    print(f"source lines with every point covered: {source_lines.group(2)}/{source_lines.group(3)} "
          f"{source_lines.group(1)}%")
    for entry in exclusions:
        print(f"excluded {entry['where']} {entry['type']}:{entry['comment']}: {entry['reason']}")
    for sim_name, counts in summaries:
        print(f"cover points {sim_name}: " + ", ".join(f"{name} {hits}" for name, hits in counts.items()))
    for keys, count in parse_points(rtl_data):
        if count == 0:
            print(f"missed {rtl_file_of(keys, rtl_dir)}:{keys['l']} {keys['t']}:{keys['o']}")
    print(f"annotated sources: {annotate_dir}")

    failed = [cover_type for cover_type in COVER_TYPES
              if totals[cover_type][1] == 0 or percent(*totals[cover_type]) < THRESHOLD_PERCENT]
    if failed:
        print(f"coverage {unit}: FAIL, {' and '.join(failed)} points below {THRESHOLD_PERCENT:.0f}% in total")
        return False
    print(f"coverage {unit}: PASS, line and branch points at or above {THRESHOLD_PERCENT:.0f}% in total")
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--junit", type=Path, required=True, help="pytest report of make test")
    parser.add_argument("--sim", type=Path, required=True, help="simulation build folder")
    parser.add_argument("--out", type=Path, required=True, help="coverage output folder")
    parser.add_argument("--unit", action="append", required=True,
                        help="unit[:cover test], e.g. fir:test_cover_summary or common:")
    args = parser.parse_args()
    results = []
    for spec in args.unit:
        unit, _, cover_test = spec.partition(":")
        results.append(check_unit(unit, cover_test, args.junit.resolve(), args.sim.resolve(),
                                  args.out.resolve() / unit))
    return 0 if all(results) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError, KeyError, ElementTree.ParseError) as error:
        print(f"coverage: FAIL, {error}", file=sys.stderr)
        sys.exit(1)
