#!/usr/bin/env python3
# ============================================================================
# results.py  Table of the layout figures of each unit
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KINDS = ("setup", "hold")

FIGURE_LINES = (
    (re.compile(r"^corner (\w+) (setup|hold) worst slack (-?\d+(?:\.\d+)?)$"), "slack"),
    (re.compile(r"^unclocked register pins (\d+)$"), "unclocked_pins"),
    (re.compile(r"^logic cells (\d+)$"), "cells"),
    (re.compile(r"^macros (\d+)$"), "macros"),
    (re.compile(r"^signal nets (\d+)$"), "signal_nets"),
    (re.compile(r"^unrouted nets (\d+)$"), "unrouted_nets"),
)
AREA_TITLE = "finish report_design_area"
AREA_LINE = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
ROUTE_LINE = re.compile(r"Number of violations = (\d+)\.?$")
FAST_HOLD_LINE = re.compile(r"^fast corner hold worst slack (-?\d+(?:\.\d+)?)$")
CHECK_LINE = re.compile(r"^(layout|fast hold|equivalence) (met|missed|proved|failed)$")

COLUMNS = (
    ("Unit", "unit"),
    ("Cells", "cells"),
    ("Macros", "macros"),
    ("Area um2", "area"),
    ("WC setup", "WC setup"),
    ("WC hold", "WC hold"),
    ("BC setup", "BC setup"),
    ("BC hold", "BC hold"),
    ("Route DRC", "route_violations"),
    ("Unrouted", "unrouted_nets"),
    ("Every arc", "fast_hold"),
    ("Result", "result"),
    ("Equivalence", "equivalence"),
)


class ReportError(Exception):
    pass


# ============================================================================
# Readers
# ============================================================================


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for pattern, name in FIGURE_LINES:
            match = pattern.match(line)
            if not match:
                continue
            if name == "slack":
                corner, kind, value = match.groups()
                figures[f"{corner} {kind}"] = float(value)
            else:
                figures[name] = int(match.group(1))
            break
        else:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
    wanted = [f"{corner} {kind}" for corner in CORNERS for kind in KINDS]
    wanted += ["unclocked_pins", "cells", "macros", "signal_nets", "unrouted_nets"]
    missing = [name for name in wanted if name not in figures]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return figures


def read_area(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().splitlines()
    titles = [index for index, line in enumerate(lines) if line.strip() == AREA_TITLE]
    if not titles:
        raise ReportError(f"{path} lacks the section '{AREA_TITLE}'")
    for line in lines[titles[-1] + 1 :]:
        if not line.strip() or line.startswith("---"):
            continue
        match = AREA_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed area line '{line}'")
        return float(match.group(1))
    raise ReportError(f"{path}: the section '{AREA_TITLE}' is empty")


def read_route_violations(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    counts = [int(match.group(1)) for match in map(ROUTE_LINE.search, path.read_text().splitlines()) if match]
    if not counts:
        raise ReportError(f"{path} gives no violation count")
    return counts[-1]


def read_fast_hold(path):
    """Fast-corner hold with every arc, or None where it was not run."""
    if not path.is_file():
        return None
    for line in path.read_text().splitlines():
        match = FAST_HOLD_LINE.match(line)
        if match:
            return float(match.group(1))
    raise ReportError(f"{path} lacks the worst slack")


def read_checks(path):
    """Outcome of each check after the layout, from the layout target."""
    checks = {}
    if path.is_file():
        for number, line in enumerate(path.read_text().splitlines(), 1):
            match = CHECK_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line '{line}'")
            checks[match.group(1)] = match.group(2)
    return checks


def read_unit(layout_dir, unit):
    base = layout_dir / unit
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"
    row = {"unit": unit}
    row.update(read_figures(reports / "6_figures.rpt"))
    row["area"] = read_area(logs / "6_report.log")
    row["route_violations"] = read_route_violations(logs / "5_2_route.log")
    fast_hold = read_fast_hold(reports / "6_fast_hold.rpt")
    row["fast_hold"] = "not run" if fast_hold is None else fast_hold
    row["equivalence"] = read_checks(base / "checks.txt").get("equivalence", "not run")
    slacks = [row[f"{corner} {kind}"] for corner in CORNERS for kind in KINDS]
    if fast_hold is not None:
        slacks.append(fast_hold)
    met = min(slacks) >= 0 and row["route_violations"] == 0 and row["unrouted_nets"] == 0
    # Slacks leave out the paths of registers that no clock reaches
    if not met:
        row["result"] = "missed"
    elif row["unclocked_pins"]:
        row["result"] = "partly timed"
    else:
        row["result"] = "met"
    return row


# ============================================================================
# Output
# ============================================================================


def cell_text(row, key):
    value = row[key]
    if isinstance(value, float):
        return f"{value:,.1f}" if key == "area" else f"{value:,.2f}"
    if isinstance(value, int):
        return f"{value:,}"
    return value


def print_table(rows, rst):
    texts = [[title for title, _ in COLUMNS]]
    texts += [[cell_text(row, key) for _, key in COLUMNS] for row in rows]
    widths = [max(len(text[column]) for text in texts) for column in range(len(COLUMNS))]
    rule = " ".join("=" * width for width in widths)

    def line(text):
        cells = [text[0].ljust(widths[0])]
        cells += [value.rjust(width) if re.match(r"-?[\d,.]+$", value) else value.ljust(width)
                  for value, width in zip(text[1:], widths[1:])]
        return " ".join(cells).rstrip()

    if rst:
        print(rule)
        print(line(texts[0]))
        print(rule)
        for text in texts[1:]:
            print(line(text))
        print(rule)
    else:
        for text in texts:
            print(line(text))


def main():
    parser = argparse.ArgumentParser(description="Layout figures of each unit")
    parser.add_argument("units", nargs="*", help="units to read, all under the layout folder if none")
    parser.add_argument("--layout-dir", type=Path, default=Path("build/pnr"))
    parser.add_argument("--rst", action="store_true", help="print a reStructuredText table")
    parser.add_argument("--check", action="store_true", help="fail unless every unit met its figures")
    arguments = parser.parse_args()

    units = arguments.units
    if not units:
        if not arguments.layout_dir.is_dir():
            sys.exit(f"error: {arguments.layout_dir} does not exist")
        units = sorted(path.name for path in arguments.layout_dir.iterdir() if path.is_dir())
    if not units:
        sys.exit(f"error: no unit under {arguments.layout_dir}")

    rows = []
    errors = []
    for unit in units:
        try:
            rows.append(read_unit(arguments.layout_dir, unit))
        except ReportError as error:
            errors.append(f"{unit}: {error}")

    if rows:
        print_table(rows, arguments.rst)
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        sys.exit(1)
    if arguments.check and any(row["result"] != "met" for row in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
