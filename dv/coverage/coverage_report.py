#!/usr/bin/env python3
# ============================================================================
# coverage_report.py  Merge, report and judge line and branch coverage
# ============================================================================

import argparse
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from fnmatch import fnmatch
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
RTL = REPO / "rtl"
COVER_PLAN = Path(__file__).resolve().with_name("cover_points.tsv")
EXCLUSIONS = Path(__file__).resolve().with_name("exclusions.vlt")
EXPECTED_FAILURES = REPO / "dv" / "expected_failures.txt"
LARGEST_HOLES = 15
PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial|final|function|task)\b")


class CoverageError(RuntimeError):
    pass


# ============================================================================
# Inputs
# ============================================================================


def listed_sources():
    """Every source under rtl/ but the macro models, as the build lists must hold."""
    sources = {path.resolve() for path in RTL.rglob("*.sv") if "macros" not in path.relative_to(RTL).parts}
    if not sources:
        raise CoverageError(f"no sources under {RTL}")
    return sources


def is_unit(path):
    """A source that declares a module, as against a package."""
    return re.search(r"^\s*module\b", strip_comments(path.read_text()), re.MULTILINE) is not None


def strip_comments(text):
    """Comments blanked, strings and line breaks kept, so line numbers still hold."""
    def blank(match):
        if match.group(0).startswith('"'):
            return match.group(0)
        return re.sub(r"[^\n]", " ", match.group(0))
    return re.sub(r'"(?:\\.|[^"\\\n])*"|//[^\n]*|/\*.*?\*/', blank, text, flags=re.DOTALL)


def compiled_sources(builds):
    """Sources that the simulator read, from the dependency file of each build."""
    sources = set()
    dependency_files = list(builds.glob("*/V*__ver.d"))
    if not dependency_files:
        raise CoverageError(f"no build records in {builds}")
    for dependency_file in dependency_files:
        _, _, inputs = dependency_file.read_text().partition(" : ")
        sources.update(Path(word).resolve() for word in inputs.split() if word.endswith(".sv"))
    return sources


def read_exclusions():
    """File pattern and line range of every coverage_off rule, None for a whole file."""
    if not EXCLUSIONS.is_file():
        raise CoverageError(f"{EXCLUSIONS} is missing")
    rules = []
    for number, line in enumerate(strip_comments(EXCLUSIONS.read_text()).splitlines(), 1):
        line = line.strip()
        if not line or line == "`verilator_config":
            continue
        match = re.fullmatch(r'coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?)?', line)
        if match is None:
            raise CoverageError(f"{EXCLUSIONS}:{number}: line not understood: {line[:80]}")
        pattern, first, last = match.groups()
        lines = None if first is None else set(range(int(first), int(last or first) + 1))
        rules.append((pattern, lines))
    return rules


def uncounted_code(path, rules):
    """Lines of procedural code in a source that no exclusion switches off."""
    excluded = set()
    for pattern, lines in rules:
        if fnmatch(str(path), pattern):
            if lines is None:
                return []
            excluded |= lines
    text = strip_comments(path.read_text())
    return [number for number, line in enumerate(text.splitlines(), 1)
            if PROCEDURAL.search(line) and number not in excluded]


def merge(coverage_dir):
    data_files = sorted((coverage_dir / "data").glob("*.dat"))
    if not data_files:
        raise CoverageError(f"no coverage data in {coverage_dir / 'data'}")
    if shutil.which("verilator_coverage") is None:
        raise CoverageError("verilator_coverage is not on PATH")

    merged = coverage_dir / "merged.dat"
    annotated = coverage_dir / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    commands = [
        ["verilator_coverage", "--write", str(merged)] + [str(path) for path in data_files],
        ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    ]
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise CoverageError(f"{' '.join(command[:2])} failed: {result.stderr.strip()}")
    return merged, len(data_files)


# ============================================================================
# Coverage points
# ============================================================================


def expand_spans(spans, line):
    """Source lines of a point, from its span field such as 10-12,16."""
    numbers = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers or {line}


