#!/usr/bin/env python3
# ============================================================================
# equiv_units.py  eqcheck of a design, part by part
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

SYNTH_EXE = "gatesyn"
EQUIV_EXE = "eqcheck"

INSTANCE = re.compile(r"^\s*([A-Za-z_\\][^\s(]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
BOX_COMMENT = re.compile(r"^// (\S+): (\S+)(?: #\((.*)\))?\s*$")
MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
CLOCK_PORT = re.compile(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s*)?(i_[a-z_]*clk)\s*;", re.MULTILINE)


def clock_bits(text):
    """Clock ports of a reference, a bus of clocks (the group clocks) bit by bit."""
    for high, low, name in CLOCK_PORT.findall(text):
        if not high:
            yield name
        else:
            for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                yield f"{name}[{bit}]"


VARIANT = re.compile(r"(__[0-9a-f]+|\$\w+)$")
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module", "endmodule", "supply0", "supply1"}

EXIT_TEXT = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job refused",
    5: "could not run",
    -1: "failed",
    -2: "not run",
}
FAILED = -1
NOT_RUN = -2


class PartError(Exception):
    pass


def fail(message):
    print(f"equiv-units: error: {message}", file=sys.stderr)
    sys.exit(1)


def literal_value(text):
    """A sized literal such as 32'sh0000000c as a decimal number."""
    match = re.fullmatch(r"(\d+)'s?([bodh])([0-9a-fA-F_]+)", text.strip())
    if not match:
        return text.strip()
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2)]
    return str(int(match.group(3).replace("_", ""), base))


# ============================================================================
# Sources and netlists
# ============================================================================


def read_file_list(path):
    sources = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0]
        for word in line.split():
            source = (Path(path).parent / word).resolve()
            if not source.is_file():
                fail(f"{source} from {path} does not exist")
            sources.append(str(source))
    return sources


def netlist_modules(path):
    """Module name to its text, in the order of the file."""
    modules = {}
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = "".join(lines)
                name = None
    if name is not None:
        raise PartError(f"{path}: module {name} has no end")
    return modules


def instances(text, is_part):
    """Instance name to module, for the instances whose module is a part."""
    found = {}
    for line in text.splitlines():
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS and is_part(match.group(1)):
            found[match.group(2).strip()] = match.group(1)
    return found


def cell_count(text):
    return sum(1 for line in text.splitlines()
               if (match := INSTANCE.match(line)) and match.group(1) not in KEYWORDS)


def read_boxes(path):
    """Box name to (module, parameters) from the comments of a .boxes file."""
    boxes = {}
    text = Path(path).read_text()
    for line in text.splitlines():
        match = BOX_COMMENT.match(line)
        if match:
            parameters = PARAMETER.findall(match.group(3) or "")
            boxes[match.group(1)] = (match.group(2), parameters)
    for line in text.splitlines():
        match = MODULE.match(line)
        if match and match.group(1) not in boxes:
            boxes[match.group(1)] = (match.group(1), [])
    return boxes


def rename_boxes(text, box_of_instance, is_part, where):
    """The module of each part instance takes the name of the reference's box
    at the same instance. Both sides must hold the same part instances."""
    found = instances(text, is_part)
    if set(found) != set(box_of_instance):
        differ = sorted(set(found) ^ set(box_of_instance))
        raise PartError(f"part instances of {where} and its reference differ: {differ[:8]}")
    lines = []
    for line in text.splitlines(keepends=True):
        match = INSTANCE.match(line)
        if match and match.group(2).strip() in box_of_instance and match.group(1) in found.values():
            line = line[:match.start(1)] + box_of_instance[match.group(2).strip()] + line[match.end(1):]
        lines.append(line)
    return "".join(lines), len(found)


# ============================================================================
# Bits left open at the borders of kept modules
# ============================================================================

