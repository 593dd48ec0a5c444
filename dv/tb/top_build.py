# ============================================================================
# top_build.py  Build and run the testbench top on the simulator
# ============================================================================

from pathlib import Path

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
                   simulation.RTL / "common" / "gmb_ram_1rw.sv"]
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


def runner_fixture(build, name="runner"):
    """Module fixture that compiles one build for every test of the module."""
    @pytest.fixture(scope="module", name=name)
    def runner():
        return build_top(build)
    return runner


def plan_test(name, cases, build, test_module, fixture="runner"):
    """Test ``name`` of the plan, one id per testbench case."""
    @pytest.mark.parametrize("testcase", [pytest.param(case, id=case) for case in cases])
    def test(request, testcase):
        run_top(request.getfixturevalue(fixture), build, test_module, testcase)

    test.__name__ = test.__qualname__ = name
    return test


def add_plan_tests(namespace, plan, build, builds=None):
    """Put the runner fixtures and one test per plan name into a test module.

    ``builds`` gives the build of a plan name that does not run on ``build``.
    """
    test_module = Path(namespace["__file__"]).stem
    builds = builds or {}
    fixtures = {}
    for name, cases in plan.items():
        own = builds.get(name, build)
        fixture = "runner" if own == build else f"runner_{own}"
        fixtures[fixture] = own
        namespace[name] = plan_test(name, cases, own, test_module, fixture)
    fixtures.setdefault("runner", build)
    for fixture, own in fixtures.items():
        namespace[fixture] = runner_fixture(own, fixture)
