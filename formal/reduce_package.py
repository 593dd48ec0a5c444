#!/usr/bin/env python3
# ============================================================================
# reduce_package.py  Package copy with the reduced widths of one proof
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
PACKAGE = REPO / "rtl" / "gmb_pkg.sv"
TABLE = REPO / "formal" / "reduced_sizes.tsv"


def read_sizes(job):
    sizes = {}
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "job":
            continue
        if len(fields) != 3:
            sys.exit(f"error: {TABLE}:{number} does not have three columns")
        if fields[0] == job:
            sizes[fields[1]] = int(fields[2])
    return sizes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("job")
    parser.add_argument("output", type=Path)
    arguments = parser.parse_args()

    text = PACKAGE.read_text()
    for name, value in read_sizes(arguments.job).items():
        pattern = re.compile(rf"^(\s*localparam\s+int\s+{name}\s*=\s*)[^;]+;", re.MULTILINE)
        text, count = pattern.subn(rf"\g<1>{value};", text)
        if count != 1:
            sys.exit(f"error: {PACKAGE} has {count} definitions of {name}, expected one")

    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    arguments.output.write_text(text)


if __name__ == "__main__":
    main()