# The layout drops the drivers of bits that nothing on the other side of a
# kept border reads: outputs of a part that its parent leaves open, and the
# parent's logic before inputs that the part never reads. Such bits are
# taken out of the comparison on both sides, as constant 0. An output bit
# goes only where every instance leaves it open, and an input bit only where
# the part's netlist never reads it, so that the proof of the part covers
# what its parent sees.
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s*)?([A-Za-z_][\w$]*|\\\S+)\s*;",
                         re.MULTILINE)
CONSTANT = re.compile(r"(\d+)'s?([bhd])([0-9a-fA-F_]+)$")


def split_module(text):
    end = text.index(");") + 2
    return text[:end], text[end:]


def declared(text):
    """Name to (direction or kind, msb, lsb), msb None for one bit."""
    found = {}
    for match in DECLARATION.finditer(text):
        kind, msb, lsb, name = match.groups()
        if name not in found or kind in ("input", "output", "inout"):
            found[name] = (kind, int(msb) if msb else None, int(lsb) if lsb else None)
    return found


def port_bits(msb, lsb):
    if msb is None:
        return [None]
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def unused_bits(text, direction):
    """Bits of the ports of one direction that the module body never names."""
    _, body = split_module(text)
    unused = {}
    for name, (kind, msb, lsb) in declared(body).items():
        if kind != direction:
            continue
        rest = DECLARATION.sub("", body)
        if re.search(rf"(?<![.\w$\\]){re.escape(name)}(?![\w$\[])", rest):
            continue
        bits = {bit for bit in port_bits(msb, lsb)
                if bit is None or not re.search(rf"(?<![.\w$\\]){re.escape(name)}\[{bit}\]", rest)}
        if bits:
            unused[name] = bits
    return unused


def token_count(text, token):
    return len(re.findall(rf"(?<![\w$\\]){re.escape(token)}(?![\w$])", text))


def split_top(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "({[":
            depth += 1
        elif char in ")}]":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts]


def expand(expression, ranges):
    """One bit expression for each bit, most significant first."""
    expression = expression.strip()
    if expression.startswith("{") and expression.endswith("}"):
        bits = []
        for element in split_top(expression[1:-1]):
            if re.match(r"^\d+\s*\{", element):
                raise PartError(f"replication in '{expression[:60]}' is not handled")
            bits += expand(element, ranges)
        return bits
    if expression.startswith("\\"):
        # An escaped name ends at white space, which every bit keeps
        match = re.fullmatch(r"(\\\S+)\s*(?:\[(\d+)(?::(\d+))?\])?", expression)
        if not match:
            raise PartError(f"connection '{expression[:60]}' is not handled")
        name, high, low = match.groups()
        if high is not None and low is None:
            return [f"{name} [{high}]"]
        if high is not None:
            return [f"{name} [{bit}]" for bit in port_bits(int(high), int(low))]
        if name in ranges and ranges[name][1] is not None:
            return [f"{name} [{bit}]" for bit in port_bits(ranges[name][1], ranges[name][2])]
        return [f"{name} "]
    match = CONSTANT.match(expression)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "h": 16, "d": 10}[base])
        return [f"1'b{(value >> bit) & 1}" for bit in range(width - 1, -1, -1)]
    match = re.fullmatch(r"([A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?", expression)
    if not match:
        raise PartError(f"connection '{expression[:60]}' is not handled")
    name, high, low = match.group(1).strip(), match.group(2), match.group(3)
    if high is not None and low is None:
        return [expression]
    if high is not None:
        return [f"{name}[{bit}]" for bit in port_bits(int(high), int(low))]
    if name in ranges and ranges[name][1] is not None:
        return [f"{name}[{bit}]" for bit in port_bits(ranges[name][1], ranges[name][2])]
    return [name]


def connection(text, instance, pin):
    """Span of the expression at a pin of an instance, or None."""
    match = re.search(rf"^\s*\S+\s+{re.escape(instance)}\s*\(", text, re.MULTILINE)
    if not match:
        raise PartError(f"instance {instance} not found")
    pin_match = re.compile(rf"\.{re.escape(pin)}\s*\(").search(text, match.end())
    end_of_instance = text.index(");", match.end())
    if not pin_match or pin_match.start() > end_of_instance:
        return None
    depth, index = 1, pin_match.end()
    while depth:
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        index += 1
    return pin_match.end(), index - 1


