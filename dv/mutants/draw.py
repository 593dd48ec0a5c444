#!/usr/bin/env python3
# ============================================================================
# draw.py  Draw mutant lines and append them to the table
# ============================================================================

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
SEED_FILE = REPO / "dv" / "tests" / "cases" / "mutant_draw_seed.bin"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "kind", "test"]
HIGHEST_ID = re.compile(r"# Highest id drawn: M(\d+)$")
# The shared wrappers, macro models, generated tables and the wiring of the
# slice and top belong to no unit.
SKIPPED_FOLDERS = {"common", "macros", "gen", "slice", "top"}
SKIPPED_FILES = {"rtl/engine/gmb_coeff_table.sv", "rtl/engine/gmb_window_table.sv"}

# Unit test that runs each source, by file, else by unit folder
TESTS_BY_FILE = {
    "rtl/control/gmb_record_check.sv": "dv/unit/test_record_check.py",
    "rtl/control/gmb_record_multiplier.sv": "dv/unit/test_record_check.py",
    "rtl/control/gmb_sequencer.sv": "dv/unit/test_sequencer.py",
    "rtl/control/gmb_window_ctrl.sv": "dv/unit/test_window_ctrl.py",
    "rtl/regs/gmb_regs_table.sv": "dv/unit/test_regs.py",
}
TESTS_BY_UNIT = {
    "ingress": "dv/unit/test_sample_buffer.py",
    "buffer": "dv/unit/test_sample_buffer.py",
    "delay": "dv/unit/test_delay_recursion.py",
    "offsets": "dv/unit/test_offsets.py",
    "engine": "dv/unit/test_line_engine.py",
    "cascade": "dv/unit/test_cascade_corrector.py",
    "corrector": "dv/unit/test_corrector_overlap.py",
    "dma": "dv/unit/test_output_dma.py",
    "regs": "dv/unit/test_regs.py",
    "power": "dv/unit/test_power_ctrl.py",
    "iq": "dv/unit/test_iq_demod.py",
}

# ============================================================================
# Line selection
# ============================================================================

NOT_LOGIC = re.compile(
    r"^\s*(logic|wire|reg|input|output|inout|parameter|localparam|typedef|genvar|"
    r"import|module|endmodule|package|endpackage|function|endfunction|for\s*\(|`|"
    r"(\w+::)?\w+_t\b)"
)

# Reset conditions are left alone: a fault there stops every test at once.
RESET = re.compile(r"\bi_rst_n\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|warning|display|info)")
CONTROL = re.compile(
    r"\b(if|case|casez|casex|unique|priority)\b|state|valid|ready|stop|"
    r"_en\b|enable|push|pop|full|empty|last|\?"
)

# ============================================================================
# Operators
# ============================================================================


def substitute(pattern, replacement):
    def apply(code):
        mutated, count = re.subn(pattern, replacement, code, count=1)
        return mutated if count else None

    return apply


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                inner = code[match.end() : index]
                return code[: match.end()] + f"!({inner})" + code[index:]
    return None


def change_constant(step):
    pattern = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")

    def apply(code):
        match = pattern.search(code)
        if not match:
            return None
        value = int(match.group(1)) + step
        if value < 0:
            return None
        return code[: match.start()] + str(value) + code[match.end() :]

    return apply


