# ============================================================================
# netlist_sim.py  Top-level case on the synthesized small build
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
DV = REPO / "dv"
BUILD = Path(os.environ.get("GMB_NETLIST_WORK", REPO / "build" / "netlist")).resolve()

# Cover counts and line data of this run stay apart from those of make test
os.environ.setdefault("GMB_COVERAGE_DIR", str(BUILD / "coverage"))
os.environ["GMB_COVERAGE"] = "0"
sys.path[:0] = [str(DV), str(DV / "top")]

import cocotb_tools.config  # noqa: E402
from cocotb_tools.runner import get_results, get_runner  # noqa: E402

import simulation  # noqa: E402
from tb import top_build  # noqa: E402

TOPLEVEL = top_build.TOPLEVEL
NETLIST_TOP = "gmb_bf64"
WRAPPER = DV / "netlist" / "gmb_bf64_gates.sv"
PUBLIC = DV / "netlist" / "netlist_public.vlt"

# The SRAM probe is bound into the RAM wrapper, which the netlist does not
# keep, so the testbench counter stays at zero and no case here reads it.
TB_SOURCES = [source for source in top_build.TB_SOURCES if source.name != "gmb_tb_ram_probe.sv"]

# Only the testbench top is visible to the test, so the simulator can
# optimise the netlist. The cell models carry their own time scale, and
# their specify blocks are ignored.
BUILD_ARGS = [
    "-DGMB_TB_NETLIST",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-SPECIFYIGN",
    "-Wno-TIMESCALEMOD",
    "-Wno-MULTIDRIVEN",
    "--output-split",
    "20000",
    "--output-split-cfuncs",
    "4000",
]


MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)


def verilator_cell_models(cell_models, flop_models, replacements=()):
    """The kit's models, with its flip-flop rewrites in place of the tabled ones.

    The flip-flops of the sequential models are built from tables. The
    platform ships plain rewrites of them for Verilator, which are used in
    their place, and the rest of the sequential file is copied without them.
    A replacement file takes the place of the kit's modules of the same names
    in the same way.
    """
    overrides = [Path(flop_models)] + [Path(replacement) for replacement in replacements]
    rewritten = set()
    for override in overrides:
        rewritten |= set(MODULE.findall(override.read_text()))
    models = list(overrides)
    for model in map(Path, cell_models):
        text = model.read_text()
        if not rewritten & set(MODULE.findall(text)):
            models.append(model)
            continue
        kept = re.sub(r"^module\s+(\w+)\b.*?^endmodule\s*$",
                      lambda match: "" if match.group(1) in rewritten else match.group(0),
                      text, flags=re.MULTILINE | re.DOTALL)
        copy = BUILD / f"{model.stem}_rewritten.v"
        copy.write_text(kept)
        models.append(copy)
    return models


