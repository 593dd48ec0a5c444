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

    def clock(self, reset, push, pop, wdata, clear=False):
        # A clear drops the push and pop of its own cycle, as a reset does
        if reset or clear:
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
        "table_ram_en",
        "table_ram_we",
        "tiled_ram_en",
        "tiled_ram_we",
        "fifo_clear",
        "fifo_push",
        "fifo_pop",
        "gate_en",
    ):
        getattr(dut, name).value = 0
    dut.flop_ram_addr.value = 0
    dut.macro_ram_addr.value = 0
    dut.table_ram_addr.value = 0
    dut.tiled_ram_addr.value = 0
    dut.flop_ram_wdata.value = 0
    dut.macro_ram_wdata.value = 0
    dut.table_ram_wdata.value = 0
    dut.tiled_ram_wdata.value = 0
    dut.fifo_wdata.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


RAMS = {
    "flop_ram": (12, 8),
    "macro_ram": (176, 112),
    "table_ram": (325, 17),
    "tiled_ram": (4096, 192),
}

# Edge counter of each memory clock, and the words per row of macros. The
# flop array and a single macro have one clock, the tile one per row of
# 2048-word macros.
RAM_CLOCKS = {
    "flop_ram": (["flop_ram_edges"], None),
    "macro_ram": (["macro_ram_edges"], None),
    "table_ram": (["table_ram_edges"], None),
    "tiled_ram": (["tiled_ram_low_edges", "tiled_ram_high_edges"], 2048),
}


def expected_edges(reset, accesses):
    """Edges of every memory clock in one cycle: all of them in reset, where
    the gates are open, and otherwise the clock of the accessed row alone."""
    edges = {}
    for name, (counters, row_words) in RAM_CLOCKS.items():
        enable, address = accesses[name]
        for row, counter in enumerate(counters):
            selected = row_words is None or address // row_words == row
            edges[counter] = int(reset or (enable and selected))
    return edges


def edge_mismatches(stimuli, observed):
    """Cycles in which a counter moved by other than the expected edges."""
    mismatches = []
    for cycle, ((reset, accesses), counts) in enumerate(zip(stimuli, observed)):
        for counter, edges in expected_edges(reset, accesses).items():
            if counts[counter] != edges:
                mismatches.append((cycle, counter, edges, counts[counter]))
    return mismatches


def idle_step():
    return False, {name: (False, False, 0, 0) for name in RAMS}


