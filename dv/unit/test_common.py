# ============================================================================
# test_common.py  Shared wrapper tests: RAM, FIFO, clock gate
# ============================================================================

import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import simulation

TOPLEVEL = "tb_common"
CYCLES = 400


# ============================================================================
# Models
# ============================================================================


class RamModel:
    """Registered read that holds until the next read access.

    A read of a word never written leaves the read data unknown (None).
    """

    def __init__(self, depth, width):
        self.depth = depth
        self.width = width
        self.mem = {}
        self.rdata = None

    def clock(self, enable, write, address, wdata):
        if not enable:
            return
        if write:
            self.mem[address] = wdata
        else:
            self.rdata = self.mem.get(address)


class FifoModel:
    def __init__(self, depth):
        self.depth = depth
        self.queue = deque()

    def clock(self, reset, push, pop, wdata):
        if reset:
            self.queue.clear()
            return
        if pop:
            self.queue.popleft()
        if push:
            self.queue.append(wdata)


# ============================================================================
# Helpers
# ============================================================================


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in (
        "flop_ram_en",
        "flop_ram_we",
        "macro_ram_en",
        "macro_ram_we",
        "tiled_ram_en",
        "tiled_ram_we",
        "fifo_push",
        "fifo_pop",
        "gate_en",
    ):
        getattr(dut, name).value = 0
    dut.flop_ram_addr.value = 0
    dut.macro_ram_addr.value = 0
    dut.tiled_ram_addr.value = 0
    dut.flop_ram_wdata.value = 0
    dut.macro_ram_wdata.value = 0
    dut.tiled_ram_wdata.value = 0
    dut.fifo_wdata.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


RAMS = {
    "flop_ram": (12, 8),
    "macro_ram": (176, 112),
    "tiled_ram": (4096, 192),
}


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def ram_random(dut):
    """Random reads and writes against the model on all three mappings."""
    await start(dut)
    rng = random.Random(simulation.seed())
    models = {name: RamModel(*shape) for name, shape in RAMS.items()}
    checked = {name: 0 for name in RAMS}

    for _ in range(CYCLES):
        await FallingEdge(dut.clk)

        for name, model in models.items():
            if model.rdata is not None:
                got = int(getattr(dut, f"{name}_rdata").value)
                assert got == model.rdata, f"{name}: read {got:#x}, model {model.rdata:#x}"
                checked[name] += 1

            # Bias addresses to a few rows so reads hit written words, and
            # keep the tile's upper row busy too.
            enable = rng.random() < 0.7
            write = rng.random() < 0.5
            if model.depth > 16:
                base = rng.choice((0, model.depth // 2, model.depth - 8))
                address = base + rng.randrange(8)
            else:
                address = rng.randrange(model.depth)
            wdata = rng.getrandbits(model.width)

            getattr(dut, f"{name}_en").value = int(enable)
            getattr(dut, f"{name}_we").value = int(write)
            getattr(dut, f"{name}_addr").value = address
            getattr(dut, f"{name}_wdata").value = wdata
            model.clock(enable, write, address, wdata)

    for name, count in checked.items():
        assert count > CYCLES // 4, f"{name}: only {count} reads checked"


@cocotb.test()
async def ram_hold(dut):
    """Read data holds across writes and idle cycles until the next read."""
    await start(dut)
    rng = random.Random(simulation.seed() + 1)

    for name, (depth, width) in RAMS.items():
        en = getattr(dut, f"{name}_en")
        we = getattr(dut, f"{name}_we")
        addr = getattr(dut, f"{name}_addr")
        wdata = getattr(dut, f"{name}_wdata")
        rdata = getattr(dut, f"{name}_rdata")
        first = rng.getrandbits(width)
        second = rng.getrandbits(width)
        row = depth - 1

        await FallingEdge(dut.clk)
        en.value, we.value, addr.value, wdata.value = 1, 1, row, first
        await FallingEdge(dut.clk)
        en.value, we.value = 1, 0
        await FallingEdge(dut.clk)
        assert int(rdata.value) == first, f"{name}: read after write"

        # Overwrite the same word, then idle
        en.value, we.value, wdata.value = 1, 1, second
        await FallingEdge(dut.clk)
        en.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert int(rdata.value) == first, f"{name}: read data moved without a read"

        en.value, we.value = 1, 0
        await FallingEdge(dut.clk)
        en.value = 0
        assert int(rdata.value) == second, f"{name}: second read"


@cocotb.test()
async def fifo_random(dut):
    """Random push and pop with resets in mid-traffic."""
    await start(dut)
    rng = random.Random(simulation.seed() + 2)
    model = FifoModel(5)
    push_count = 0

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)

        count = len(model.queue)
        assert int(dut.fifo_count.value) == count, f"cycle {cycle}: count"
        assert int(dut.fifo_empty.value) == (count == 0), f"cycle {cycle}: empty"
        assert int(dut.fifo_full.value) == (count == model.depth), f"cycle {cycle}: full"
        if count:
            assert int(dut.fifo_rdata.value) == model.queue[0], f"cycle {cycle}: head"

        reset = rng.random() < 0.02
        push = count < model.depth and rng.random() < 0.55
        pop = count > 0 and rng.random() < 0.5
        wdata = rng.getrandbits(8)
        push_count += push

        dut.rst_n.value = int(not reset)
        dut.fifo_push.value = int(push)
        dut.fifo_pop.value = int(pop)
        dut.fifo_wdata.value = wdata
        model.clock(reset, push, pop, wdata)

    assert push_count > CYCLES // 3


@cocotb.test()
async def clock_gate(dut):
    """Gated flops count only enabled edges and sample without a race."""
    await start(dut)
    rng = random.Random(simulation.seed() + 3)

    # Reset with the gate disabled must still reach the gated flops
    await FallingEdge(dut.clk)
    dut.gate_en.value = 0
    dut.rst_n.value = 0
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # One edge passes out of reset, with the gate off, before the first check
    free = 1
    gated = 0
    sample = 0
    enabled_edges = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        assert int(dut.free_count.value) == free, f"cycle {cycle}: free counter"
        assert int(dut.gated_count.value) == gated, f"cycle {cycle}: gated counter"
        assert int(dut.gated_sample.value) == sample, f"cycle {cycle}: gated sample"

        enable = rng.random() < 0.5
        dut.gate_en.value = int(enable)
        if enable:
            gated = (gated + 1) % 256
            sample = free
            enabled_edges += 1
        free = (free + 1) % 256

        # A pulse on the enable while the clock is high must not reach
        # the gated clock.
        if not enable and rng.random() < 0.3:
            await RisingEdge(dut.clk)
            await Timer(2, unit="ns")
            dut.gate_en.value = 1
            await Timer(1, unit="ns")
            dut.gate_en.value = 0

    assert 0 < enabled_edges < CYCLES


# ============================================================================
# Runner
# ============================================================================


@pytest.fixture(scope="module")
def runner():
    sources = simulation.read_file_list(simulation.DV / "unit" / "tb_common.f")
    return simulation.build(TOPLEVEL, sources)


@pytest.mark.parametrize("testcase", ["ram_random", "ram_hold", "fifo_random", "clock_gate"])
def test_common(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_common", testcase=testcase)
