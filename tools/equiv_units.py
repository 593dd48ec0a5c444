#!/usr/bin/env python3
# ============================================================================
# equiv_units.py  eqcheck of a build netlist, unit by unit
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

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
BOX_COMMENT = re.compile(r"^// (\S+): (\S+)(?: #\((.*)\))?\s*$")
BOX_MODULE = re.compile(r"^module (\S+?)\(")
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
CLOCK_PORT = re.compile(r"^\s*input\s+(i_[a-z_]*clk)\s*;", re.MULTILINE)

EXIT_TEXT = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job refused",
    5: "could not run",
    -2: "not run",
}
NOT_RUN = -2


def literal_value(text):
    """A sized literal such as 32'sh0000000c as a decimal number."""
    match = re.fullmatch(r"(\d+)'s?([bodh])([0-9a-fA-F_]+)", text.strip())
    if not match:
        return text.strip()
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2)]
    return str(int(match.group(3).replace("_", ""), base))


def fail(message):
    print(f"equiv-units: error: {message}", file=sys.stderr)
    sys.exit(1)


# ============================================================================
# Sources and netlist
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
                match = BOX_MODULE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = "".join(lines)
                name = None
    if name is not None:
        fail(f"{path}: module {name} has no end")
    return modules


def instances(text, names):
    """Instance name to module, for the instances of the modules named."""
    found = {}
    for line in text.splitlines():
        match = INSTANCE.match(line)
        if match and match.group(1) in names:
            found[match.group(2).strip()] = match.group(1)
    return found


def cell_count(text):
    return sum(1 for line in text.splitlines() if INSTANCE.match(line))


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
        match = BOX_MODULE.match(line)
        if match and match.group(1) not in boxes:
            boxes[match.group(1)] = (match.group(1), [])
    return boxes


# ============================================================================
# References and jobs
# ============================================================================


def write_reference(arguments, top, output, parameters=(), blackboxes=(), boxes_by_parameters=False):
    command = [SYNTH_EXE, "ref", "--top", top, "--threads", str(arguments.threads)]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]
    for library in arguments.libs:
        command += ["--lib", library]
    for box in blackboxes:
        command += ["--blackbox", box]
    if boxes_by_parameters:
        command.append("--boxes-by-parameters")
    command += ["-o", str(output), "--findings", f"{output}.findings"]
    command += arguments.sources
    log = Path(f"{output}.log")
    with open(log, "w") as stream:
        status = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT).returncode
    if status != 0 or not output.is_file():
        raise RuntimeError(f"reference of {top} not written, see {log}")
    return output


def open_values(findings):
    """Findings that leave values open in the reference."""
    kinds = ("x", "z", "undriven", "full_case", "parallel_case")
    return [line.strip() for line in Path(findings).read_text().splitlines()
            if line.split(" ", 1)[0] in kinds]


def link_tree(source, target):
    # The checker refuses paths through symbolic links, so the stages are
    # shared by hard links.
    shutil.copytree(source, target, copy_function=os.link)


def write_job(folder, reference, reference_top, candidate, candidate_top, arguments):
    """Folder with the inputs one level down and the job file."""
    if folder.exists():
        shutil.rmtree(folder)
    inputs = folder / "in"
    inputs.mkdir(parents=True)
    shutil.copy(reference, inputs / "ref.v")
    shutil.copy(f"{reference}.boxes", inputs / "ref.v.boxes")
    (inputs / "netlist.v").write_text(candidate)
    link_tree(arguments.stages, inputs / "stages")

    clocks = sorted(set(CLOCK_PORT.findall(Path(reference).read_text())))
    if not clocks:
        raise RuntimeError(f"no clock port in {reference}")
    libraries = ", ".join(f"'{library}'" for library in arguments.libs)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{reference_top}'",
        f"verilog_design2_top: '{candidate_top}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: [" + ", ".join(f"'{clock}'" for clock in clocks) + "]",
    ]
    if len(clocks) > 1:
        lines.append("control_rule: off")
    lines += [
        "hints: ['in/stages']",
        f"budget_wall_s: {arguments.budget}",
        "report_json: 'report.json'",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def synthesize(arguments, top, folder, parameters=(), blackboxes=()):
    """One gatesyn run of the unit script, its netlist and stages in folder."""
    folder.mkdir(parents=True, exist_ok=True)
    command = [SYNTH_EXE, str(Path(__file__).with_name("equiv_units.tcl")), top, arguments.list,
               arguments.sdc, str(folder), str(arguments.threads), " ".join(blackboxes),
               " ".join(f"{name}={value}" for name, value in parameters)] + arguments.libs
    log = folder / "synth.log"
    with open(log, "w") as stream:
        status = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT).returncode
    text = log.read_text(errors="replace")
    if status != 0 or re.search(r"SDC-002|^ERROR", text, re.MULTILINE):
        raise RuntimeError(f"synthesis of {top} failed, see {log}")
    netlist = folder / f"{top}.v"
    if not netlist.is_file() or netlist.stat().st_size == 0:
        raise RuntimeError(f"synthesis of {top} wrote no netlist, see {log}")
    return netlist


