#!/usr/bin/env python3
# ============================================================================
# power_table.py  Table of the power reports of each unit
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

HEADER_LINES = ("unit", "activity", "scope")
POWER_TITLE = re.compile(r"^Group\s+Internal\s+Switching\s+Leakage\s+Total$")
TOTAL_LINE = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+100\.0%$")
SOURCE_LINE = re.compile(r"^([a-z][a-z ]*?)\s+(\d+)$")
NETS_LINE = re.compile(r"^nets (\d+) annotated (\d+)$")
POWER_COLUMNS = ("internal", "switching", "leakage", "total")
SECTIONS = (("traced clock rate", ""), ("free-running clock", "free "))

COLUMNS = (
    ("Unit", "unit"),
    ("Instance", "instance"),
    ("Internal uW", "internal"),
    ("Switching uW", "switching"),
    ("Leakage uW", "leakage"),
    ("Total uW", "total"),
    ("Free clock uW", "free total"),
    ("Annotated nets", "nets"),
    ("Pins", "annotated"),
    ("Clock running", "clock"),
)


class ReportError(Exception):
    pass


# ============================================================================
# Readers
# ============================================================================


def read_span(path):
    """Test, cycles and the rising edges of every traced clock port by scope."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    span = {"clocks": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 2 and words[0] in ("test", "build", "start_ps", "end_ps", "cycles"):
            span[words[0]] = words[1]
        elif len(words) == 4 and words[0] == "clock":
            span["clocks"].setdefault(words[1], []).append((words[2], int(words[3])))
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in ("test", "build", "cycles"):
        if key not in span:
            raise ReportError(f"{path} gives no {key}")
    span["cycles"] = float(span["cycles"])
    return span


def read_report(path, unit):
    """Header, pin counts by activity source and the total row of one report."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().splitlines()
    figures = {"sources": {}}
    for name in HEADER_LINES:
        values = [line.split(None, 1)[1] for line in lines if line.startswith(f"{name} ")]
        if len(values) != 1:
            raise ReportError(f"{path} lacks its {name} line")
        figures[name] = values[0].strip()
    if figures["unit"] != unit:
        raise ReportError(f"{path} is the report of {figures['unit']}, not {unit}")

    sections = {line[len("section "):].strip(): number for number, line in enumerate(lines)
                if line.startswith("section ")}
    first = min(sections.values(), default=len(lines))
    for line in lines[len(HEADER_LINES):first]:
        match = NETS_LINE.match(line.strip())
        if match:
            figures["nets"], figures["annotated nets"] = (int(value) for value in match.groups())
            continue
        match = SOURCE_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}' of the annotation counts")
        figures["sources"][match.group(1)] = int(match.group(2))
    if "unannotated" not in figures["sources"]:
        raise ReportError(f"{path} lacks the count of unannotated pins")
    if "nets" not in figures:
        raise ReportError(f"{path} lacks the count of annotated nets")

    bounds = sorted(sections.values()) + [len(lines)]
    for section, prefix in SECTIONS:
        if section not in sections:
            raise ReportError(f"{path} lacks the section '{section}'")
        start = sections[section]
        body = lines[start + 1:bounds[bounds.index(start) + 1]]
        if sum(1 for line in body if POWER_TITLE.match(line.strip())) != 1:
            raise ReportError(f"{path} has no power table in the section '{section}'")
        totals = [match for match in (TOTAL_LINE.match(line.strip()) for line in body) if match]
        if len(totals) != 1:
            raise ReportError(f"{path} lacks the total row in the section '{section}'")
        for name, value in zip(POWER_COLUMNS, totals[0].groups()):
            figures[prefix + name] = float(value)
    return figures


# ============================================================================
# Table
# ============================================================================


def instance_name(scope):
    """Instance path below the build's top, with dots."""
    parts = scope.split("/")
    if parts[:3] != ["gmb_tb_top", "u_dut", "u_top"]:
        raise ReportError(f"scope {scope} is not below gmb_tb_top/u_dut/u_top")
    return ".".join(parts[3:])


def row(unit, figures, span):
    pins = sum(figures["sources"].values())
    annotated = pins - figures["sources"]["unannotated"]
    clocks = span["clocks"].get(figures["scope"])
    if not clocks:
        raise ReportError(f"no clock port of {figures['scope']} is traced in the activity")
    clock = ", ".join(f"{name} {100 * edges / span['cycles']:.0f} %" for name, edges in sorted(clocks))
    return {
        "unit": unit,
        "instance": instance_name(figures["scope"]),
        **{name: f"{figures[name] * 1e6:,.1f}" for name in POWER_COLUMNS},
        "free total": f"{figures['free total'] * 1e6:,.1f}",
        "nets": f"{figures['annotated nets']:,} of {figures['nets']:,} ({100 * figures['annotated nets'] / figures['nets']:.1f} %)",
        "annotated": f"{100 * annotated / pins:.2f} %",
        "clock": clock,
    }


def rst_table(rows):
    widths = [max(len(title), *(len(r[key]) for r in rows)) for title, key in COLUMNS]
    rule = " ".join("=" * width for width in widths)
    titles = " ".join(title.ljust(width) for (title, _), width in zip(COLUMNS, widths))
    lines = [rule, titles.rstrip(), rule]
    for r in rows:
        cells = []
        for (title, key), width in zip(COLUMNS, widths):
            cells.append(r[key].ljust(width) if key in ("unit", "instance", "nets", "clock")
                         else r[key].rjust(width))
        lines.append(" ".join(cells).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--span", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    try:
        span = read_span(arguments.span)
        rows = []
        activity = None
        for unit in arguments.units:
            figures = read_report(arguments.reports / f"{unit}.rpt", unit)
            if activity not in (None, figures["activity"]):
                raise ReportError(f"{unit} was read with {figures['activity']}, the others with {activity}")
            activity = figures["activity"]
            rows.append(row(unit, figures, span))
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    print(f"activity {Path(activity).name}, test {span['test']} on {span['build']}, "
          f"{span['cycles']:,.0f} cycles from trigger to interrupt")
    print()
    print(rst_table(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
