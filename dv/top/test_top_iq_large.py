# ============================================================================
# test_top_iq_large.py  IQ demodulation on the large build
# ============================================================================

import cocotb

import model
from tb import top_build
from tb.env import Testbench
from tb.scenario import TopRun, sector_scatterers, with_iq
from test_top import finish_run, make_bank
from test_top_iq import PHASE_INC, check_iq_window, check_operation_counts, lowpass

BUILD = "gmb_bf128"
STEERING = 30
DECIMATION_CODE = 1


@cocotb.test()
async def iq_full_width_transmit(dut):
    bank = with_iq(make_bank(128, 1024, pitch=64), DECIMATION_CODE, PHASE_INC, lowpass(DECIMATION_CODE))
    transmit = model.nearest_transmit(STEERING)
    record = model.sector_record(transmit, tx_index=0, fnumber=8, shape=1)
    tb = Testbench(dut, large=True, seed=23)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, [record])
    await run.enable()

    lanes = run.window_lanes(bank, sector_scatterers(record.sine_tx, bank.window, seed=3), seed=3)
    window = run.transmit(0, True, record, lanes)
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_published(run.wait_budget(window))
    await finish_run(tb, run)
    check_operation_counts(tb, run)

    full = (window.result.weights != 0).all(axis=0)
    dut._log.info("all 128 channels issued on %d of %d samples", int(full.sum()), bank.window)
    tb.check(full.sum() > bank.window // 2, "the aperture does not cover the array for most samples")
    tb.check(all(record.saturations == 0 for record in window.records), "model: an output saturated")
    check_iq_window(tb, run, window, f"large build IQ24 D = {1 << DECIMATION_CODE}, steering "
                                     f"{model.transmit_degrees(transmit):+.2f} degrees")
    tb.finish()


runner = top_build.runner_fixture(BUILD)


def test_iq_large_build(runner):
    top_build.run_top(runner, BUILD, "test_top_iq_large", "iq_full_width_transmit")
