# ============================================================================
# test_top_random.py  Seeded random frames on the small build
# ============================================================================

import os

import cocotb
import pytest

import simulation
from tb import random_frame, top_build
from test_top import finish_run, lanes_for, start

BUILD = "gmb_bf64"
SEED_FILE = simulation.DV / "tests" / "cases" / "top_random_frame_seeds.txt"
SEED_VARIABLE = "GMB_RANDOM_FRAME_SEED"


def frame_seeds():
    seeds = []
    for line in SEED_FILE.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            seeds.append(int(line))
    return seeds


@cocotb.test()
async def random_frame_run(dut):
    """One frame drawn from the seed in GMB_RANDOM_FRAME_SEED: records within the
    validation rules (sines, F-numbers, window shapes, zone bounds and spacings,
    overlap, no-overlap or mixed mode), a random dead mask, lane remap, offsets,
    gain and depth-weight tables, either sample format, a window of 256 to 2,048
    samples, random read latency and random backpressure on every channel of
    both AXI directions. Every record bit-exact and ISSUED equal to the model."""
    seed = int(os.environ[SEED_VARIABLE])
    frame = random_frame.draw(seed)
    bank, records = frame.bank, frame.records
    dut._log.info("seed %d: %s frame of %d transmits, W %d, PITCH %d, %s format, %d dead, "
                  "read latency %d to %d, ready fraction %.2f", seed, frame.mode, len(records), bank.window,
                  bank.pitch, "16-bit" if bank.format16 else "24-bit", int(bank.dead.sum()),
                  *frame.read_latency, frame.ready_fraction)
    for record in records:
        dut._log.info("tx %d: %r", record.tx_index, record)

    tb, run = await start(dut, bank, records, seed=seed, ring_slots=64)
    tb.memory.random_latency(seed, *frame.read_latency)
    tb.memory.set_stalls(seed, ready_fraction=frame.ready_fraction)
    for t, record in enumerate(records):
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, record, lanes_for(run, bank, record, 1000 * seed + t), cycle=cycle)
        tb.check(window.skip is None, f"model skipped tx {t}: {window.skip} {window.failed_rules}")
        budget = 2 * run.wait_budget(window)
        tb.timeline.set_watchdog(budget + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(budget)
    tb.memory.clear_stalls()
    await finish_run(tb, run)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

runner = top_build.runner_fixture(BUILD)


@pytest.mark.parametrize("seed", [pytest.param(seed, id=f"seed{seed}") for seed in frame_seeds()])
def test_random_frame(runner, seed):
    simulation.run(runner, top_build.TOPLEVEL, "test_top_random", testcase="random_frame_run",
                   extra_env={"GMB_TB_BUILD": BUILD, SEED_VARIABLE: str(seed)})
