# ============================================================================
# test_testbench.py  Testbench self-tests on the loopback stand-in
# ============================================================================

import numpy as np
import cocotb
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiResp

from tb import top_build
from tb.env import Testbench
from tb.timeline import WatchdogExpired

SCRATCH = 0x0000
BEATS = 0x0040
LANE_SUM = 0x0060
TRIG_COUNT = 0x0080
TRIG_LAST = 0x0084
COPY_SOURCE = 0x0090
COPY_DEST = 0x0094
COPY_LENGTH = 0x0098
COPY_START = 0x009C
COPY_STATUS = 0x00A0
IRQ_CTRL = 0x00A4


async def copy_burst(tb, source, dest, beats):
    await tb.write(COPY_SOURCE, source)
    await tb.write(COPY_DEST, dest)
    await tb.write(COPY_LENGTH, beats - 1)
    await tb.write(COPY_START, 1)
    status = await tb.wait_register(COPY_STATUS, lambda value: value & 1 == 0, 2000, "copy done")
    return status


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def registers(dut):
    """Register writes and reads, SLVERR on an unmapped address, RAM probe count."""
    tb = Testbench(dut, large=False)
    await tb.start()

    before = int(dut.ram_accesses.value)
    for index in range(16):
        await tb.write(SCRATCH + 4 * index, 0x1000 + index * 7)
    for index in range(16):
        value = await tb.read(SCRATCH + 4 * index)
        tb.check(value == 0x1000 + index * 7, f"scratch {index} read 0x{value:x}")
    await tb.write(0x0F00, 1, expect=AxiResp.SLVERR)
    await tb.read(0x0F00, expect=AxiResp.SLVERR)
    await tb.cycles(4)
    accesses = int(dut.ram_accesses.value) - before
    tb.check(accesses == 17, f"RAM probe counted {accesses} accesses for 17 writes")

    await tb.write(IRQ_CTRL, 1)
    await tb.cycles(2)
    tb.check(int(dut.irq.value) == 1, "irq did not follow the loopback control bit")
    tb.finish()


@cocotb.test()
async def edge_sampling(dut):
    """A read right after an edge shows the values sampled by that edge.

    The ready monitor and the first-cycle checks rely on this.
    """
    tb = Testbench(dut, large=False)
    await tb.start()
    await RisingEdge(dut.clk)
    dut.trig_valid.value = 1
    await RisingEdge(dut.clk)
    at_edge = int(dut.u_dut.trig_count_r.value)
    dut.trig_valid.value = 0
    await ReadOnly()
    settled = int(dut.u_dut.trig_count_r.value)
    dut._log.info("count at the edge %d, after settling %d", at_edge, settled)
    tb.check(settled == 1, f"count {settled} after one trigger cycle")
    tb.check(at_edge == 0, f"count {at_edge} read at the loading edge")
    await RisingEdge(dut.clk)
    tb.finish()


@cocotb.test()
async def streams(dut):
    """Beats per stream with phases, a missing beat and an extra beat; lane data."""
    tb = Testbench(dut, large=False, phases=[0, 4, 1, 2])
    await tb.start()
    timeline = tb.timeline
    timeline.start_streams()

    rng = np.random.default_rng(5)
    samples = [rng.integers(0, 1 << 16, (40, 16)) for _ in range(4)]
    timeline.add_window(10, samples)
    timeline.drop_beat(1, 12)
    timeline.add_extra_beat(2, 14)

    await ClockCycles(dut.clk, 9 * 60)
    timeline.stop_streams()
    await tb.cycles(20)

    for stream in range(4):
        count = await tb.read(BEATS + 4 * stream)
        tb.check(count == timeline.beats_sent[stream],
                 f"stream {stream}: {count} beats seen, {timeline.beats_sent[stream]} sent")
    expected_counts = [60, 59, 61, 60]
    tb.check(timeline.beats_sent == expected_counts,
             f"beats sent {timeline.beats_sent}, expected {expected_counts}")

    # Lane 0 of stream 0 in the window is known, the rest is noise
    lane_sum = await tb.read(LANE_SUM)
    tb.check(lane_sum != 0, "lane sum of stream 0 is zero")
    tb.finish()


