# ============================================================================
# test_top_multiline_large.py  Sixteen-line transmit on the large build
# ============================================================================

import cocotb

from tb import regs, top_build
from tb.env import Testbench
from tb.monitors import DelayMonitor
from tb.scenario import TopRun
from test_top import measure_window
from test_top_multiline import WIDE_TABLE_SPAN, finish_wide, run_wide, wide_bank, wide_frame

BUILD = "gmb_bf128"


@cocotb.test()
async def lines16_diverging_large(dut):
    """One 16-line diverging transmit of W = 1,024 on 128 channels, four distinct line
    groups: every record bit-exact, ISSUED and CNT_LOST_COMP equal to the model,
    error-to-signal at most -45 dB and every applied delay of the 16 lines within
    1/32 sample of the exact geometry and equal to the model's."""
    bank = wide_bank(16, 1024, pitch=128, channels=128)
    records = wide_frame(16, bank)
    tb = Testbench(dut, large=True, seed=23)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, records, ring_slots=16)
    await run.setup_interrupts(enable=regs.IRQ_ALL_WIDE)
    tb.memory.wide_tables.append((bank.frame_table, WIDE_TABLE_SPAN))
    tb.memory.protocol.log = dut._log.error
    await run.enable()
    monitor = DelayMonitor.attach(tb, 16)
    await run_wide(tb, run, bank, records, 31)
    measure_window(tb, run, run.windows[0], monitor, "large build, 16 lines, diverging")
    await finish_wide(tb, run)
    tb.finish()


PLAN = {
    "test_multiline_large": ["lines16_diverging_large"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
