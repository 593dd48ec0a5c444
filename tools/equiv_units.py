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
}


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
        fail(f"reference of {top} not written, see {log}")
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
        fail(f"no clock port in {reference}")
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


def run_job(folder):
    start = time.monotonic()
    with open(folder / "equiv.log", "w") as log:
        status = subprocess.run([EQUIV_EXE, "--config", "job.yaml"], cwd=folder,
                                stdout=log, stderr=subprocess.STDOUT).returncode
    return status, time.monotonic() - start


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--units", required=True, help="unit modules, separated by spaces")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--stages", required=True, type=Path)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--libs", required=True, nargs="+")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    arguments = parser.parse_args()

    for program in (SYNTH_EXE, EQUIV_EXE):
        if shutil.which(program) is None:
            fail(f"{program} is not on PATH")
    arguments.sources = read_file_list(arguments.list)
    units = arguments.units.split()
    work = arguments.work.resolve()
    references = work / "references"
    for folder in (references, work / "jobs"):
        if folder.exists():
            shutil.rmtree(folder)
    references.mkdir(parents=True)

    # Netlist: the top and one module for each kept unit variant
    modules = netlist_modules(arguments.netlist)
    if arguments.top not in modules:
        fail(f"{arguments.netlist} has no module {arguments.top}")
    top_text = modules.pop(arguments.top)
    for name in modules:
        if re.sub(r"(__[0-9a-f]+|\$\d+|\$v\d+)$", "", name) not in units:
            fail(f"{arguments.netlist}: module {name} is not one of the units {units}")
    netlist_instances = instances(top_text, set(modules))

    # Reference of the top with every unit as a box
    top_reference = write_reference(arguments, arguments.top, references / f"{arguments.top}.ref.v",
                                    blackboxes=units, boxes_by_parameters=True)
    boxes = read_boxes(f"{top_reference}.boxes")
    unit_boxes = {name: value for name, value in boxes.items() if value[0] in units}
    reference_instances = instances(top_reference.read_text(), set(unit_boxes))

    # Pair the kept modules with the boxes through their instances. One
    # module can stand for several parameter sets where these do not change
    # its logic, and is then proved against each of them.
    if set(netlist_instances) != set(reference_instances):
        only_netlist = sorted(set(netlist_instances) - set(reference_instances))
        only_reference = sorted(set(reference_instances) - set(netlist_instances))
        fail(f"unit instances differ: netlist alone {only_netlist}, reference alone {only_reference}")
    pairs = {}
    for instance, module in netlist_instances.items():
        pairs.setdefault((module, reference_instances[instance]), []).append(instance)
    unused = sorted(set(modules) - {module for module, _ in pairs})
    if unused:
        fail(f"kept modules without an instance: {unused}")
    missing = sorted(set(units) - {unit_boxes[box][0] for _, box in pairs})
    if missing:
        fail(f"units not found in {arguments.top}: {missing}")

    # Jobs: the top with the units as boxes, then each pair of kept module
    # and parameter set
    jobs = []
    lines = []
    for line in top_text.splitlines(keepends=True):
        match = INSTANCE.match(line)
        if match and match.group(1) in modules:
            box = reference_instances[match.group(2).strip()]
            line = line[:match.start(1)] + box + line[match.end(1):]
        lines.append(line)
    folder = work / "jobs" / arguments.top
    write_job(folder, top_reference, arguments.top, "".join(lines), arguments.top, arguments)
    jobs.append({"name": arguments.top, "unit": f"{arguments.top} without units", "parameters": "",
                 "instances": 1, "cells": cell_count(top_text) - len(netlist_instances), "folder": folder,
                 "open": open_values(f"{top_reference}.findings")})

    for (module, box), members in sorted(pairs.items()):
        unit, parameters = unit_boxes[box]
        name = f"{module.replace('$', '_')}.{box.rsplit('__', 1)[-1]}"
        reference = write_reference(arguments, unit, references / f"{name}.ref.v", parameters=parameters)
        folder = work / "jobs" / name
        write_job(folder, reference, unit, modules[module], module, arguments)
        text = ", ".join(f"{key}={literal_value(value)}" for key, value in parameters)
        jobs.append({"name": name, "unit": unit, "parameters": text, "instances": len(members),
                     "cells": cell_count(modules[module]), "folder": folder,
                     "open": open_values(f"{reference}.findings")})

    # Largest first, so that the last jobs are short
    jobs.sort(key=lambda job: -job["cells"])
    print(f"equiv-units: {len(jobs)} jobs, {args_text(arguments)}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_job, job["folder"]): job for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            job = futures[future]
            job["status"], job["seconds"] = future.result()
            print(f"equiv-units: {job['name']}: {EXIT_TEXT.get(job['status'], 'exit ' + str(job['status']))} "
                  f"in {job['seconds']:.0f} s, {job['cells']} cells", flush=True)

    # Summary
    rows = ["job\tunit\tparameters\tinstances\tcells\tresult\tseconds\topen values"]
    for job in sorted(jobs, key=lambda job: job["name"]):
        rows.append("\t".join([job["name"], job["unit"], job["parameters"] or "-", str(job["instances"]),
                               str(job["cells"]), EXIT_TEXT.get(job["status"], f"exit {job['status']}"),
                               f"{job['seconds']:.0f}", "; ".join(job["open"]) or "-"]))
    (work / "summary.tsv").write_text("\n".join(rows) + "\n")
    failed = [job["name"] for job in jobs if job["status"] != 0]
    cells = sum(job["cells"] * job["instances"] for job in jobs)
    print(f"equiv-units: {len(jobs) - len(failed)} of {len(jobs)} jobs equivalent, {cells} cells in all, "
          f"summary in {work / 'summary.tsv'}")
    if failed:
        print(f"equiv-units: failed or undecided: {failed}", file=sys.stderr)
        sys.exit(1)


def args_text(arguments):
    return f"{arguments.jobs} at a time, {arguments.budget} s each"


if __name__ == "__main__":
    main()
