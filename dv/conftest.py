# ============================================================================
# conftest.py  Test root for the cocotb suite
# ============================================================================

# Being at the root of dv/, this file lets the simulation helpers import
# from every test file below it.

import re
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
EXPECTED_FAILURES = DV / "expected_failures.txt"
KNOWN_ISSUES = DV.parent / "doc" / "known_issues.rst"

# Test files that compile a large toplevel or run longest start first, so
# that parallel workers do not end on them
LONG_FIRST = [
    "top/test_top_large.py",
    "top/test_top_power_large.py",
    "top/test_top_iq_large.py",
    "top/test_top_multiline_large.py",
    "top/test_top_compound.py",
    "top/test_top_multiline.py",
    "top/test_top.py",
    "top/test_top_iq.py",
    "top/test_top_iq_limits.py",
    "top/test_top_power.py",
    "top/test_top_resume.py",
    "top/test_top_cases.py",
    "top/test_top_stress.py",
    "top/test_top_random.py",
    "top/test_top_overlap.py",
    "top/test_top_iq_control.py",
    "unit/test_delay_recursion.py",
    "unit/test_iq_demod.py",
    "unit/test_offsets.py",
    "unit/test_regs.py",
    "unit/test_sample_buffer.py",
    "unit/test_corrector_overlap.py",
    "unit/test_output_dma.py",
]


def known_issue_ids():
    text = KNOWN_ISSUES.read_text() if KNOWN_ISSUES.is_file() else ""
    return set(re.findall(r"^\s*\*\s+-\s+(K\d+)\s*$", text, re.MULTILINE))


def read_expected_failures():
    """Test ids that fail on the current design, each with its known issue."""
    if not EXPECTED_FAILURES.is_file():
        return {}
    issues = known_issue_ids()
    expected = {}
    for number, line in enumerate(EXPECTED_FAILURES.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 2 or not re.fullmatch(r"K\d+", fields[1]):
            raise pytest.UsageError(f"{EXPECTED_FAILURES}:{number}: expected a test id and a known-issue number")
        # Proof jobs, four-state runs, cover points and mutant rows are
        # checked by their own runners.
        if not fields[0].startswith("dv/"):
            continue
        if fields[1] not in issues:
            raise pytest.UsageError(f"{EXPECTED_FAILURES}:{number}: {fields[1]} is not in the known-issues list")
        expected[fields[0]] = fields[1]
    return expected


def check_id(item):
    """Id of a test as dv/expected_failures.txt names it, from the repository root."""
    path = Path(item.path).resolve().relative_to(DV.parent).as_posix()
    return path + item.nodeid[item.nodeid.index("::"):]


EXPECTED = pytest.StashKey[dict]()

# Listed tests that ran, with their outcome and known issue
LISTED_OUTCOMES = []


def pytest_configure(config):
    # Read here so that the controller of a parallel run refuses a bad list
    # before any worker starts.
    config.stash[EXPECTED] = read_expected_failures()


def pytest_collection_modifyitems(session, config, items):
    expected = config.stash[EXPECTED]
    for item in items:
        issue = expected.get(check_id(item))
        if issue is not None:
            item.add_marker(pytest.mark.xfail(reason=f"listed as {issue}", strict=False))

    def rank(item):
        path = str(Path(item.fspath).resolve().relative_to(DV))
        return LONG_FIRST.index(path) if path in LONG_FIRST else len(LONG_FIRST)

    items.sort(key=rank)


def pytest_runtest_logreport(report):
    reason = getattr(report, "wasxfail", "")
    if reason.startswith("listed as "):
        outcome = "passed" if report.passed else "failed"
        LISTED_OUTCOMES.append((report.nodeid, outcome, reason.split()[-1]))


def pytest_terminal_summary(terminalreporter):
    if not LISTED_OUTCOMES:
        return
    terminalreporter.section("tests listed in dv/expected_failures.txt")
    for nodeid, outcome, issue in LISTED_OUTCOMES:
        note = ", so its line can be removed" if outcome == "passed" else ""
        terminalreporter.write_line(f"{nodeid} {outcome}, known issue {issue}{note}")
