#!/usr/bin/env python3
# ============================================================================
# run.py  Apply each mutant to a copy and run its test
# ============================================================================

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WORK = REPO / "build" / "mutants"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"
PROOFS = REPO / "dv" / "mutants" / "equivalence"
EXPECTED_FAILURES = REPO / "dv" / "expected_failures.txt"
MAX_WAIVERS = 2
# Seconds of each test module in the junit report of make test
TEST_SECONDS = {}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "kind", "test"]
COPIED = ("rtl", "dv", "formal", "doc", "include")

# Outcomes. Only a failed test kills, as reported by the simulation helpers
# of dv/ (SimTestFailure). A build error or a wall-clock time-out
# is no kill, and neither is a test that could not start.
KILLED = "killed"
SURVIVED = "survived"
BUILD_ERROR = "build error"
TIMEOUT = "time-out"
NOT_RUN = "not run"
LINE_GONE = "line gone"
WAIVED = "waived"
EQUIVALENT = "equivalent"


def read_table():
    body = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    if not body or body[0].split("\t") != COLUMNS:
        sys.exit(f"error: {TABLE} does not begin with the column line")
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        if None in row.values() or None in row:
            sys.exit(f"error: row {row.get('id')} of {TABLE} does not have {len(COLUMNS)} columns")
    return rows


def read_units(path):
    units = set()
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


def make_copy(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in COPIED:
        shutil.copytree(REPO / name, folder / name, ignore=ignore)


# ============================================================================
# Moved lines
# ============================================================================


def same_code(line, text):
    """Whether a line holds the text, whatever its spacing."""
    return line.split() == text.split()


def lines_holding(path, text):
    """Line numbers of a file that hold the given text, whatever the spacing."""
    if not path.is_file():
        return []
    return [number for number, line in enumerate(path.read_text().splitlines(), 1) if same_code(line, text)]


def committed_lines_holding(file_name, text):
    """Line numbers holding the text in the file as it was when the table was
    last committed, when the table's places were right; empty without git."""
    try:
        commit = subprocess.run(
            ["git", "log", "-1", "--format=%H", "--", str(TABLE.relative_to(REPO))],
            cwd=REPO, capture_output=True, text=True, check=True,
        ).stdout.strip()
        content = subprocess.run(
            ["git", "show", f"{commit}:{file_name}"], cwd=REPO, capture_output=True, text=True, check=True
        ).stdout
    except (OSError, subprocess.CalledProcessError):
        return []
    return [number for number, line in enumerate(content.splitlines(), 1) if same_code(line, text)]


def locate(row, shifts=()):
    """File and line that hold the row's old text now, or None if it is gone.

    A line whose text occurs several times in its file is taken by its rank
    among them when the file held as many when the table was committed, or
    else where the rows near it moved to, given as (old line, shift) pairs of rows whose text is unique in the
    file, or else nearest its old place. A line that left its file, as when
    a file is split, is looked for in the files of the same unit whose names
    begin like the old one, then in the rest of the unit, then anywhere
    under rtl/.
    """
    old_file = REPO / row["file"]
    old_line = int(row["line"])
    here = lines_holding(old_file, row["old"])
    if len(here) == 1 or old_line in here:
        return row["file"], here[0] if len(here) == 1 else old_line
    before = committed_lines_holding(row["file"], row["old"])
    if here and old_line in before and len(before) == len(here):
        return row["file"], here[before.index(old_line)]
    if here:
        expected = old_line
        if shifts:
            expected += min(shifts, key=lambda pair: (abs(pair[0] - old_line), pair[0]))[1]
        return row["file"], min(here, key=lambda number: (abs(number - expected), number))

    unit_folder = old_file.parent
    stem = old_file.stem
    rtl_files = sorted(path for path in (REPO / "rtl").rglob("*.sv") if path != old_file)
    groups = [
        [path for path in rtl_files if path.parent == unit_folder and path.stem.startswith(stem)],
        [path for path in rtl_files if path.parent == unit_folder],
        rtl_files,
    ]
    for group in groups:
        for path in group:
            found = lines_holding(path, row["old"])
            if found:
                return str(path.relative_to(REPO)), found[0]
    return None


def relocate(rows):
    """Give every row whose line moved its new place; return the moves.

    Rows whose text is unique in their file are placed first, and their
    shifts place the rows whose text occurs more than once.
    """
    shifts = {}
    for row in rows:
        here = lines_holding(REPO / row["file"], row["old"])
        if len(here) == 1:
            shifts.setdefault(row["file"], []).append((int(row["line"]), here[0] - int(row["line"])))

    moves = []
    for row in rows:
        place = locate(row, shifts.get(row["file"], ()))
        if place is None or place == (row["file"], int(row["line"])):
            continue
        moves.append((row["id"], f"{row['file']}:{row['line']}", f"{place[0]}:{place[1]}"))
        row["file"], row["line"] = place[0], str(place[1])
    return moves


def write_table(rows):
    """Rewrite the table rows in place, keeping its header."""
    header = [line for line in TABLE.read_text().splitlines() if line.startswith("#")]
    body = ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(header + body) + "\n")