def run_job(folder):
    start = time.monotonic()
    with open(folder / "equiv.log", "w") as log:
        status = subprocess.run([EQUIV_EXE, "--config", "job.yaml"], cwd=folder,
                                stdout=log, stderr=subprocess.STDOUT).returncode
    return status, time.monotonic() - start


# ============================================================================
# Main
# ============================================================================


def check_unit(arguments, work, name, unit, parameters):
    """Synthesis, reference and proof of one unit under one parameter set."""
    start = time.monotonic()
    folder = work / "units" / name
    netlist = synthesize(arguments, unit, folder / "synth", parameters=parameters)
    reference = write_reference(arguments, unit, folder / f"{unit}.ref.v", parameters=parameters)
    modules = netlist_modules(netlist)
    if list(modules) != [unit]:
        raise RuntimeError(f"{netlist} holds {sorted(modules)}, expected {unit} alone")
    arguments_for_job = argparse.Namespace(**vars(arguments))
    arguments_for_job.stages = folder / "synth" / "stages"
    write_job(folder / "job", reference, unit, modules[unit], unit, arguments_for_job)
    status, _ = run_job(folder / "job")
    return status, time.monotonic() - start, cell_count(modules[unit]), open_values(f"{reference}.findings")


def check_glue(arguments, work, units):
    """The top with every unit as a box, and the boxes with their parameters."""
    start = time.monotonic()
    folder = work / "glue"
    netlist = synthesize(arguments, arguments.top, folder / "synth", blackboxes=units)
    reference = write_reference(arguments, arguments.top, folder / f"{arguments.top}.ref.v",
                                blackboxes=units, boxes_by_parameters=True)
    boxes = {name: value for name, value in read_boxes(f"{reference}.boxes").items() if value[0] in units}

    # The box names of both runs come from the same parameters; they must
    # meet instance by instance.
    modules = netlist_modules(netlist)
    if arguments.top not in modules:
        raise RuntimeError(f"{netlist} has no module {arguments.top}")
    top_text = modules[arguments.top]
    box_modules = set(boxes) | {name for name in modules if name != arguments.top}
    box_modules |= {name for name in re.findall(r"^\s*(\w+)\s", top_text, re.MULTILINE)
                    if re.sub(r"__[0-9a-f]+$", "", name) in units}
    netlist_instances = instances(top_text, box_modules)
    reference_instances = instances(reference.read_text(), set(boxes))
    if set(netlist_instances) != set(reference_instances):
        differ = sorted(set(netlist_instances) ^ set(reference_instances))
        raise RuntimeError(f"unit instances of the glue netlist and its reference differ: {differ[:8]}")

    # Each box of the netlist takes the name of the reference's box at the
    # same instance
    lines = []
    for line in top_text.splitlines(keepends=True):
        match = INSTANCE.match(line)
        if match and match.group(1) in box_modules:
            line = line[:match.start(1)] + reference_instances[match.group(2).strip()] + line[match.end(1):]
        lines.append(line)
    top_text = "".join(lines)
    missing = sorted(set(units) - {boxes[box][0] for box in reference_instances.values()})
    if missing:
        raise RuntimeError(f"units not found in {arguments.top}: {missing}")

    arguments_for_job = argparse.Namespace(**vars(arguments))
    arguments_for_job.stages = folder / "synth" / "stages"
    write_job(folder / "job", reference, arguments.top, top_text, arguments.top, arguments_for_job)
    status = NOT_RUN if arguments.skip_glue else run_job(folder / "job")[0]
    used = {box: sum(1 for value in reference_instances.values() if value == box)
            for box in set(reference_instances.values())}
    result = (status, time.monotonic() - start, cell_count(top_text) - len(netlist_instances),
              open_values(f"{reference}.findings"))
    return result, boxes, used


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--units", required=True, help="unit modules, separated by spaces")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--libs", required=True, nargs="+")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--only", default="", help="prove only these units, after the glue")
    parser.add_argument("--skip-glue", action="store_true", help="synthesize the glue for its boxes, prove it not")
    arguments = parser.parse_args()

    for program in (SYNTH_EXE, EQUIV_EXE):
        if shutil.which(program) is None:
            fail(f"{program} is not on PATH")
    arguments.sources = read_file_list(arguments.list)
    arguments.list = str(Path(arguments.list).resolve())
    arguments.sdc = str(Path(arguments.sdc).resolve())
    units = arguments.units.split()
    work = arguments.work.resolve()
    for folder in (work / "glue", work / "units"):
        if folder.exists():
            shutil.rmtree(folder)

    # The glue first, since its reference names the parameter sets
    try:
        glue, boxes, used = check_glue(arguments, work, units)
    except RuntimeError as error:
        fail(str(error))
    jobs = [{"name": arguments.top, "unit": f"{arguments.top} without units", "parameters": "-",
             "instances": 1, "result": glue}]
    print(f"equiv-units: {arguments.top} glue: {EXIT_TEXT.get(glue[0], glue[0])} in {glue[1]:.0f} s, "
          f"{glue[2]} cells", flush=True)

    # Each parameter set of each unit, synthesized and proved alone
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {}
        only = set(arguments.only.split())
        for box, count in sorted(used.items()):
            unit, parameters = boxes[box]
            if only and unit not in only:
                continue
            name = f"{unit}.{box.rsplit('__', 1)[-1]}" if box != unit else unit
            text = ", ".join(f"{key}={literal_value(value)}" for key, value in parameters) or "-"
            job = {"name": name, "unit": unit, "parameters": text, "instances": count}
            futures[pool.submit(check_unit, arguments, work, name, unit, parameters)] = job
            jobs.append(job)
        for future in concurrent.futures.as_completed(futures):
            job = futures[future]
            try:
                job["result"] = future.result()
            except RuntimeError as error:
                print(f"equiv-units: {job['name']}: {error}", file=sys.stderr, flush=True)
                job["result"] = (-1, 0.0, 0, [])
            status, seconds, cells, _ = job["result"]
            print(f"equiv-units: {job['name']}: {EXIT_TEXT.get(status, 'failed')} in {seconds:.0f} s, "
                  f"{cells} cells", flush=True)

    # Summary
    rows = ["job\tunit\tparameters\tinstances\tcells\tresult\tseconds\topen values"]
    for job in jobs:
        status, seconds, cells, open_list = job["result"]
        rows.append("\t".join([job["name"], job["unit"], job["parameters"], str(job["instances"]), str(cells),
                               EXIT_TEXT.get(status, "failed"), f"{seconds:.0f}", "; ".join(open_list) or "-"]))
    (work / "summary.tsv").write_text("\n".join(rows) + "\n")
    failed = [job["name"] for job in jobs if job["result"][0] != 0]
    cells = sum(job["result"][2] * job["instances"] for job in jobs)
    print(f"equiv-units: {len(jobs) - len(failed)} of {len(jobs)} jobs equivalent, {cells} cells in all, "
          f"summary in {work / 'summary.tsv'}")
    if failed:
        print(f"equiv-units: failed or undecided: {failed}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
