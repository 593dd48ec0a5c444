# ============================================================================
# simulation.py  Build and run cocotb testbenches on the simulator
# ============================================================================

import os
import shlex
from pathlib import Path

from cocotb_tools.runner import VerilatorControlFile, get_runner

REPO = Path(__file__).resolve().parent.parent
RTL = REPO / "rtl"
DV = REPO / "dv"
BUILD = REPO / "build" / "sim"
WAIVERS = RTL / "lint_waivers.vlt"

# Random start state, fixed unless overridden
DEFAULT_SEED = 20261220

# Lint warnings are judged by make lint against the waiver file, so the
# test build does not stop on them. Every other warning stays fatal.
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-lint",
    "-Wno-style",
]


class SimBuildError(RuntimeError):
    """The testbench did not compile, so no test ran."""


class SimTestFailure(AssertionError):
    """A cocotb test failed, or the simulation stopped on an assertion."""


def read_file_list(path):
    """Sources of a .f list, nested lists resolved against their own folder."""
    path = Path(path)
    sources = []
    words = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0]
        words.extend(shlex.split(line))

    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            sources.extend(read_file_list(path.parent / words[index + 1]))
            index += 2
            continue
        if word.startswith("+") or word.startswith("-"):
            raise ValueError(f"{path}: option {word} is not handled")
        sources.append((path.parent / word).resolve())
        index += 1

    for source in sources:
        if not source.is_file():
            raise FileNotFoundError(f"{path}: {source} does not exist")
    return sources


def design_sources(build="gmb_bf64"):
    """Synthesizable list of a build plus the macro models."""
    return read_file_list(RTL / f"{build}.f") + read_file_list(RTL / "sim_models.f")


def seed():
    return int(os.environ.get("GMB_SEED", DEFAULT_SEED))


def build(toplevel, sources, name=None, parameters=None, defines=None, build_args=()):
    """Compile one toplevel into build/sim/<name> and return its runner."""
    runner = get_runner("verilator")
    all_sources = [Path(source) for source in sources]
    if WAIVERS.is_file():
        all_sources.append(VerilatorControlFile(WAIVERS))

    build_dir = BUILD / (name or toplevel)
    try:
        runner.build(
            sources=all_sources,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            build_args=BUILD_ARGS + list(build_args),
            parameters=parameters or {},
            defines=defines or {},
            timescale=("1ns", "1ps"),
            waves=bool(int(os.environ.get("WAVES", "0"))),
            always=True,
        )
    except (RuntimeError, SystemExit, OSError) as error:
        raise SimBuildError(f"{toplevel}: build failed in {build_dir}") from error
    return runner


def run(runner, toplevel, test_module, testcase=None, extra_env=None):
    """Run cocotb tests of test_module and fail on any failed test."""
    run_seed = seed()
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=run_seed,
            plusargs=[
                "+verilator+rand+reset+2",
                f"+verilator+seed+{run_seed}",
            ],
            extra_env=extra_env or {},
            test_dir=runner.build_dir,
            timescale=("1ns", "1ps"),
        )
    except (SystemExit, RuntimeError) as error:
        # The runner exits on a failed test and raises when the simulator
        # itself stops, as it does on a failed assertion.
        raise SimTestFailure(f"{toplevel}: {test_module} failed ({error})") from error