# ============================================================================
# Runs
# ============================================================================


def apply_mutant(folder, row):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or not same_code(lines[index], row["old"]):
        return False
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return True


def failure_text(junit):
    """Failure and error messages of a junit report, or None without one."""
    if not junit.is_file():
        return None
    root = ElementTree.parse(junit).getroot()
    texts = []
    cases = 0
    for case in root.iter("testcase"):
        cases += 1
        for tag in ("failure", "error"):
            for element in case.iter(tag):
                texts.append((element.get("message") or "") + (element.text or ""))
    return cases, "\n".join(texts)


def run_test(folder, test, timeout):
    """Run one pytest node in the copy; return the outcome and a note."""
    junit = folder / "junit.xml"
    log = folder / "test.log"
    env = dict(os.environ, PYTHONPATH=str(folder / "dv"), GMB_COVERAGE="0")
    env.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    command = [
        sys.executable,
        "-m",
        "pytest",
        "-p",
        "no:cacheprovider",
        "-q",
        "-x",
        f"--junitxml={junit}",
        test,
    ]
    with log.open("w") as output:
        process = subprocess.Popen(
            command, cwd=folder, env=env, stdout=output, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return TIMEOUT, f"no result after {timeout} s"

    report = failure_text(junit)
    if status == 0:
        return SURVIVED, "test passed"
    if status != 1 or report is None:
        return NOT_RUN, f"pytest ended with status {status}, see {log}"
    cases, text = report
    if cases == 0:
        return NOT_RUN, "no test was collected"
    if "SimBuildError" in text:
        return BUILD_ERROR, f"see {log}"
    if "SimTestFailure" in text:
        return KILLED, "test failed"
    return NOT_RUN, f"the test stopped without a result, see {log}"


def read_waivers():
    """Waived survivors by id, each with its reason; at most two."""
    if not WAIVERS.is_file():
        return {}
    waivers = {}
    for line in WAIVERS.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        ident, _, reason = line.partition("\t")
        if not reason.strip():
            sys.exit(f"error: waiver {ident} in {WAIVERS} has no reason")
        waivers[ident.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"error: {WAIVERS} waives {len(waivers)} mutants, at most {MAX_WAIVERS} are allowed")
    return waivers


def read_known_survivors():
    """Rows listed in the expected failures, each with its known issue."""
    known = {}
    issues_file = REPO / "doc" / "known_issues.rst"
    issues = set(re.findall(r"^\s*\*\s+-\s+(K\d+)\s*$", issues_file.read_text(), re.MULTILINE))
    if EXPECTED_FAILURES.is_file():
        for line in EXPECTED_FAILURES.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2 and fields[0].startswith("mutants/"):
                if fields[1] not in issues:
                    sys.exit(f"error: {EXPECTED_FAILURES} lists {fields[0]} as {fields[1]}, "
                             f"which is not in the known-issues list")
                known[fields[0][len("mutants/"):]] = fields[1]
    return known


def prove_equivalent(folder, row, timeout):
    """Run the row's equivalence job, gold from rtl/ and gate from the mutated copy."""
    job = PROOFS / f"{row['id']}.eqy"
    work = WORK / f"{row['id']}-equivalence"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", work / "gold")
    shutil.copytree(folder / "rtl", work / "gate")
    shutil.copy(job, work / job.name)
    with (work / "eqy.log").open("w") as output:
        try:
            status = subprocess.run(
                ["eqy", "-j", "2", "-f", job.name], cwd=work, stdout=output, stderr=subprocess.STDOUT, timeout=timeout
            ).returncode
        except subprocess.TimeoutExpired:
            return False, f"equivalence job ran past {timeout} s"
    if status != 0:
        return False, f"equivalence job ended with status {status}, see {work / 'eqy.log'}"
    return True, f"proved equivalent by {job.relative_to(REPO)}"


def run_row(row, baseline, timeout):
    start = time.monotonic()
    folder = WORK / row["id"]
    make_copy(folder)
    if not baseline[row["test"]]:
        outcome, note = NOT_RUN, "the test fails without the mutant"
    elif not apply_mutant(folder, row):
        outcome, note = LINE_GONE, f"{row['file']}:{row['line']} no longer holds the old text"
    else:
        outcome, note = run_test(folder, row["test"], timeout)
        if outcome == SURVIVED and (PROOFS / f"{row['id']}.eqy").is_file():
            proved, proof_note = prove_equivalent(folder, row, timeout)
            outcome, note = (EQUIVALENT, proof_note) if proved else (SURVIVED, proof_note)
    return row, outcome, note, time.monotonic() - start


def run_baseline(test, timeout):
    # One baseline folder per run, so that runs side by side do not share one
    folder = WORK / (f"baseline-{os.getpid()}-" + re.sub(r"[^A-Za-z0-9]+", "-", test).strip("-"))
    make_copy(folder)
    outcome, note = run_test(folder, test, timeout)
    return test, outcome, note


def baseline_from_results(results, tests):
    """Pass or fail of each test file from the junit report of make test.

    A file passes when it ran at least one case and every case passed. A case
    listed in dv/expected_failures.txt (reported as skipped, "listed as K..")
    is left out, as the mutant run of the file, in which pytest marks it as an
    expected failure, leaves it out too.
    """
    cases = {}
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        module = (case.get("classname") or "").replace(".", "/")
        skipped = case.find("skipped")
        if skipped is not None and (skipped.get("message") or "").startswith("listed as K"):
            continue
        clean = not any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        cases.setdefault(module, []).append(clean)
        TEST_SECONDS[module] = TEST_SECONDS.get(module, 0.0) + float(case.get("time") or 0)
    baseline = {}
    for test in tests:
        module = test[:-3] if test.endswith(".py") else test
        matched = [clean for name, outcomes in cases.items() if module.endswith(name) for clean in outcomes]
        baseline[test] = bool(matched) and all(matched)
    return baseline


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help="file listing the units to run")
    parser.add_argument("--ids", nargs="*", help="row ids to run")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per test, s")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="rows run at once")
    parser.add_argument("--baseline-results", type=Path, help="junit report of make test, instead of baseline runs")
    parser.add_argument("--relocate", action="store_true", help="write moved lines into the table and stop")
    args = parser.parse_args()

    rows = read_table()
    moves = relocate(rows)
    for ident, old, new in moves:
        print(f"moved     {ident}: {old} is now {new}")
    if args.relocate:
        write_table(rows)
        print(f"mutants: {len(moves)} rows moved in {TABLE.relative_to(REPO)}")
        return

    waivers = read_waivers()
    known = read_known_survivors()
    if args.units:
        units = read_units(args.units)
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("error: no row of the mutant table is selected, so nothing was checked")

    # Each test must pass on the unchanged design first
    tests = sorted({row["test"] for row in rows})
    if args.baseline_results:
        if not args.baseline_results.is_file():
            sys.exit(f"error: {args.baseline_results} is missing")
        baseline = baseline_from_results(args.baseline_results, tests)
        for test in tests:
            print(f"baseline  {test}: {'passes' if baseline[test] else 'FAILS'} in {args.baseline_results}")
    else:
        baseline = {}
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for test, outcome, note in pool.map(lambda test: run_baseline(test, args.timeout), tests):
                baseline[test] = outcome == SURVIVED
                print(f"baseline  {test}: {'passes' if baseline[test] else 'FAILS, ' + outcome + ', ' + note}")

    # Rows of the slowest tests start first
    rows.sort(key=lambda row: -max([seconds for module, seconds in TEST_SECONDS.items()
                                    if row["test"][:-3].endswith(module)] + [0.0]))
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, note, seconds in pool.map(lambda row: run_row(row, baseline, args.timeout), rows):
            if outcome == SURVIVED and row["id"] in waivers:
                outcome, note = WAIVED, waivers[row["id"]]
            results.append((row, outcome, note, seconds))
            print(f"{row['id']:6} {row['unit']:12} {row['kind']:8} {outcome:12} {seconds:6.0f} s  {note}", flush=True)

    summary = WORK / "results.tsv"
    with summary.open("w") as output:
        output.write("id\tunit\tkind\toutcome\tseconds\tnote\n")
        for row, outcome, note, seconds in results:
            output.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{outcome}\t{seconds:.0f}\t{note}\n")

    counts = {}
    for _, outcome, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    passed = counts.get(KILLED, 0) + counts.get(WAIVED, 0) + counts.get(EQUIVALENT, 0)
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    print(f"mutants: results in {summary.relative_to(REPO)}")

    # A survivor listed in the expected failures is reported with its known
    # issue and does not fail the run. Every other row that did not pass does.
    unlisted = []
    for row, outcome, _, _ in results:
        if outcome in (KILLED, WAIVED, EQUIVALENT):
            continue
        if outcome == SURVIVED and row["id"] in known:
            print(f"mutants: {row['id']} survived, listed as {known[row['id']]}")
        else:
            unlisted.append(row["id"])
    print(f"mutants: {passed} passed, {len(results) - passed} failed")
    if unlisted:
        print(f"mutants: rows that fail and are not listed: {' '.join(unlisted)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
