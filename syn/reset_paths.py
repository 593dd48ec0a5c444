#!/usr/bin/env python3
# ============================================================================
# reset_paths.py  Reset timing of a build from its synthesis log
# ============================================================================

import re
import sys
from pathlib import Path

COUNT = re.compile(r"^reset count (.+) (\d+)$")
SECTION = re.compile(r"^reset section (.+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(, from (\S+))?$")
STARTPOINT = re.compile(r"^Startpoint (\S+),")

SECTIONS = ["worst", "clock gates", "readies", "endpoints", "end"]
COUNTS = ["registers", "register data pins", "clock gates", "registers reached", "clock gates reached"]
HOLD_COUNT = re.compile(r"^reset hold count (endpoints|negative) (\d+)$")
HOLD_WORST = re.compile(r"^reset hold worst slack (-?[0-9.e+-]+)$")

# ============================================================================
# Log
# ============================================================================


def fail(message):
    raise SystemExit(f"error: {message}")


def read_log(log):
    counts = {}
    sections = {}
    current = None
    for number, line in enumerate(log.read_text(errors="replace").splitlines(), 1):
        count = COUNT.match(line)
        if count:
            counts[count[1]] = int(count[2])
            continue
        section = SECTION.match(line)
        if section:
            current = section[1]
            sections[current] = []
            continue
        if current is not None and current != "end" and line.strip():
            sections[current].append((number, line.strip()))
    for name in COUNTS:
        if name not in counts:
            fail(f"{log} gives no count of {name}")
    for name in SECTIONS:
        if name not in sections:
            fail(f"{log} lacks the section {name}")
    return counts, sections


def worst_path(log, name, lines):
    """Endpoint, start and slack of a full path section."""
    end = start = slack = None
    for _, line in lines:
        if ENDPOINT.match(line):
            end, slack = ENDPOINT.match(line)[1], float(ENDPOINT.match(line)[2])
        elif STARTPOINT.match(line):
            start = STARTPOINT.match(line)[1]
    if end is None or start != "i_rst_n":
        fail(f"section {name} of {log} holds no timed path from i_rst_n")
    return end, slack


def read_hold(log):
    """Endpoint count, negative count and worst slack of the hold run."""
    counts = {}
    worst = None
    section = False
    for line in log.read_text(errors="replace").splitlines():
        if line == "reset hold section worst":
            section = True
        elif HOLD_COUNT.match(line):
            counts[HOLD_COUNT.match(line)[1]] = int(HOLD_COUNT.match(line)[2])
        elif HOLD_WORST.match(line):
            worst = float(HOLD_WORST.match(line)[1])
    if not section or len(counts) != 2 or worst is None:
        fail(f"{log} lacks the hold section, counts or worst slack")
    return counts["endpoints"], counts["negative"], worst


# ============================================================================
# Checks
# ============================================================================


def main():
    if len(sys.argv) not in (2, 3):
        raise SystemExit("usage: reset_paths.py SYNTH_LOG [HOLD_LOG]")
    log = Path(sys.argv[1])
    if not log.is_file():
        fail(f"{log} is missing")
    counts, sections = read_log(log)

    # Every reset endpoint, one line each
    endpoints = []
    for number, line in sections["endpoints"]:
        match = ENDPOINT.match(line)
        if not match:
            fail(f"line {number} of {log} cannot be read: {line}")
        if match[4] != "i_rst_n":
            fail(f"line {number} of {log} starts at {match[4]}, not i_rst_n")
        endpoints.append((match[1], float(match[2])))
    if not endpoints:
        fail(f"{log} has no timed path from i_rst_n")

    registers = [slack for name, slack in endpoints if not name.endswith("/ENA") and "/" in name]
    gates = [slack for name, slack in endpoints if name.endswith("/ENA")]
    ports = [slack for name, slack in endpoints if "/" not in name]
    worst_end, worst_slack = worst_path(log, "worst", sections["worst"])

    print(f"reset: {counts['registers']} registers, {counts['registers reached']} reached from i_rst_n, "
          f"{len(registers)} timed")
    print(f"reset: {counts['clock gates']} clock gates, {counts['clock gates reached']} reached, {len(gates)} timed")
    print(f"reset: {len(ports)} outputs timed")
    print(f"reset: worst setup slack {worst_slack:.1f} ps at {worst_end}")
    if counts["clock gates"] > 0:
        end, slack = worst_path(log, "clock gates", sections["clock gates"])
        print(f"reset: clock-gate enables worst {slack:.1f} ps at {end}")
    for number, line in sections["readies"]:
        match = ENDPOINT.match(line)
        if match:
            print(f"reset: ready {match[1]} {float(match[2]):.1f} ps")

    errors = []
    if len(registers) < counts["registers reached"]:
        errors.append(f"{len(registers)} register endpoints timed of {counts['registers reached']} reached")
    if len(gates) < counts["clock gates reached"]:
        errors.append(f"{len(gates)} clock-gate enables timed of {counts['clock gates reached']} reached")
    negative = [slack for _, slack in endpoints if slack < 0]
    if negative:
        errors.append(f"{len(negative)} reset endpoints with negative slack, worst {min(negative):.1f} ps")
    if len(sys.argv) == 3:
        hold_log = Path(sys.argv[2])
        if not hold_log.is_file():
            fail(f"{hold_log} is missing")
        hold_endpoints, hold_negative, hold_worst = read_hold(hold_log)
        print(f"reset: fast-corner hold {hold_endpoints} endpoints, worst {hold_worst:.1f} ps")
        if hold_endpoints < len(endpoints):
            errors.append(f"{hold_endpoints} endpoints timed for hold of {len(endpoints)} for setup")
        if hold_negative > 0 or hold_worst < 0:
            errors.append(f"{hold_negative} reset endpoints with negative hold slack, worst {hold_worst:.1f} ps")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        sys.exit(1)
    print("reset: every endpoint reached from i_rst_n is timed with no negative slack")


if __name__ == "__main__":
    main()