def clock_gate_plan(rng):
    """Cycles of the memory clock test, each a reset flag and one access per
    RAM as (enable, write, address, write data)."""
    plan = []

    def step(reset=False, **accesses):
        cycle = idle_step()[1]
        cycle.update(accesses)
        plan.append((reset, cycle))

    # Write, read, then writes elsewhere and idle cycles. The tile is read
    # in its low row and written in its high row.
    for name, (depth, width) in RAMS.items():
        word = depth - 1 if name != "tiled_ram" else 5
        other = 0 if name != "tiled_ram" else 2048 + 5
        step(**{name: (True, True, word, rng.getrandbits(width))})
        step(**{name: (True, False, word, 0)})
        step(**{name: (True, True, other, rng.getrandbits(width))})
        step()
        step(**{name: (True, True, other + 1, rng.getrandbits(width))})
        step(**{name: (True, False, other, 0)})
        step(**{name: (True, True, word, rng.getrandbits(width))})
        step(**{name: (True, False, word, 0)})

    def random_steps(count):
        for _ in range(count):
            accesses = {}
            for name, (depth, width) in RAMS.items():
                if depth > 16:
                    base = rng.choice((0, depth // 2, depth - 8))
                    address = base + rng.randrange(8)
                else:
                    address = rng.randrange(depth)
                accesses[name] = (rng.random() < 0.5, rng.random() < 0.5, address, rng.getrandbits(width))
            step(**accesses)

    # Random streams, a reset with every enable low, and a read of every RAM
    # in the first cycle after it
    random_steps(300)
    for _ in range(3):
        step(reset=True)
    step(**{name: (True, False, depth - 1 if name != "tiled_ram" else 5, 0) for name, (depth, _) in RAMS.items()})
    random_steps(100)
    return plan


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def ram_random(dut):
    """Random reads and writes against the model on every mapping."""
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


def check_fifo(dut, model, cycle):
    """The FIFO's count, flags and head against the model; returns the count."""
    count = len(model.queue)
    assert int(dut.fifo_count.value) == count, f"cycle {cycle}: count"
    assert int(dut.fifo_empty.value) == (count == 0), f"cycle {cycle}: empty"
    assert int(dut.fifo_full.value) == (count == model.depth), f"cycle {cycle}: full"
    if count:
        assert int(dut.fifo_rdata.value) == model.queue[0], f"cycle {cycle}: head"
    return count


@cocotb.test()
async def fifo_random(dut):
    """Random push and pop with resets in mid-traffic."""
    await start(dut)
    rng = random.Random(simulation.seed() + 2)
    model = FifoModel(5)
    push_count = 0

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)

        count = check_fifo(dut, model, cycle)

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
async def fifo_clear(dut):
    """Clears against full, empty and moving queues, with a push and pop in the clearing cycle."""
    await start(dut)
    rng = random.Random(simulation.seed() + 5)
    model = FifoModel(5)
    seen = {"full": 0, "empty": 0, "push": 0, "pop": 0, "push after": 0}
    cleared = False

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)

        count = check_fifo(dut, model, cycle)

        # Fill towards full between clears so that a clear meets every level
        clear = rng.random() < 0.08
        push = count < model.depth and rng.random() < 0.7
        pop = count > 0 and rng.random() < 0.3
        wdata = rng.getrandbits(8)

        if clear:
            seen["full"] += count == model.depth
            seen["empty"] += count == 0
            seen["push"] += push
            seen["pop"] += pop
        elif cleared and push:
            seen["push after"] += 1
        cleared = clear

        dut.fifo_clear.value = int(clear)
        dut.fifo_push.value = int(push)
        dut.fifo_pop.value = int(pop)
        dut.fifo_wdata.value = wdata
        model.clock(False, push, pop, wdata, clear=clear)

    await FallingEdge(dut.clk)
    dut.fifo_clear.value = 0
    dut.fifo_push.value = 0
    dut.fifo_pop.value = 0
    dut._log.info("clears: %s", seen)
    assert all(seen.values()), f"clear cases not reached: {seen}"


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


