# ============================================================================
# reset_ports.py  Reset harness outputs against the top's ports
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

OUTPUT = re.compile(r"^\s*output\s+(?:logic|wire|reg)?\b[^;,]*?\b(o_\w+)\s*(\[[^\]]*\])?\s*[,)]?\s*$", re.MULTILINE)
CONCAT = re.compile(r"assign\s+(control|payload)\s*=\s*\{(.*?)\};", re.DOTALL)
ELEMENT = re.compile(r"(\w+)(?:\[(\d+)\])?")
STREAMS = re.compile(r"NUM_STREAMS\s*=\s*(\d+)")


def top_outputs(path):
    """Output port names of the top without o_, an unpacked array marked []."""
    outputs = set()
    for name, unpacked in OUTPUT.findall(path.read_text()):
        outputs.add(name[2:] + ("[]" if unpacked else ""))
    return outputs


def harness_groups(path):
    text = path.read_text()
    groups = {}
    elements = {}
    for group, body in CONCAT.findall(text):
        names = []
        for match in ELEMENT.finditer(body):
            if match.group(2) is None:
                names.append(match.group(1))
            else:
                names.append(match.group(1) + "[]")
                elements.setdefault(match.group(1), []).append(int(match.group(2)))
        groups[group] = names
    return groups, elements


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, type=Path)
    parser.add_argument("--harness", required=True, type=Path)
    arguments = parser.parse_args()

    outputs = top_outputs(arguments.top)
    groups, elements = harness_groups(arguments.harness)
    streams = STREAMS.search(arguments.top.read_text())
    errors = []
    if not outputs:
        errors.append(f"no output port found in {arguments.top}")
    for group in ("control", "payload"):
        if group not in groups:
            errors.append(f"no '{group}' concatenation in {arguments.harness}")

    # Each output once, control or payload, and nothing that the top lacks
    named = set()
    for group, names in groups.items():
        for name in set(names):
            if name not in outputs:
                errors.append(f"{group} names {name}, which is no output of the top")
            if name in named and not name.endswith("[]"):
                errors.append(f"{name} is both control and payload")
            named.add(name)
    for name in sorted(outputs - named):
        errors.append(f"output o_{name.rstrip('[]')} is neither control nor payload")

    # Every element of an array port, each once
    if streams is None:
        errors.append(f"no NUM_STREAMS in {arguments.top}")
    else:
        for name, indices in elements.items():
            if sorted(indices) != list(range(int(streams.group(1)))):
                errors.append(f"elements {sorted(indices)} of o_{name}, expected 0 to {int(streams.group(1)) - 1}")

    for error in errors:
        print(f"reset-ports: error: {error}", file=sys.stderr)
    if errors:
        sys.exit(1)
    control = sorted(set(groups["control"]))
    print(f"reset-ports: {len(outputs)} outputs of the top, {len(control)} control with "
          f"{len(groups['control'])} bits ({', '.join(control)}), {len(set(groups['payload']))} payload")


if __name__ == "__main__":
    main()