def build(netlist, cell_models, flop_models, replacements, jobs, compiler):
    BUILD.mkdir(parents=True, exist_ok=True)
    build_dir = BUILD / "sim"
    sources = ([simulation.RTL / "gmb_pkg.sv", netlist, WRAPPER]
               + verilator_cell_models(cell_models, flop_models, replacements)
               + simulation.read_file_list(simulation.RTL / "sim_models.f") + TB_SOURCES)
    for source in sources:
        if not Path(source).is_file():
            raise SystemExit(f"netlist-sim: {source} does not exist")

    verilator_cpp = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    libs = cocotb_tools.config.libs_dir
    command = (compiler.split() + ["-cc", "--exe", "-Mdir", str(build_dir), "--top-module", TOPLEVEL, "--vpi",
                "--prefix", "Vtop", "-o", TOPLEVEL, "--timescale", "1ns/1ps",
                "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
               + BUILD_ARGS + [str(PUBLIC), str(verilator_cpp)] + [str(source) for source in sources])
    start = time.monotonic()
    log = BUILD / "build.log"
    with open(log, "w") as stream:
        for step in (command, ["make", "-j", str(jobs), "-C", str(build_dir), "-f", "Vtop.mk"]):
            stream.write(" ".join(step) + "\n")
            stream.flush()
            if subprocess.run(step, stdout=stream, stderr=subprocess.STDOUT).returncode != 0:
                raise SystemExit(f"netlist-sim: build failed, see {log}")
    print(f"netlist-sim: built in {time.monotonic() - start:.0f} s, log {log}", flush=True)
    runner = get_runner("verilator")
    runner.build_dir = build_dir
    return runner


def run_case(runner, module, case):
    """One case in a folder of its own. Returns its result text, or None when it passed."""
    test_dir = BUILD / "run" / f"{module}.{case}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    log = test_dir / "simulation.log"
    start = time.monotonic()
    try:
        runner.test(test_module=module, hdl_toplevel=TOPLEVEL, hdl_toplevel_lang="verilog",
                    testcase=case, seed=simulation.seed(),
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{simulation.seed()}"],
                    extra_env={"GMB_TB_BUILD": NETLIST_TOP}, test_dir=test_dir, results_xml=str(results),
                    timescale=("1ns", "1ps"), log_file=log)
    except (SystemExit, RuntimeError) as error:
        print(f"netlist-sim: {module}:{case}: the simulator stopped ({error})", file=sys.stderr)
    seconds = time.monotonic() - start

    # The runner checks the results file only under pytest, so it is read
    # here. A missing or unreadable file fails the case.
    try:
        count, failed = get_results(results)
    except (RuntimeError, OSError) as error:
        return f"no results after {seconds:.0f} s ({error}), log {log}"
    if count == 0:
        return f"no test ran in {seconds:.0f} s, log {log}"
    if count != 1 or failed:
        return f"{failed} of {count} tests failed after {seconds:.0f} s, log {log}"
    print(f"netlist-sim: {module}:{case} passed in {seconds:.0f} s", flush=True)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path, help="netlist with its top renamed gmb_bf64_gates")
    parser.add_argument("--case", required=True, nargs="+", metavar="MODULE:CASE",
                        help="cases to run, each a test module of dv/top and one of its cases")
    parser.add_argument("--cell-models", required=True, nargs="+")
    parser.add_argument("--flop-models", required=True, help="the platform's flip-flop models for Verilator")
    parser.add_argument("--replace", nargs="*", default=[], help="cell models in place of the kit's of the same names")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--compiler", default="verilator", help="command that takes Verilator's options")
    parser.add_argument("--reuse-build", action="store_true", help="run the last build again without compiling")
    arguments = parser.parse_args()
    if not arguments.netlist.is_file():
        raise SystemExit(f"netlist-sim: {arguments.netlist} is missing, run make synth SYNTH_TOP={NETLIST_TOP}")

    cases = []
    for name in arguments.case:
        module, _, case = name.rpartition(":")
        if not module or not case or not (DV / "top" / f"{module}.py").is_file():
            raise SystemExit(f"netlist-sim: {name} is not MODULE:CASE with a test module in dv/top")
        cases.append((module, case))

    if arguments.reuse_build and (BUILD / "sim" / TOPLEVEL).is_file():
        runner = get_runner("verilator")
        runner.build_dir = BUILD / "sim"
    else:
        runner = build(arguments.netlist, arguments.cell_models, arguments.flop_models, arguments.replace,
                       arguments.jobs, arguments.compiler)

    # Every case runs, also after a failure
    failures = {}
    for module, case in cases:
        failure = run_case(runner, module, case)
        if failure is not None:
            failures[f"{module}:{case}"] = failure
            print(f"netlist-sim: {module}:{case} failed, {failure}", file=sys.stderr, flush=True)
    print(f"netlist-sim: {len(cases) - len(failures)} passed, {len(failures)} failed")
    if failures:
        raise SystemExit(1)


if __name__ == "__main__":
    main()
