#!/usr/bin/env python3
# ============================================================================
# port_paths.py  Worst port path of each port group from a synthesis log
# ============================================================================

import re
import sys
from pathlib import Path

# ============================================================================
# Port groups
# ============================================================================

# First match wins, in this order
GROUPS = [
    ("in", r"i_axil_", "AXI4-Lite"),
    ("in", r"i_axi_r", "AXI4 read data and response"),
    ("in", r"i_axi_(b|awready|wready)", "AXI4 write response and write readies"),
    ("in", r"i_axi_arready", "AXI4 read address ready"),
    ("in", r"i_afe_", "sample streams"),
    ("in", r"i_trig_", "trigger"),
    ("in", r"i_", "other inputs"),
    ("out", r"o_axil_", "AXI4-Lite"),
    ("out", r"o_axi_ar", "AXI4 read address"),
    ("out", r"o_axi_(aw|w)", "AXI4 write address and data"),
    ("out", r"o_axi_(bready|rready)", "AXI4 response readies"),
    ("out", r"o_afe_", "stream readies"),
    ("out", r"o_irq", "interrupt"),
    ("out", r"o_", "other outputs"),
]

HEADER = re.compile(r"^port path (from|to) (\S+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
CELL = re.compile(r"\S+ -> \S+ \((\S+)\)")


def group_of(direction, bus):
    for group_direction, pattern, name in GROUPS:
        if group_direction == ("in" if direction == "from" else "out") and re.match(pattern, bus):
            return name
    raise ValueError(f"port {bus} fits no group")


# ============================================================================
# Log
# ============================================================================


def read_paths(log):
    """One entry per port bus: direction, bus, start, end, slack and cells."""
    paths = []
    current = None
    for line in log.read_text(errors="replace").splitlines():
        header = HEADER.match(line)
        if header:
            current = {"direction": header[1], "bus": header[2], "start": None, "end": None,
                       "slack": None, "cells": []}
            paths.append(current)
            continue
        if current is None:
            continue
        line = line.strip()
        if ENDPOINT.match(line):
            current["end"], current["slack"] = ENDPOINT.match(line)[1], float(ENDPOINT.match(line)[2])
        elif STARTPOINT.match(line):
            current["start"] = STARTPOINT.match(line)[1]
        elif CELL.search(line):
            current["cells"].append(CELL.search(line)[1])
        elif line.startswith("no path") and current["slack"] is None:
            current["slack"] = "none"
    if not paths:
        raise SystemExit(f"error: {log} holds no port path section")
    for path in paths:
        if path["slack"] is None:
            raise SystemExit(f"error: the port path of {path['bus']} in {log} could not be read")
    return paths


# ============================================================================
# Table
# ============================================================================


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: port_paths.py SYNTH_LOG")
    paths = read_paths(Path(sys.argv[1]))
    worst = {}
    for path in paths:
        key = (path["direction"], group_of(path["direction"], path["bus"]))
        if path["slack"] == "none":
            worst.setdefault(key, path)
        elif worst.get(key) is None or worst[key]["slack"] == "none" or path["slack"] < worst[key]["slack"]:
            worst[key] = path
    for (direction, group), path in worst.items():
        # Cells on the path, clock-to-output of a launching register excluded
        cells = [cell for cell in path["cells"] if not cell.startswith(("DFF", "SDF", "ASYNC"))]
        kinds = sorted({re.sub(r"x[0-9p]+_ASAP7.*$", "", cell) for cell in cells})
        slack = path["slack"] if path["slack"] == "none" else f"{path['slack']:.1f}"
        print(f"{direction}\t{group}\t{path['start']}\t{path['end']}\t{len(cells)}\t"
              f"{' '.join(kinds)}\t{slack}")


if __name__ == "__main__":
    main()
