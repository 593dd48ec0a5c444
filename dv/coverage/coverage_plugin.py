# ============================================================================
# coverage_plugin.py  Coverage builds of the cocotb tests
# ============================================================================

import itertools
import os
import re
import shutil
from pathlib import Path

import simulation

COVERAGE_DIR = Path(os.environ.get("GMB_COVERAGE_DIR", simulation.REPO / "build" / "coverage"))
DATA_DIR = COVERAGE_DIR / "data"
RUN_LIST = COVERAGE_DIR / "runs.tsv"
EXCLUSIONS = Path(__file__).resolve().with_name("exclusions.vlt")

run_numbers = itertools.count()


def pytest_configure(config):
    """Build every toplevel with line and branch points, apart from make test."""
    DATA_DIR.mkdir(parents=True, exist_ok=True)
    RUN_LIST.write_text("")
    simulation.BUILD = COVERAGE_DIR / "sim"
    simulation.BUILD_ARGS.extend(["--coverage-line", str(EXCLUSIONS)])
    simulation.run = keep_coverage(simulation.run)


def keep_coverage(run):
    """Move the data file of each simulation run aside before the next one."""

    def run_with_coverage(runner, toplevel, test_module, testcase=None, extra_env=None):
        build_dir = Path(runner.build_dir)
        data_file = build_dir / "coverage.dat"
        data_file.unlink(missing_ok=True)

        # Each run writes coverage.dat into its build folder, and a later run of
        # the same build would overwrite it.
        label = f"{build_dir.name}_{testcase or test_module}"
        label = re.sub(r"[^A-Za-z0-9_.-]+", "_", label)
        target = DATA_DIR / f"{label}_{next(run_numbers):03d}.dat"
        try:
            run(runner, toplevel, test_module, testcase=testcase, extra_env=extra_env)
        finally:
            if data_file.is_file():
                shutil.move(str(data_file), str(target))
                outcome = target.name
            else:
                outcome = "no data"
            with RUN_LIST.open("a") as runs:
                runs.write(f"{label}\t{outcome}\n")

    return run_with_coverage
