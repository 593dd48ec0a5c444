# ============================================================================
# simulation.py  Build and run cocotb testbenches on the simulator
# ============================================================================

import fcntl
import hashlib
import os
import re
import shlex
import shutil
from contextlib import contextmanager
from pathlib import Path

from cocotb_tools.runner import VerilatorControlFile, get_runner

REPO = Path(__file__).resolve().parent.parent
RTL = REPO / "rtl"
DV = REPO / "dv"
FORMAL = REPO / "formal"
BUILD = REPO / "build" / "sim"
WAIVERS = RTL / "lint_waivers.vlt"
EXCLUSIONS = DV / "coverage" / "exclusions.vlt"

# Line and branch data of every run, read by make coverage
COVERAGE_DIR = Path(os.environ.get("GMB_COVERAGE_DIR", REPO / "build" / "coverage"))
COVERAGE_DATA = COVERAGE_DIR / "data"

# Lines of the simulation log shown with a failure
LOG_TAIL = 40

# Random start state, fixed unless overridden
DEFAULT_SEED = 20261220

# Concurrent assertions of the three proved properties, bound into the units
# of every top-level build
ASSERTION_SOURCES = [
    FORMAL / "gmb_fv_bind_buffer.sv",
    FORMAL / "gmb_fv_sum_slice.sv",
    FORMAL / "gmb_fv_sum_node.sv",
    FORMAL / "gmb_fv_abandon_progress.sv",
    FORMAL / "gmb_fv_bind_sum.sv",
    FORMAL / "gmb_fv_bind_record.sv",
]

# Lint warnings are judged by make lint against the waiver file, so the
# test build does not stop on them. Every other warning stays fatal. Every
# build carries line and branch points, so the test run also gives the
# coverage data and no second run is needed. The mutant runs leave them out
# with GMB_COVERAGE=0. Large functions are split, because the compiler
# takes many minutes over one evaluation function of a top-level build,
# where the split parts compile side by side in a fraction of that.
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-lint",
    "-Wno-style",
    "--output-split",
    "10000",
    "--output-split-cfuncs",
    "2000",
]
if os.environ.get("GMB_COVERAGE", "1") != "0":
    BUILD_ARGS.append("--coverage-line")

# The simulator runtime is compiled again for every build, so a compiler
# cache is used where one is installed. Mutant copies share the cache of the
# repository through the environment.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))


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
    """Synthesizable list of a build, the macro models and the bound checkers."""
    sources = read_file_list(RTL / f"{build}.f") + read_file_list(RTL / "sim_models.f")
    return sources + ASSERTION_SOURCES


def seed():
    return int(os.environ.get("GMB_SEED", DEFAULT_SEED))


@contextmanager
def build_lock(build_dir):
    """Hold one build folder for one process, so parallel workers share it."""
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(lock, fcntl.LOCK_UN)


def build_key(toplevel, sources, parameters, defines, build_args):
    """Digest of everything that goes into a build, sources by content."""
    digest = hashlib.sha256()
    for item in (toplevel, sorted((parameters or {}).items()), sorted((defines or {}).items()), list(build_args)):
        digest.update(repr(item).encode())
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


def build(toplevel, sources, name=None, parameters=None, defines=None, build_args=()):
    """Compile one toplevel into build/sim/<name> and return its runner.

    A build whose inputs have not changed since its last compile is used
    as it is, so each toplevel is compiled once however many test workers
    ask for it.
    """
    runner = get_runner("verilator")
    all_sources = [Path(source) for source in sources]
    control_files = [path for path in (WAIVERS, EXCLUSIONS) if path.is_file()]

    build_dir = BUILD / (name or toplevel)
    waves = bool(int(os.environ.get("WAVES", "0")))
    arguments = BUILD_ARGS + list(build_args)
    key = build_key(toplevel, all_sources + control_files, parameters, defines, arguments + [f"waves={waves}"])
    stamp = build_dir / "build.key"

    with build_lock(build_dir):
        if stamp.is_file() and stamp.read_text() == key and (build_dir / toplevel).is_file():
            runner.build_dir = build_dir
            return runner
        stamp.unlink(missing_ok=True)
        try:
            runner.build(
                sources=all_sources + [VerilatorControlFile(path) for path in control_files],
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                build_args=arguments,
                parameters=parameters or {},
                defines=defines or {},
                timescale=("1ns", "1ps"),
                waves=waves,
                always=True,
            )
        except (RuntimeError, SystemExit, OSError) as error:
            raise SimBuildError(f"{toplevel}: build failed in {build_dir}") from error
        stamp.write_text(key)
    return runner


RUN_COUNTS = {}


def run_label(build_dir, test_module, testcase):
    """Name of one run, from its build and the pytest node that started it.

    A second run from the same node gets a number, so that no run takes the
    folder or the data of another.
    """
    node = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0]
    if node:
        path, _, name = node.partition("::")
        name = f"{Path(path).stem}_{name}"
    else:
        name = str(testcase or test_module)
    label = re.sub(r"[^A-Za-z0-9_.-]+", "_", f"{build_dir.name}_{name}").strip("_")
    count = RUN_COUNTS.get(label, 0)
    RUN_COUNTS[label] = count + 1
    return f"{label}_{count}" if count else label


def run(runner, toplevel, test_module, testcase=None, extra_env=None):
    """Run cocotb tests of test_module and fail on any failed test.

    Each run has its own folder under the build, so runs of one build can
    go side by side, and leaves its line and branch data in the coverage
    folder and its log beside the results.
    """
    run_seed = seed()
    build_dir = Path(runner.build_dir)
    label = run_label(build_dir, test_module, testcase)
    test_dir = build_dir / "runs" / label
    test_dir.mkdir(parents=True, exist_ok=True)
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    data_file = COVERAGE_DATA / f"{label}.dat"
    data_file.unlink(missing_ok=True)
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
                f"+verilator+coverage+file+{data_file}",
            ],
            extra_env=extra_env or {},
            test_dir=test_dir,
            timescale=("1ns", "1ps"),
            log_file=test_dir / "simulation.log",
        )
    except (SystemExit, RuntimeError) as error:
        # The runner exits on a failed test and raises when the simulator
        # itself stops, as it does on a failed assertion.
        log = test_dir / "simulation.log"
        tail = "\n".join(log.read_text(errors="replace").splitlines()[-LOG_TAIL:]) if log.is_file() else ""
        raise SimTestFailure(f"{toplevel}: {test_module} failed ({error}), log {log}:\n{tail}") from error
    finally:
        record_cover_points(test_dir / "simulation.log", label)


COVER_LINE = re.compile(r"\bcover (C\d+ [^:]*): (\d+)\s*$")


def record_cover_points(log, label):
    """Copy the cover counts that the testbench logs to the coverage folder."""
    if not log.is_file():
        return
    counts = []
    for line in log.read_text(errors="replace").splitlines():
        match = COVER_LINE.search(line)
        if match:
            counts.append(f"{match.group(1)}\t{match.group(2)}\n")
    target = COVERAGE_DIR / "cover" / f"{label}.tsv"
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(counts))


# ============================================================================
# File lists for other simulators
# ============================================================================


def main():
    """Print the sources of the testbench top around one build, one a line."""
    import argparse
    import sys

    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=["gmb_bf64", "gmb_bf128"])
    arguments = parser.parse_args()
    sys.path.insert(0, str(DV))
    from tb import top_build

    for source in design_sources(arguments.build) + top_build.TB_SOURCES:
        print(source)


if __name__ == "__main__":
    main()