def cut_inputs(text, cuts, widths):
    """Inputs of part instances held at 0: instance to pin to bits."""
    ranges = declared(text)
    for instance, pins in cuts.items():
        for pin, bits in pins.items():
            span = connection(text, instance, pin)
            if span is None or not text[span[0]:span[1]].strip():
                continue
            msb, lsb = widths[instance][pin]
            order = port_bits(msb, lsb)
            expression = expand(text[span[0]:span[1]], ranges)
            if len(expression) != len(order):
                raise PartError(f"{instance}.{pin}: {len(expression)} bits for a pin of {len(order)}")
            expression = ["1'b0" if bit in bits else value for bit, value in zip(order, expression)]
            text = text[:span[0]] + "{" + ", ".join(expression) + "}" + text[span[1]:]
    return text


def cut_outputs(text, cuts):
    """Outputs held at 0 in place of the bits named, port to bits."""
    header, body = split_module(text)
    ranges = declared(body)
    assigns = []
    for port, bits in cuts.items():
        _, msb, lsb = ranges[port]
        inner = f"{port}__inner"
        declared_inner = re.search(rf"^\s*wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?{re.escape(port)}\s*;", body,
                                   re.MULTILINE)
        lines = []
        for line in body.splitlines(keepends=True):
            declaration = DECLARATION.match(line)
            if declaration and declaration.group(1) == "output" and declaration.group(4) == port:
                if not declared_inner:
                    width = f"[{msb}:{lsb}] " if msb is not None else ""
                    line += f"  wire {width}{inner};\n"
            else:
                line = re.sub(rf"(?<![.\w$\\]){re.escape(port)}(?![\w$])", inner, line)
            lines.append(line)
        body = "".join(lines)
        values = ["1'b0" if bit in bits else (inner if bit is None else f"{inner}[{bit}]") for bit in port_bits(msb, lsb)]
        assigns.append(f"  assign {port} = {{{', '.join(values)}}};\n")
    end = body.rindex("endmodule")
    return header + body[:end] + "".join(assigns) + body[end:]


def box_widths(boxes_file):
    """Box name to pin to (msb, lsb)."""
    widths = {}
    text = Path(boxes_file).read_text()
    for match in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.MULTILINE | re.DOTALL):
        widths[match.group(1)] = {name: (msb, lsb) for name, (_, msb, lsb) in declared(match.group(2)).items()}
    return widths


def read_pins(text, instance, pin, widths, ranges):
    span = connection(text, instance, pin)
    if span is None or not text[span[0]:span[1]].strip():
        return [None] * len(port_bits(*widths))
    return expand(text[span[0]:span[1]], ranges)


# ============================================================================
# Tool runs
# ============================================================================


def run_logged(command, log, cwd=None):
    with open(log, "w") as stream:
        return subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, cwd=cwd).returncode


def write_reference(arguments, unit, output, parameters, blackboxes):
    command = [SYNTH_EXE, "ref", "--top", unit, "--threads", str(arguments.threads)]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]
    for library in arguments.libs:
        command += ["--lib", library]
    for box in blackboxes:
        command += ["--blackbox", box]
    if blackboxes:
        command.append("--boxes-by-parameters")
    command += ["-o", str(output), "--findings", f"{output}.findings"]
    command += arguments.sources
    log = Path(f"{output}.log")
    if run_logged(command, log) != 0 or not output.is_file():
        raise PartError(f"reference of {unit} not written, see {log}")
    return output


