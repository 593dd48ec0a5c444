# ============================================================================
# netlist_sim.py  Top-level case on the synthesized small build
# ============================================================================

import argparse
import os
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
DV = REPO / "dv"
BUILD = REPO / "build" / "netlist"

# Cover counts and line data of this run stay apart from those of make test
os.environ.setdefault("GMB_COVERAGE_DIR", str(BUILD / "coverage"))
os.environ["GMB_COVERAGE"] = "0"
sys.path[:0] = [str(DV), str(DV / "top")]

import cocotb_tools.config  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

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


def build(netlist, cell_models, jobs):
    BUILD.mkdir(parents=True, exist_ok=True)
    build_dir = BUILD / "sim"
    sources = ([simulation.RTL / "gmb_pkg.sv", netlist, WRAPPER] + [Path(model) for model in cell_models]
               + simulation.read_file_list(simulation.RTL / "sim_models.f") + TB_SOURCES)
    for source in sources:
        if not Path(source).is_file():
            raise SystemExit(f"netlist-sim: {source} does not exist")

    verilator_cpp = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    libs = cocotb_tools.config.libs_dir
    command = (["verilator", "-cc", "--exe", "-Mdir", str(build_dir), "--top-module", TOPLEVEL, "--vpi",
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path, help="netlist with its top renamed gmb_bf64_gates")
    parser.add_argument("--case", required=True)
    parser.add_argument("--cell-models", required=True, nargs="+")
    parser.add_argument("--jobs", type=int, default=4)
    arguments = parser.parse_args()
    if not arguments.netlist.is_file():
        raise SystemExit(f"netlist-sim: {arguments.netlist} is missing, run make synth SYNTH_TOP={NETLIST_TOP}")

    runner = build(arguments.netlist, arguments.cell_models, arguments.jobs)
    start = time.monotonic()
    try:
        simulation.run(runner, TOPLEVEL, "test_top", testcase=arguments.case,
                       extra_env={"GMB_TB_BUILD": NETLIST_TOP})
    except simulation.SimTestFailure as failure:
        print(f"netlist-sim: {arguments.case} failed after {time.monotonic() - start:.0f} s", file=sys.stderr)
        print(failure, file=sys.stderr)
        sys.exit(1)
    print(f"netlist-sim: {arguments.case} passed in {time.monotonic() - start:.0f} s")


if __name__ == "__main__":
    main()
