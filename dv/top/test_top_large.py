# ============================================================================
# test_top_large.py  Full-width transmit on the large build
# ============================================================================

import cocotb

import model
from tb import top_build
from tb.env import Testbench
from tb.scenario import TopRun, sector_scatterers
from test_top import delay_probe, finish_run, make_bank, measure_window

BUILD = "gmb_bf128"
STEERING = 30


@cocotb.test()
async def full_width_transmit(dut):
    """One transmit of W = 1,024 on 128 channels, the sector transmit whose axis
    lies nearest +30 degrees, with four distinct lines and the aperture open on
    every channel from sample 255 on (PITCH 64, F-number 0.5): every record
    bit-exact, ISSUED equal to the model, error-to-signal at most -45 dB, and
    every applied delay of every issued channel-line sample within 1/32 sample
    of the exact geometry and equal to the model's."""
    bank = make_bank(128, 1024, pitch=64)
    transmit = model.nearest_transmit(STEERING)
    record = model.sector_record(transmit, tx_index=0, fnumber=8, shape=1)
    tb = Testbench(dut, large=True, seed=21)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, [record])
    await run.enable()
    monitor = delay_probe(tb)

    lanes = run.window_lanes(bank, sector_scatterers(record.sine_tx, bank.window, seed=3), seed=3)
    window = run.transmit(0, True, record, lanes)
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_published(run.wait_budget(window))
    await finish_run(tb, run)

    full = (window.result.weights != 0).all(axis=0)
    dut._log.info("all 128 channels issued on %d of %d samples", int(full.sum()), bank.window)
    tb.check(full.sum() > bank.window // 2, "the aperture does not cover the array for most samples")
    measure_window(tb, run, window, monitor, f"large build, steering {model.transmit_degrees(transmit):+.2f} degrees")
    tb.finish()


runner = top_build.runner_fixture(BUILD)


def test_large_build(runner):
    top_build.run_top(runner, BUILD, "test_top_large", "full_width_transmit")
