# ============================================================================
# top_build.py  Build and run the testbench top on the simulator
# ============================================================================

import os

import pytest

import simulation

TOPLEVEL = "gmb_tb_top"
TB_DIR = simulation.DV / "tb"
TB_SOURCES = [
    TB_DIR / "gmb_tb_pkg.sv",
    TB_DIR / "gmb_tb_ram_probe.sv",
    TB_DIR / "gmb_tb_top.sv",
]

# Bound probes write one package counter from several processes, which the
# simulator otherwise reports as a lint warning.
TB_BUILD_ARGS = ["-Wno-MULTIDRIVEN"]


def build_top(build="gmb_bf64"):
    """Compile the testbench around gmb_bf64, gmb_bf128 or the loopback stand-in."""
    defines = {}
    if build == "loopback":
        sources = [simulation.RTL / "gmb_pkg.sv",
                   simulation.RTL / "common" / "gmb_ram_1rw.sv",
                   simulation.RTL / "common" / "gmb_clock_gate.sv"]
        sources += simulation.read_file_list(simulation.RTL / "sim_models.f")
        sources.append(TB_DIR / "gmb_tb_loopback.sv")
        defines["GMB_TB_LOOPBACK"] = 1
    else:
        sources = simulation.design_sources(build)
        if build == "gmb_bf128":
            defines["GMB_TB_LARGE"] = 1
    return simulation.build(
        TOPLEVEL,
        sources + TB_SOURCES,
        name=f"top_{build}",
        defines=defines,
        build_args=TB_BUILD_ARGS,
    )


def run_top(runner, build, test_module, testcase):
    simulation.run(runner, TOPLEVEL, test_module, testcase=testcase,
                   extra_env={"GMB_TB_BUILD": build})


def plan_cases(plan, known_failures):
    """Parametrize decorator for a pytest test from its cases in plan."""
    def cases(name):
        params = []
        for case in plan[name]:
            marks = []
            if case in known_failures:
                marks.append(pytest.mark.xfail(reason=known_failures[case], strict=False))
            params.append(pytest.param(case, marks=marks, id=case))
        return pytest.mark.parametrize("testcase", params)
    return cases