def synthesize(arguments, unit, folder, parameters, blackboxes):
    """One gatesyn run of the part script, its netlist and stages in folder."""
    folder.mkdir(parents=True, exist_ok=True)
    command = [SYNTH_EXE, str(Path(__file__).with_name("equiv_units.tcl")), unit, arguments.list,
               arguments.sdc, str(folder), str(arguments.threads), " ".join(blackboxes),
               " ".join(f"{name}={value}" for name, value in parameters)] + arguments.libs
    log = folder / "synth.log"
    status = run_logged(command, log)
    text = log.read_text(errors="replace")
    if status != 0 or re.search(r"SDC-002|^ERROR", text, re.MULTILINE):
        raise PartError(f"synthesis of {unit} failed, see {log}")
    netlist = folder / f"{unit}.v"
    if not netlist.is_file() or netlist.stat().st_size == 0:
        raise PartError(f"synthesis of {unit} wrote no netlist, see {log}")
    return netlist


def open_values(findings):
    """Findings that leave values open in the reference."""
    kinds = ("x", "z", "undriven", "full_case", "parallel_case")
    return [line.strip() for line in Path(findings).read_text().splitlines()
            if line.split(" ", 1)[0] in kinds]


def write_job(folder, reference, reference_text, reference_top, candidate, candidate_top, stages, arguments,
              from_reset=False):
    """Folder with the inputs one level down and the job file."""
    if folder.exists():
        shutil.rmtree(folder)
    inputs = folder / "in"
    inputs.mkdir(parents=True)
    (inputs / "ref.v").write_text(reference_text)
    shutil.copy(f"{reference}.boxes", inputs / "ref.v.boxes")
    (inputs / "netlist.v").write_text(candidate)
    # The checker refuses paths through symbolic links, so the stages are
    # shared by hard links.
    shutil.copytree(stages, inputs / "stages", copy_function=os.link)

    clocks = sorted(set(clock_bits(Path(reference).read_text())))
    if not clocks:
        raise PartError(f"no clock port in {reference}")
    libraries = ", ".join(f"'{library}'" for library in arguments.libs)
    candidate_name = candidate_top.replace("'", "''")
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{reference_top}'",
        f"verilog_design2_top: '{candidate_name}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: [" + ", ".join(f"'{clock}'" for clock in clocks) + "]",
    ]
    if len(clocks) > 1:
        lines.append("control_rule: off")
    if from_reset:
        lines += [f"reset: {{{arguments.reset}: 0}}", f"reset_cycles: {arguments.reset_cycles}"]
    lines += [
        "hints: ['in/stages']",
        f"threads: {arguments.threads}",
        f"budget_wall_s: {arguments.budget}",
        "report_json: 'report.json'",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def run_job(folder):
    return run_logged([EQUIV_EXE, "--config", "job.yaml"], folder / "equiv.log", cwd=folder)


# ============================================================================
# Parts
# ============================================================================


class Part:
    def __init__(self, name, unit, parameters, box, candidate=None):
        self.name = name
        self.unit = unit
        self.parameters = parameters
        self.box = box
        self.candidate = candidate
        self.instances = 1
        self.reference = None
        self.box_of_instance = {}
        self.widths = {}
        self.cut_inputs = {}
        self.cut_outputs = None
        self.result = (NOT_RUN, 0.0, 0, [])

    def open_bits(self):
        inputs = sum(len(bits) for pins in self.cut_inputs.values() for bits in pins.values())
        outputs = sum(len(bits) for bits in (self.cut_outputs or {}).values())
        return inputs + outputs

    def folder(self, work):
        return work / "parts" / self.name

    def parameter_text(self):
        return ", ".join(f"{key}={literal_value(value)}" for key, value in self.parameters) or "-"


def safe_name(name):
    return re.sub(r"[^\w.-]", "_", name.lstrip("\\"))


def is_unit_name(name, units):
    return VARIANT.sub("", name.lstrip("\\")) in units


def find_parts(arguments, work, units, modules):
    """Every part of the design, from the top down. Each part's reference
    names the boxes below it with their parameters. With a netlist, each
    module of it is a part, paired with its box instance by instance."""
    top = Part(arguments.top if modules is None else safe_name(arguments.top), arguments.top, [],
               arguments.top, arguments.top if modules is not None else None)
    parts = {top.name: top}
    by_candidate = {}
    queue = [top]
    while queue:
        part = queue.pop(0)
        folder = part.folder(work)
        folder.mkdir(parents=True, exist_ok=True)
        boxed = [unit for unit in units if unit != part.unit]
        part.reference = write_reference(arguments, part.unit, folder / f"{part.unit}.ref.v", part.parameters, boxed)
        boxes = {name: value for name, value in read_boxes(f"{part.reference}.boxes").items() if value[0] in units}
        part.box_of_instance = instances(part.reference.read_text(), lambda name: name in boxes)

        if modules is None:
            for instance, box in sorted(part.box_of_instance.items()):
                unit, parameters = boxes[box]
                name = f"{unit}.{box.rsplit('__', 1)[-1]}" if box != unit else unit
                if name in parts:
                    parts[name].instances += 1
                    continue
                parts[name] = Part(name, unit, parameters, box)
                queue.append(parts[name])
            continue

        if part.candidate not in modules:
            raise PartError(f"the netlist has no module {part.candidate}")
        parent_text = modules[part.candidate]
        parent_ranges = declared(split_module(parent_text)[1])
        widths = box_widths(f"{part.reference}.boxes")
        children = instances(parent_text, lambda name: name in modules)
        if set(children) != set(part.box_of_instance):
            differ = sorted(set(children) ^ set(part.box_of_instance))
            raise PartError(f"part instances of {part.candidate} in the netlist and its reference differ: {differ[:8]}")
        for instance, module in sorted(children.items()):
            box = part.box_of_instance[instance]
            part.widths[instance] = widths[box]
            unread = unused_bits(modules[module], "input")
            if unread:
                part.cut_inputs[instance] = unread
            left_open = {}
            for port, bits in unused_bits(modules[module], "output").items():
                values = read_pins(parent_text, instance, port, widths[box][port], parent_ranges)
                left_open[port] = {bit for bit, value in zip(port_bits(*widths[box][port]), values)
                                   if bit in bits and (value is None or value.startswith("_NC")
                                                       or token_count(parent_text, value) == 1)}
            if module in by_candidate:
                child = by_candidate[module]
                child.cut_outputs = {port: bits & left_open.get(port, set())
                                     for port, bits in child.cut_outputs.items()}
                if by_candidate[module].box != box:
                    raise PartError(f"netlist module {module} stands for both {by_candidate[module].box} and {box}")
                by_candidate[module].instances += 1
                continue
            unit, parameters = boxes[box]
            name = safe_name(module)
            if name in parts:
                raise PartError(f"two netlist modules are both named {name} here")
            parts[name] = Part(name, unit, parameters, box, candidate=module)
            parts[name].cut_outputs = left_open
            by_candidate[module] = parts[name]
            queue.append(parts[name])
    return list(parts.values())


def prove_part(arguments, work, units, part, modules):
    """Synthesis of the part alone for its stages, then its proof against the
    reference, with its own parts as boxes."""
    start = time.monotonic()
    folder = part.folder(work)
    boxed = [unit for unit in units if unit != part.unit]
    netlist = synthesize(arguments, part.unit, folder / "synth", part.parameters, boxed)
    if modules is None:
        own = netlist_modules(netlist)
        if part.unit not in own:
            raise PartError(f"{netlist} has no module {part.unit}")
        text, candidate_top = own[part.unit], part.unit
        is_part = lambda name: name != part.unit and (name in own or is_unit_name(name, units))
    else:
        # A module copied for one instance can have an escaped name, which
        # the checker does not take for a top, so it gets a plain one
        candidate_top = re.sub(r"\W", "_", part.candidate.lstrip("\\"))
        text = MODULE.sub(f"module {candidate_top} (", modules[part.candidate], count=1)
        is_part = lambda name: name != part.candidate and name in modules
    text, boxes = rename_boxes(text, part.box_of_instance, is_part, f"{part.name}")
    reference_text = part.reference.read_text()
    if part.cut_inputs:
        reference_text = cut_inputs(reference_text, part.cut_inputs, part.widths)
        text = cut_inputs(text, part.cut_inputs, part.widths)
    outputs = {port: bits for port, bits in (part.cut_outputs or {}).items() if bits}
    if outputs:
        reference_text = cut_outputs(reference_text, outputs)
        text = cut_outputs(text, outputs)
    write_job(folder / "job", part.reference, reference_text, part.unit, text, candidate_top,
              folder / "synth" / "stages", arguments, from_reset=part.unit in arguments.from_reset.split())
    status = run_job(folder / "job")
    return status, time.monotonic() - start, cell_count(text) - boxes, open_values(f"{part.reference}.findings")


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--units", required=True, help="part modules, separated by spaces")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--libs", required=True, nargs="+")
    parser.add_argument("--netlist", type=Path, help="a netlist that keeps the parts, proved module by module")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--only", default="", help="prove only the parts of these modules")
    parser.add_argument("--from-reset", default="", help="modules proved from a reset, not from any power-up state")
    parser.add_argument("--reset", default="i_rst_n", help="the active-low reset of --from-reset")
    parser.add_argument("--reset-cycles", type=int, default=2)
    arguments = parser.parse_args()

    for program in (SYNTH_EXE, EQUIV_EXE):
        if shutil.which(program) is None:
            fail(f"{program} is not on PATH")
    arguments.sources = read_file_list(arguments.list)
    arguments.list = str(Path(arguments.list).resolve())
    arguments.sdc = str(Path(arguments.sdc).resolve())
    units = [unit for unit in arguments.units.split() if unit != arguments.top]
    work = arguments.work.resolve()
    if (work / "parts").exists():
        shutil.rmtree(work / "parts")

    # Parts and their references, from the top down
    try:
        modules = netlist_modules(arguments.netlist) if arguments.netlist else None
        parts = find_parts(arguments, work, units, modules)
    except PartError as error:
        fail(str(error))
    only = set(arguments.only.split())
    chosen = [part for part in parts if not only or part.unit in only]
    if modules is not None:
        # The largest modules first, so that the longest proofs overlap
        chosen.sort(key=lambda part: -len(modules[part.candidate]))
    print(f"equiv-units: {len(parts)} parts, {len(chosen)} to prove", flush=True)

    # Each part synthesized alone and proved
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(prove_part, arguments, work, units, part, modules): part for part in chosen}
        for future in concurrent.futures.as_completed(futures):
            part = futures[future]
            try:
                part.result = future.result()
            except PartError as error:
                print(f"equiv-units: {part.name}: {error}", file=sys.stderr, flush=True)
                part.result = (FAILED, 0.0, 0, [])
            status, seconds, cells, _ = part.result
            print(f"equiv-units: {part.name} ({part.parameter_text()}): {EXIT_TEXT.get(status, 'failed')} "
                  f"in {seconds:.0f} s, {cells} cells", flush=True)

    # Summary
    rows = ["part\tunit\tparameters\tinstances\tcells\tstart\topen bits\tresult\tseconds\topen values"]
    for part in parts:
        status, seconds, cells, open_list = part.result
        start = "reset" if part.unit in arguments.from_reset.split() else "any"
        rows.append("\t".join([part.name, part.unit, part.parameter_text(), str(part.instances), str(cells), start, str(part.open_bits()),
                               EXIT_TEXT.get(status, "failed"), f"{seconds:.0f}", "; ".join(open_list) or "-"]))
    (work / "summary.tsv").write_text("\n".join(rows) + "\n")
    failed = [part.name for part in chosen if part.result[0] != 0]
    print(f"equiv-units: {len(chosen) - len(failed)} of {len(chosen)} parts equivalent, "
          f"summary in {work / 'summary.tsv'}")
    if failed:
        print(f"equiv-units: failed or undecided: {failed}", file=sys.stderr)
        sys.exit(1)
    if len(chosen) < len(parts):
        print(f"equiv-units: {len(parts) - len(chosen)} parts not proved in this run", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