def read_points(merged):
    """Per-file line hits and branch hits, summed over every instance.

    The point type of the simulator decides: line points are blocks and case
    items, branch points are the arms of if and ?: statements. The same arm
    in another instance or build has the same file, line, span and name, so
    it is counted once.
    """
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    for record in merged.read_text(errors="replace").splitlines():
        if record.startswith("#") or not record.strip():
            continue
        if not record.startswith("C '"):
            raise CoverageError(f"{merged}: line not understood: {record[:80]}")
        key, _, count = record[3:].rpartition("' ")
        fields = dict(field.split("\x02", 1) for field in key.split("\x01") if field)
        try:
            source = Path(fields["f"]).resolve()
            line = int(fields["l"])
            kind = fields["t"]
            hits = int(count)
        except (KeyError, ValueError) as error:
            raise CoverageError(f"{merged}: point not understood: {record[:80]}") from error
        spans = fields.get("S", "")
        for number in expand_spans(spans, line):
            lines[source][number] += hits
        if kind == "branch":
            branches[source][(line, spans, fields.get("o", ""))] += hits
        elif kind != "line":
            raise CoverageError(f"{merged}: point of type {kind} not expected: {record[:80]}")
    return lines, branches


def holes(line_hits):
    """Runs of consecutive unhit lines, largest first."""
    runs = []
    start = previous = None
    for number in sorted(line_hits):
        if line_hits[number] == 0:
            if start is not None and number == previous + 1:
                previous = number
                continue
            if start is not None:
                runs.append((start, previous))
            start = previous = number
        elif start is not None:
            runs.append((start, previous))
            start = previous = None
    if start is not None:
        runs.append((start, previous))
    return sorted(runs, key=lambda run: (run[0] - run[1], run[0]))


def percent(hit, found):
    return 100.0 * hit / found if found else 0.0


def figure(hit, found):
    if not found:
        return f"{'none':>18}"
    return f"{hit:>5}/{found:<5} {percent(hit, found):5.1f}%"


# ============================================================================
# Cover points of the verification plan
# ============================================================================