OPERATORS = [
    ("eq_to_ne", substitute(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", substitute(r"!=(?!=)", "==")),
    ("lt_to_le", substitute(r"(?<![<])<(?![<=])", "<=")),
    ("gt_to_ge", substitute(r"(?<![-=>])>(?![>=])", ">=")),
    ("invert_condition", invert_condition),
    ("and_to_or", substitute(r"&&", "||")),
    ("or_to_and", substitute(r"\|\|", "&&")),
    ("bitand_to_bitor", substitute(r"(?<![&])&(?![&])", "|")),
    ("plus_to_minus", substitute(r"(?<![+])\+(?![+:=])", "-")),
    ("minus_to_plus", substitute(r"(?<![-])-(?![-:>=])", "+")),
    ("constant_plus_one", change_constant(1)),
    ("constant_minus_one", change_constant(-1)),
    ("flip_bit_constant", substitute(r"1'b([01])", lambda match: "1'b" + "10"[int(match.group(1))])),
    ("drop_width_bit", substitute(r"\[([^\[\]:]+)-1:0\]", r"[\1-2:0]")),
]


def applicable(code):
    """Operators that change this code, each with its mutated code."""
    result = []
    for name, operator in OPERATORS:
        mutated = operator(code)
        if mutated is not None and mutated != code:
            result.append((name, mutated))
    return result


# ============================================================================
# Candidates
# ============================================================================


def changed_lines(revision):
    """Lines of rtl/ added or changed since revision, by file."""
    diff = subprocess.run(
        ["git", "diff", "--unified=0", "--no-color", revision, "--", "rtl"],
        cwd=REPO, capture_output=True, text=True, check=True,
    ).stdout
    lines = {}
    current = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            current = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and current:
            start, _, count = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", text).groups()
            count = 1 if count is None else int(count)
            lines.setdefault(current, set()).update(range(int(start), int(start) + count))
    return lines


def candidates(units=None, changed=None):
    found = {"control": [], "data": []}
    for path in sorted((REPO / "rtl").glob("*/**/*.sv")):
        relative = path.relative_to(REPO)
        unit = relative.parts[1]
        if unit in SKIPPED_FOLDERS or str(relative) in SKIPPED_FILES:
            continue
        if units and unit not in units:
            continue
        if changed is not None and str(relative) not in changed:
            continue

        # Code under `ifndef SYNTHESIS is left out: it holds the assertions.
        conditions = []
        in_declaration = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//", 1)[0]
            stripped = code.strip()
            directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
            if directive:
                word, name = directive.groups()
                if word in ("ifdef", "ifndef"):
                    conditions.append([name, word == "ifdef"])
                elif word == "else" and conditions:
                    conditions[-1][1] = not conditions[-1][1]
                elif word == "endif" and conditions:
                    conditions.pop()
                continue
            if any(name == "SYNTHESIS" and not active for name, active in conditions):
                continue
            if not stripped or "\t" in text:
                continue
            # Declarations may run over several lines
            if in_declaration or NOT_LOGIC.match(code):
                in_declaration = ";" not in code and not stripped.endswith(("(", ")"))
                continue
            if ASSERTION.search(code) or RESET.search(code):
                continue
            if not applicable(code):
                continue
            if changed is not None and number not in changed[str(relative)]:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            found[kind].append(f"{relative}:{number}")
    return found


def parse_exclusions(entries):
    """Files or line ranges left out of a draw, from FILE or FILE:FIRST-LAST."""
    excluded = {}
    for entry in entries or ():
        file_name, _, span = entry.partition(":")
        if not (REPO / file_name).is_file():
            sys.exit(f"error: excluded file {file_name} does not exist")
        if not span:
            excluded.setdefault(file_name, []).append((1, float("inf")))
            continue
        match = re.fullmatch(r"(\d+)-(\d+)", span)
        if not match or int(match.group(1)) > int(match.group(2)):
            sys.exit(f"error: {entry} is not FILE or FILE:FIRST-LAST")
        excluded.setdefault(file_name, []).append((int(match.group(1)), int(match.group(2))))
    return excluded


def is_excluded(excluded, file_name, number):
    return any(first <= number <= last for first, last in excluded.get(file_name, ()))


def shuffled(entries):
    """Order the entries with shuf and the fixed random source."""
    if not entries:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={SEED_FILE}"],
        input="\n".join(entries) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


# ============================================================================
# Table
# ============================================================================


def read_table():
    lines = TABLE.read_text().splitlines()
    header = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if not line.startswith("#")]
    if not body or body[0].split("\t") != COLUMNS:
        sys.exit(f"error: {TABLE} does not begin with the column line")
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    return header, rows


def test_for(file_name, unit, default_test):
    test = TESTS_BY_FILE.get(file_name) or TESTS_BY_UNIT.get(unit)
    if test and (REPO / test).is_file():
        return test
    if default_test:
        return default_test
    sys.exit(f"error: no unit test is known for {file_name}, give --default-test")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--default-test", help="test of units without a unit test")
    parser.add_argument("--units", nargs="*", help="draw from these unit folders only, as for a unit that joins")
    parser.add_argument("--changed-since", metavar="REVISION", help="draw from lines added or changed since REVISION only")
    parser.add_argument("--exclude", nargs="*", metavar="FILE[:FIRST-LAST]", help="files or line ranges to pass over")
    args = parser.parse_args()

    if not SEED_FILE.is_file():
        sys.exit(f"error: {SEED_FILE} is missing")

    header, rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}

    # Rows that left the table keep their ids, so numbering continues from the
    # highest id ever drawn, which the header records.
    drawn = [int(match.group(1)) for line in header if (match := HIGHEST_ID.match(line))]
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] + drawn, default=0)

    quota = {"control": (args.count + 1) // 2, "data": args.count // 2}
    changed = changed_lines(args.changed_since) if args.changed_since else None
    found = candidates(args.units, changed)
    excluded = parse_exclusions(args.exclude)
    new_rows = []
    draw_index = 0
    for kind in ("control", "data"):
        picked = 0
        for entry in shuffled(found[kind]):
            if picked == quota[kind]:
                break
            file_name, number = entry.rsplit(":", 1)
            number = int(number)
            # Excluded lines are passed over after the shuffle, as taken
            # lines are, so the order of the other lines stays that of the
            # seed file.
            if (file_name, number) in taken or is_excluded(excluded, file_name, number):
                continue

            text = (REPO / file_name).read_text().splitlines()[number - 1]
            code, _, comment = text.partition("//")
            options = applicable(code)
            name, mutated = options[draw_index % len(options)]
            draw_index += 1
            new_text = (mutated + ("//" + comment if comment else "")).strip()
            unit = Path(file_name).parts[1]
            new_rows.append(
                {
                    "id": f"M{next_id:03d}",
                    "unit": unit,
                    "file": file_name,
                    "line": str(number),
                    "old": text.strip(),
                    "new": new_text,
                    "operator": name,
                    "kind": kind,
                    "test": test_for(file_name, unit, args.default_test),
                }
            )
            taken.add((file_name, number))
            next_id += 1
            picked += 1

        if picked < quota[kind]:
            sys.exit(f"error: only {picked} {kind} lines left, {quota[kind]} asked for")

    text = TABLE.read_text()
    marker = f"# Highest id drawn: M{next_id - 1:03d}"
    if any(HIGHEST_ID.match(line) for line in header):
        text = re.sub(r"^# Highest id drawn: M\d+$", marker, text, count=1, flags=re.MULTILINE)
    else:
        text = text.replace(f"\n{chr(9).join(COLUMNS)}\n", f"\n{marker}\n{chr(9).join(COLUMNS)}\n", 1)
    rows_text = "".join("\t".join(row[column] for column in COLUMNS) + "\n" for row in new_rows)
    TABLE.write_text(text + rows_text)
    print(f"draw: appended {len(new_rows)} rows to {TABLE.relative_to(REPO)}")


if __name__ == "__main__":
    main()
