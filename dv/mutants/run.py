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
MAX_WAIVERS = 2
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "kind", "test"]
COPIED = ("rtl", "dv")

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


def apply_mutant(folder, row):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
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
    env = dict(os.environ, PYTHONPATH=str(folder / "dv"))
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
                ["eqy", "-f", job.name], cwd=work, stdout=output, stderr=subprocess.STDOUT, timeout=timeout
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help="file listing the units to run")
    parser.add_argument("--ids", nargs="*", help="row ids to run")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per test, s")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="rows run at once")
    args = parser.parse_args()

    rows = read_table()
    waivers = read_waivers()
    if args.units:
        units = read_units(args.units)
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("error: no row of the mutant table is selected, so nothing was checked")

    # Each test must pass on the unchanged design first
    baseline = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, outcome, note in pool.map(
            lambda test: run_baseline(test, args.timeout), sorted({row["test"] for row in rows})
        ):
            baseline[test] = outcome == SURVIVED
            print(f"baseline  {test}: {'passes' if baseline[test] else 'FAILS, ' + outcome + ', ' + note}")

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
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    print(f"mutants: results in {summary.relative_to(REPO)}")
    if counts.get(KILLED, 0) + counts.get(WAIVED, 0) + counts.get(EQUIVALENT, 0) != len(results):
        sys.exit(1)


if __name__ == "__main__":
    main()