@cocotb.test()
async def ram_clock_gate(dut):
    """Memory clock edges only with an access, read data held between reads."""
    await start(dut)
    rng = random.Random(simulation.seed() + 4)
    plan = clock_gate_plan(rng)
    models = {name: RamModel(*shape) for name, shape in RAMS.items()}
    counters = [counter for names, _ in RAM_CLOCKS.values() for counter in names]
    before = {counter: int(getattr(dut, counter).value) for counter in counters}
    stimuli = []
    observed = []
    data_errors = []
    held = {name: 0 for name in RAMS}
    read_address = {name: None for name in RAMS}
    held_over_write = 0
    held_over_reset = 0

    for cycle, (reset, accesses) in enumerate(plan):
        dut.rst_n.value = int(not reset)
        for name, (enable, write, address, wdata) in accesses.items():
            getattr(dut, f"{name}_en").value = int(enable)
            getattr(dut, f"{name}_we").value = int(write)
            getattr(dut, f"{name}_addr").value = address
            getattr(dut, f"{name}_wdata").value = wdata
        await FallingEdge(dut.clk)

        now = {counter: int(getattr(dut, counter).value) for counter in counters}
        observed.append({counter: (now[counter] - before[counter]) % 256 for counter in counters})
        before = now
        stimuli.append((reset, {name: (access[0], access[2]) for name, access in accesses.items()}))

        for name, model in models.items():
            enable, write, address, wdata = accesses[name]
            if not reset:
                model.clock(enable, write, address, wdata)
            if model.rdata is None:
                continue
            got = int(getattr(dut, f"{name}_rdata").value)
            if got != model.rdata:
                data_errors.append(f"cycle {cycle} {name}: read {got:#x}, model {model.rdata:#x}")
            if enable and not write and not reset:
                read_address[name] = address
                continue
            held[name] += 1
            held_over_reset += reset
            if name == "tiled_ram" and enable and write and not reset:
                held_over_write += address // 2048 != read_address[name] // 2048

    for name in RAMS:
        getattr(dut, f"{name}_en").value = 0

    mismatches = edge_mismatches(stimuli, observed)
    assert not mismatches, f"{len(mismatches)} cycles with wrong memory clock edges, first {mismatches[:4]}"
    assert not data_errors, f"{len(data_errors)} read data errors, first {data_errors[:4]}"

    # Both outcomes of every clock, and holds of every kind
    for counter in counters:
        edges = sum(counts[counter] for counts in observed)
        assert 50 < edges < len(observed) - 50, f"{counter}: {edges} edges in {len(observed)} cycles"
    for name, count in held.items():
        assert count > 50, f"{name}: read data checked in only {count} cycles without a read"
    assert held_over_write > 10, f"tile read data checked over {held_over_write} writes to the other row"
    assert held_over_reset == 3 * len(RAMS), f"read data checked in {held_over_reset} reset cycles"

    # The count must fail against a stimulus that differs in one access:
    # one read of the tile's low row dropped, one idle cycle of the flop
    # array given a read.
    reads = [cycle for cycle, (reset, accesses) in enumerate(stimuli)
             if not reset and accesses["tiled_ram"][0] and accesses["tiled_ram"][1] < 2048]
    idles = [cycle for cycle, (reset, accesses) in enumerate(stimuli)
             if not reset and not accesses["flop_ram"][0]]
    for cycle, name, enable, counter, edges in ((reads[len(reads) // 2], "tiled_ram", False, "tiled_ram_low_edges", 1),
                                                (idles[len(idles) // 2], "flop_ram", True, "flop_ram_edges", 0)):
        altered = [(reset, dict(accesses)) for reset, accesses in stimuli]
        altered[cycle][1][name] = (enable, altered[cycle][1][name][1])
        found = edge_mismatches(altered, observed)
        assert found == [(cycle, counter, int(enable), edges)], f"altered {name} in cycle {cycle}: {found}"


# ============================================================================
# Runner
# ============================================================================


@pytest.fixture(scope="module")
def runner():
    sources = simulation.read_file_list(simulation.DV / "unit" / "tb_common.f")
    return simulation.build(TOPLEVEL, sources)


@pytest.mark.parametrize(
    "testcase", ["ram_random", "ram_hold", "fifo_random", "fifo_clear", "clock_gate", "ram_clock_gate"]
)
def test_common(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_common", testcase=testcase)


# Deliberate test bugs, each applied to a copy of the RAM wrapper under
# build/ and never to rtl/. Each must stop ram_clock_gate on the wrapper's
# assertion a_clock_only_with_access.
WRAPPER = simulation.RTL / "common" / "gmb_ram_1rw.sv"
PLANTED_FAULTS = {
    "gates_open": (".i_en   (access[g]),", ".i_en   (1'b1),"),
    "rows_together": (".i_en   (access[g]),", ".i_en   (i_en),"),
}


@pytest.mark.parametrize("fault", sorted(PLANTED_FAULTS))
def test_ram_clock_assertion(fault):
    old, new = PLANTED_FAULTS[fault]
    text = WRAPPER.read_text()
    assert text.count(old) == 1, f"{WRAPPER} no longer holds the line of fault {fault}"
    copy = simulation.BUILD / "planted" / fault / WRAPPER.name
    copy.parent.mkdir(parents=True, exist_ok=True)
    copy.write_text(text.replace(old, new))

    sources = [copy if source == WRAPPER else source
               for source in simulation.read_file_list(simulation.DV / "unit" / "tb_common.f")]
    assert copy in sources
    runner = simulation.build(TOPLEVEL, sources, name=f"{TOPLEVEL}_{fault}")
    with pytest.raises(simulation.SimTestFailure) as failure:
        simulation.run(runner, TOPLEVEL, "test_common", testcase="ram_clock_gate")
    assert "a_clock_only_with_access" in str(failure.value), str(failure.value)
