# ============================================================================
# test_top_delay_bound.py  Applied delays of steep four-line records
# ============================================================================

import math

import cocotb

import model
from tb import top_build
from tb.env import Testbench
from tb.monitors import DelayMonitor
from tb.scenario import TopRun
from test_top import finish_run, lanes_for, make_bank

BUILD = "gmb_bf64"
DELAY_TOLERANCE = 1 / 32
WINDOW = 512
PITCH = 120
HANN = 1
STEEP_SINES = (23170, 23388, 23607, 23825)
F10_SINES = (23228, 23507, 23786, 24065)


def cosine_of(sine):
    return math.isqrt((1 << 30) - sine * sine)


def steep_record(sines, fnumber=8, sine_tx=23170):
    record = model.make_record(tx_index=0, sine_tx=sine_tx, fnumber=fnumber, shape=HANN)
    record.sine = tuple(sines)
    record.cosine = tuple(cosine_of(sine) for sine in sines)
    return record


async def steep_window(dut, record, large=False):
    """One accepted window of W = 512, PITCH 120, reset channel map: every record
    bit-exact, every probed delay equal to the model's, and the worst applied
    delay of every issued channel-line within 1/32 sample of (n + rho_l) / 2."""
    build = model.BF128 if large else model.BF64
    reset = model.reset_bank(build)
    bank = make_bank(build.channels, WINDOW, pitch=PITCH, lane=reset.lane, offset=reset.offset)
    failed = model.validate(record, bank, 0)
    assert not failed, f"model rules failed {failed}"

    tb = Testbench(dut, large=large, seed=41)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, [record])
    await run.enable()
    monitor = DelayMonitor.attach(tb)

    window = run.transmit(0, True, record, lanes_for(run, bank, record, 600))
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    await finish_run(tb, run)

    modelled = run.model_delay_error(window)
    if monitor is None:
        tb.check(False, "delay interface of the slices not found, applied delays not measured")
    else:
        worst, count, mismatches = monitor.check(window)
        dut._log.info("sines %s F %d/16: worst applied delay %.2f/64 sample (model %.2f/64) over %d "
                      "channel-line samples", record.sine, record.fnumber, 64 * worst, 64 * modelled, count)
        tb.check(count == window.issued, f"{count} delays probed, {window.issued} issued")
        tb.check(mismatches == 0, f"{mismatches} probed delays differ from the model")
        tb.check(worst <= DELAY_TOLERANCE, f"applied delay {64 * worst:.2f}/64 sample from the exact geometry")
    tb.check(modelled <= DELAY_TOLERANCE, f"model delay {64 * modelled:.2f}/64 sample from the exact geometry")
    tb.finish()


@cocotb.test()
async def steep_fnumber_half(dut):
    """F-number 0.5, line sines 23,170 to 23,825."""
    await steep_window(dut, steep_record(STEEP_SINES))


@cocotb.test()
async def steep_fnumber_half_mirrored(dut):
    """steep_fnumber_half mirrored to -45 degrees."""
    await steep_window(dut, steep_record([-sine for sine in STEEP_SINES], sine_tx=-23170))


@cocotb.test()
async def steep_fnumber_ten_sixteenths(dut):
    """F-number 10/16, line sines 23,228 to 24,065."""
    await steep_window(dut, steep_record(F10_SINES, fnumber=10))


@cocotb.test()
async def steep_fnumber_half_large(dut):
    """steep_fnumber_half on 128 channels."""
    await steep_window(dut, steep_record(STEEP_SINES), large=True)


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_steep_delay_bound": ["steep_fnumber_half", "steep_fnumber_half_mirrored", "steep_fnumber_ten_sixteenths"],
    "test_steep_delay_bound_large": ["steep_fnumber_half_large"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD, builds={"test_steep_delay_bound_large": "gmb_bf128"})