def read_cover_plan():
    """Events that the tests must reach, as point, pattern and event text."""
    plan = []
    for number, line in enumerate(COVER_PLAN.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "point":
            continue
        if len(fields) != 2 or not re.fullmatch(r"C\d+", fields[0]):
            raise CoverageError(f"{COVER_PLAN}:{number}: expected a point and an event pattern")
        plan.append((fields[0], re.compile(fields[1])))
    if not plan:
        raise CoverageError(f"{COVER_PLAN} lists no cover point")
    return plan


def read_cover_counts(coverage_dir):
    counts = defaultdict(int)
    files = list((coverage_dir / "cover").glob("*.tsv"))
    if not files:
        raise CoverageError(f"no cover counts in {coverage_dir / 'cover'}")
    for path in files:
        for line in path.read_text().splitlines():
            event, _, count = line.rpartition("\t")
            if not event or not count.isdigit():
                raise CoverageError(f"{path}: line not understood: {line[:80]}")
            counts[event] += int(count)
    return counts


def known_cover_misses():
    """Cover points listed in the expected failures, each with its known issue."""
    known = {}
    issues_file = REPO / "doc" / "known_issues.rst"
    issues = set(re.findall(r"^\s*\*\s+-\s+(K\d+)\s*$", issues_file.read_text(), re.MULTILINE))
    if EXPECTED_FAILURES.is_file():
        for line in EXPECTED_FAILURES.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2 and fields[0].startswith("cover/"):
                if fields[1] not in issues:
                    raise CoverageError(f"{EXPECTED_FAILURES} lists {fields[0]} as {fields[1]}, "
                                        "which is not in the known-issues list")
                known[fields[0][len("cover/"):]] = fields[1]
    return known


def cover_point_report(coverage_dir):
    """Print the hits of every planned event, and return the events missed.

    A point listed in the expected failures is reported when missed, with
    its known issue, and does not fail the report.
    """
    plan = read_cover_plan()
    counts = read_cover_counts(coverage_dir)
    known = known_cover_misses()
    problems = []
    print()
    print(f"{'Point':<6} {'Event':<58} {'Hits':>8}")
    for point, pattern in plan:
        hits = sum(count for event, count in counts.items() if pattern.fullmatch(event))
        print(f"{point:<6} {pattern.pattern:<58} {hits:>8}")
        if hits == 0 and point in known:
            print(f"coverage: cover point {point} event '{pattern.pattern}' was not hit, listed as {known[point]}")
        elif hits == 0:
            problems.append(f"cover point {point} event '{pattern.pattern}' was not hit")
    planned = {point for point, _ in plan}
    for event in sorted(counts):
        if not any(pattern.fullmatch(event) for _, pattern in plan):
            problems.append(f"cover event '{event}' is not in {COVER_PLAN.name}")
        elif event.split(" ", 1)[0] not in planned:
            problems.append(f"cover event '{event}' names no planned point")
    return problems


# ============================================================================
# Report
# ============================================================================


def failed_tests(coverage_dir):
    results = coverage_dir / "tests.xml"
    if not results.is_file():
        raise CoverageError(f"{results} is missing, so the test run did not finish")
    failed = []
    count = 0
    for case in ElementTree.parse(results).iter("testcase"):
        count += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(f"{case.get('classname')}::{case.get('name')}")
    return count, failed


def runs_without_data(coverage_dir, builds):
    """Simulation runs of the last test run that wrote no coverage data."""
    labels = {folder.name for folder in builds.glob("*/runs/*") if folder.is_dir()}
    if not labels:
        raise CoverageError(f"no simulation runs in {builds}")
    return sorted(label for label in labels if not (coverage_dir / "data" / f"{label}.dat").is_file())


def report(coverage_dir, builds, minimum):
    merged, data_count = merge(coverage_dir)
    lines, branches = read_points(merged)
    tests, failed = failed_tests(coverage_dir)
    no_data = runs_without_data(coverage_dir, builds)

    sources = listed_sources()
    compiled = compiled_sources(builds)
    measured = {path for path in set(lines) | set(branches) if RTL in path.parents}
    missing = sorted(sources - compiled)
    without_points = sorted((sources & compiled) - measured)

    rules = read_exclusions()
    units = {path for path in sources if is_unit(path)}

    rows = []
    total = [0, 0, 0, 0]
    unit_problems = []
    for path in sorted(measured):
        name = path.relative_to(REPO)
        line_found = len(lines[path])
        line_hit = sum(1 for count in lines[path].values() if count)
        branch_found = len(branches[path])
        branch_hit = sum(1 for count in branches[path].values() if count)
        for index, value in enumerate((line_hit, line_found, branch_hit, branch_found)):
            total[index] += value
        below = []
        if path in units and line_found and percent(line_hit, line_found) < minimum:
            below.append(f"lines {percent(line_hit, line_found):.1f}%")
        if path in units and branch_found and percent(branch_hit, branch_found) < minimum:
            below.append(f"branches {percent(branch_hit, branch_found):.1f}%")
        if below:
            unit_problems.append(f"unit {name} is below {minimum}%: {', '.join(below)}")
        rows.append((name, line_hit, line_found, branch_hit, branch_found, bool(below)))

    # A unit without points passes only when it holds no procedural code
    # outside the exclusions, since otherwise its data is missing.
    for path in without_points:
        code = uncounted_code(path, rules)
        if path in units and code:
            unit_problems.append(f"unit {path.relative_to(REPO)} has no coverage points, although line "
                                 f"{code[0]} holds procedural code")

    print(f"coverage: {data_count} simulation runs merged, {tests} tests, {len(failed)} failed")
    for name in failed:
        print(f"coverage: failed test, its data is partial or absent: {name}")
    for name in no_data:
        print(f"coverage: run wrote no data: {name}")
    print()
    print(f"{'File':<44} {'Lines':>18} {'Branches':>18}")
    for name, line_hit, line_found, branch_hit, branch_found, below in rows:
        mark = "  below" if below else ""
        print(f"{str(name):<44} {figure(line_hit, line_found)} {figure(branch_hit, branch_found)}{mark}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    for path in without_points:
        print(f"{str(path.relative_to(REPO)):<44} {'no points':>18} {'no points':>18}")
    print(f"{'Total rtl/':<44} {figure(total[0], total[1])} {figure(total[2], total[3])}")
    print(f"Every module file is judged alone against {minimum}%, packages only in the total.")
    print("A module file without points must hold no procedural code outside the exclusions.")

    print()
    print("Largest uncovered line runs:")
    everything = []
    for path in measured:
        for first, last in holes(lines[path]):
            everything.append((last - first + 1, path.relative_to(REPO), first, last))
    for size, name, first, last in sorted(everything, key=lambda hole: (-hole[0], str(hole[1])))[:LARGEST_HOLES]:
        print(f"  {name}:{first}-{last} ({size} lines)")
    print(f"Annotated sources: {coverage_dir / 'annotated'}")

    problems = cover_point_report(coverage_dir)
    for path in missing:
        problems.append(f"{path.relative_to(REPO)} is under rtl/ but no test build read it")
    problems += unit_problems
    if line_percent < minimum:
        problems.append(f"line coverage {line_percent:.1f}% is below {minimum}%")
    if branch_percent < minimum:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {minimum}%")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True, help="coverage data folder")
    parser.add_argument("--builds", type=Path, required=True, help="simulation build folder")
    parser.add_argument("--minimum", type=float, required=True, help="lowest passing percentage")
    arguments = parser.parse_args()
    try:
        problems = report(arguments.data, arguments.builds, arguments.minimum)
    except (CoverageError, OSError, ValueError, ElementTree.ParseError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    if problems:
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