@cocotb.test()
async def trigger(dut):
    """A trigger scheduled for a stream cycle reaches the port once."""
    tb = Testbench(dut, large=False)
    await tb.start()
    timeline = tb.timeline
    timeline.start_streams()
    cycle = timeline.next_trigger_cycle(timeline.stream_cycle() + 30)
    beat = timeline.first_sample_beat(cycle)
    tb.check(timeline.tick_cycle(beat - 1) < cycle < timeline.tick_cycle(beat),
             f"trigger cycle {cycle} is not between the ticks around beat {beat}")
    timeline.schedule_trigger(cycle, 0xABC, True)
    await tb.cycles(60)
    count = await tb.read(TRIG_COUNT)
    last = await tb.read(TRIG_LAST)
    tb.check(count == 1, f"{count} triggers seen")
    tb.check(last == 0x1ABC, f"trigger fields 0x{last:x}")
    tb.finish()


@cocotb.test()
async def memory(dut):
    """Burst copy through the memory with latency, stalls and SLVERR injection."""
    tb = Testbench(dut, large=False, read_latency=11)
    await tb.start()
    payload = bytes(np.random.default_rng(3).integers(0, 256, 256, dtype=np.uint8))
    tb.memory.load(0x10000, payload)

    status = await copy_burst(tb, 0x10000, 0x20000, 4)
    tb.check(status >> 1 & 3 == 0, f"copy bresp {status >> 1 & 3}")
    tb.check(tb.memory.peek(0x20000, 64) == payload[:64], "copied data differs")

    tb.memory.set_stalls(seed=9, ready_fraction=0.4)
    status = await copy_burst(tb, 0x10040, 0x20100, 4)
    tb.check(tb.memory.peek(0x20100, 64) == payload[64:128], "copied data differs under stalls")
    tb.memory.clear_stalls()

    tb.memory.write_fault = lambda address: 0x20200 <= address < 0x20240
    status = await copy_burst(tb, 0x10080, 0x20200, 4)
    tb.check(status >> 1 & 3 == 2, f"injected write error answered bresp {status >> 1 & 3}")
    tb.memory.write_fault = None
    tb.memory.read_fault = lambda address: address == 0x100D0
    status = await copy_burst(tb, 0x100C0, 0x20300, 4)
    tb.check(status >> 3 & 3 == 2, f"injected read error answered rresp {status >> 3 & 3}")
    tb.memory.read_fault = None

    # The loopback copies with arid 1, so exactly that rule break is logged
    errors = tb.memory.protocol.errors
    tb.check(all("arid" in message or "araddr" in message for message in errors),
             f"unexpected port rule breaks {errors}")
    tb.memory.protocol.errors.clear()
    tb.finish()


@cocotb.test(expect_fail=True)
async def watchdog(dut):
    """The cycle watchdog fails a test that waits past its budget, even when the
    test itself never returns to check."""
    tb = Testbench(dut, large=False)
    await tb.start()
    tb.timeline.set_watchdog(100, "self-test")
    await tb.cycles(100000)


@cocotb.test()
async def reset_midway(dut):
    """Reset in mid-traffic clears the loopback and the memory model."""
    tb = Testbench(dut, large=False)
    await tb.start()
    tb.timeline.start_streams()
    tb.memory.load(0x30000, bytes(range(64)))
    await tb.write(COPY_SOURCE, 0x30000)
    await tb.write(COPY_DEST, 0x31000)
    await tb.write(COPY_LENGTH, 3)
    tb.memory.stall_writes(200)
    await tb.write(COPY_START, 1)
    await tb.cycles(30)
    await tb.reset(5)
    tb.memory.clear_stalls()
    count = await tb.read(TRIG_COUNT)
    tb.check(count == 0, "trigger count not cleared")
    status = await tb.read(COPY_STATUS)
    tb.check(status & 1 == 0, "copy still busy after reset")
    status = await copy_burst(tb, 0x30000, 0x32000, 4)
    tb.check(tb.memory.peek(0x32000, 64) == bytes(range(64)), "copy after reset differs")
    tb.memory.protocol.errors.clear()
    tb.finish()


# ============================================================================
# Runner
# ============================================================================


@pytest.fixture(scope="module")
def runner():
    return top_build.build_top("loopback")


@pytest.mark.parametrize("testcase", ["registers", "edge_sampling", "streams", "trigger",
                                      "memory", "watchdog", "reset_midway"])
def test_testbench(runner, testcase):
    top_build.run_top(runner, "loopback", "tb.test_testbench", testcase)
