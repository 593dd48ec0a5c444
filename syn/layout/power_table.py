#!/usr/bin/env python3
# ============================================================================
# power_table.py  Table of the power reports of each unit
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

HEADER_LINES = ("unit", "activity", "scope", "gates")
POWER_TITLE = re.compile(r"^Group\s+Internal\s+Switching\s+Leakage\s+Total$")
TOTAL_LINE = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+100\.0%$")
SOURCE_LINE = re.compile(r"^([a-z][a-z ]*?)\s+(\d+)$")
NETS_LINE = re.compile(r"^nets (\d+) annotated (\d+)$")
GATE_LINE = re.compile(r"^gate (\S+)\.u_icg edges (\d+) enable toggles (\d+) high ([0-9.]+)$")
POWER_COLUMNS = ("internal", "switching", "leakage", "total")
SECTIONS = (("traced clock rate", ""), ("free-running clock", "free "))

# Columns of each transmit, by title and key
POWER_TABLE = (
    ("internal uW", "internal"),
    ("switching uW", "switching"),
    ("leakage uW", "leakage"),
    ("total uW", "total"),
)
ACTIVITY_TABLE = (
    ("free clock uW", "free total"),
    ("annotated nets", "nets"),
    ("pins", "annotated"),
    ("clock running", "clock"),
)
GATE_TABLE = (
    ("running", "running"),
)
LEFT_KEYS = ("unit", "instance", "gate", "nets", "clock")


class ReportError(Exception):
    pass


# ============================================================================
# Readers
# ============================================================================


def read_span(path):
    """Test, cycles, the rising edges of every traced clock port by scope and
    the toggles and high time of every clock-gate enable."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    span = {"clocks": {}, "enables": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 2 and words[0] in ("test", "build", "start_ps", "end_ps", "cycles"):
            span[words[0]] = words[1]
        elif len(words) >= 2 and words[0] == "transmit":
            span["transmit"] = line.split(None, 1)[1].strip()
        elif len(words) == 4 and words[0] == "clock":
            span["clocks"].setdefault(words[1], []).append((words[2], int(words[3])))
        elif len(words) == 4 and words[0] == "enable":
            span["enables"][words[1]] = (int(words[2]), int(words[3]))
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in ("test", "transmit", "build", "cycles"):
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
    figures["gates"] = int(figures["gates"])
    figures["gate edges"] = []
    for line in lines[len(HEADER_LINES):first]:
        match = GATE_LINE.match(line.strip())
        if match:
            figures["gate edges"].append((match.group(1), int(match.group(2))))
            continue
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
    if len(figures["gate edges"]) != figures["gates"]:
        raise ReportError(f"{path} lists {len(figures['gate edges'])} of its {figures['gates']} clock gates")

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


def row(figures, span):
    """Cells of one unit in one transmit."""
    pins = sum(figures["sources"].values())
    annotated = pins - figures["sources"]["unannotated"]
    clocks = span["clocks"].get(figures["scope"])
    if not clocks:
        raise ReportError(f"no clock port of {figures['scope']} is traced in the activity")
    clock = ", ".join(f"{name} {100 * edges / span['cycles']:.0f} %" for name, edges in sorted(clocks))
    gates = {wrapper: f"{100 * edges / span['cycles']:.1f} %" for wrapper, edges in figures["gate edges"]}
    return {
        "gates": gates,
        **{name: f"{figures[name] * 1e6:,.1f}" for name in POWER_COLUMNS},
        "free total": f"{figures['free total'] * 1e6:,.1f}",
        "nets": f"{figures['annotated nets']:,} of {figures['nets']:,} ({100 * figures['annotated nets'] / figures['nets']:.1f} %)",
        "annotated": f"{100 * annotated / pins:.2f} %",
        "clock": clock,
    }


def rst_table(columns, rows):
    """Simple table of (title, key) columns, text to the left and figures to the right."""
    widths = [max(len(title), *(len(r[key]) for r in rows)) for title, key in columns]
    rule = " ".join("=" * width for width in widths)
    titles = " ".join(title.ljust(width) for (title, _), width in zip(columns, widths))
    lines = [rule, titles.rstrip(), rule]
    for r in rows:
        cells = []
        for (title, key), width in zip(columns, widths):
            left = key.split(" ", 1)[-1] in LEFT_KEYS
            cells.append(r[key].ljust(width) if left else r[key].rjust(width))
        lines.append(" ".join(cells).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def transmit_columns(table, tags):
    return [(f"{tag} {title}", f"{tag} {key}") for title, key in table for tag in tags]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True, help="folder with one folder of reports a transmit")
    parser.add_argument("--activity", type=Path, required=True, help="folder of the span files")
    parser.add_argument("--transmit", action="append", required=True, metavar="CASE:TAG")
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    transmits = []
    for item in arguments.transmit:
        case, _, tag = item.partition(":")
        if not case or not tag:
            parser.error(f"--transmit {item} is not CASE:TAG")
        transmits.append((case, tag))
    tags = [tag for _, tag in transmits]

    try:
        spans = {case: read_span(arguments.activity / f"{case}.span") for case, _ in transmits}
        rows = []
        for unit in arguments.units:
            cells = {"unit": unit}
            for case, tag in transmits:
                figures = read_report(arguments.reports / case / f"{unit}.rpt", unit)
                if Path(figures["activity"]).name != f"{case}.vcd":
                    raise ReportError(f"{unit} of {case} was read with {figures['activity']}")
                instance = instance_name(figures["scope"])
                if cells.setdefault("instance", instance) != instance:
                    raise ReportError(f"{unit} was read at {cells['instance']} and at {instance}")
                cells.update({f"{tag} {key}": value for key, value in row(figures, spans[case]).items()})
            rows.append(cells)
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    for case, tag in transmits:
        span = spans[case]
        print(f"{tag}: activity {case}.vcd, {span['transmit']}, test {span['test']} on {span['build']}, "
              f"{span['cycles']:,.0f} cycles from trigger to interrupt")
    print()
    print(rst_table([("Unit", "unit")] + transmit_columns(POWER_TABLE, tags), rows))
    print()
    print(rst_table([("Unit", "unit"), ("Instance", "instance")] + transmit_columns(ACTIVITY_TABLE, tags), rows))

    # Clock gates inside the units, by wrapper instance
    gate_rows = []
    for cells in rows:
        wrappers = cells[f"{tags[0]} gates"]
        for wrapper in wrappers:
            gate_row = {"unit": cells["unit"], "gate": wrapper}
            for tag in tags:
                if wrapper not in cells[f"{tag} gates"]:
                    print(f"error: {cells['unit']} has the clock gate {wrapper} in one transmit only", file=sys.stderr)
                    return 1
                gate_row[f"{tag} running"] = cells[f"{tag} gates"][wrapper]
            gate_rows.append(gate_row)
    if gate_rows:
        print()
        print(rst_table([("Unit", "unit"), ("Clock gate", "gate")] + transmit_columns(GATE_TABLE, tags), gate_rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
