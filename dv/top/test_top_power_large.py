# ============================================================================
# test_top_power_large.py  Slice clock gating of the large build
# ============================================================================

import cocotb

from tb import top_build
from test_top import finish_run, lanes_for, make_bank
from test_top_power import check_power, gated_record, publish, report_figures, start_gated, transmit

BUILD = "gmb_bf128"


@cocotb.test()
async def gated_full_width(dut):
    """One transmit of W = 1,024 on 128 channels at F-number 1 (PITCH 128), so
    the sixteen slices wake from sample 16 at the centre (the four-line depth
    floor) to 889 at the edges:
    every record bit-exact, ISSUED equal to the model, every slice's gate
    enables and bank accesses as the model schedules them, the shares of
    slice-cycles with each clock on printed, and SRAM accesses per channel and
    input sample at most 0.3."""
    bank = make_bank(128, 1024, pitch=128)
    record = gated_record(0, 16)
    tb, run, monitor = await start_gated(dut, bank, [record], seed=23, large=True)
    before = int(dut.ram_accesses.value)
    window = transmit(run, 0, True, record, lanes_for(run, bank, record, 3))
    await publish(tb, run, window)
    accesses = int(dut.ram_accesses.value) - before
    await finish_run(tb, run)
    (power,) = check_power(tb, run, monitor)
    tb.check(power.wake[0] == 889 and power.wake[7] == 16, f"model wake samples {power.wake}")
    report_figures(tb, run, monitor, window, power, accesses)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_power_large": ["gated_full_width"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
