# ============================================================================
# test_output_dma_lanes.py  Output DMA with both lanes against a ring model
# ============================================================================

import itertools
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus

import simulation

TOPLEVEL = "tb_output_dma_lanes"
MEMORY_SIZE = 1 << 22
RING_BASE = 0x20_0000
PERIOD = 9
LANES = 2
WATCHDOG_CYCLES = 400_000

ST_MISSING_SAMPLE = 0
ST_WINDOW_FAULT = 1
ST_DROPPED = 2
ST_TAG_ERROR = 6
ST_NO_FIT = 7
ST_SATURATED = 8
ST_INCOMPLETE = 9
WINDOW_FLAGS = (1 << ST_MISSING_SAMPLE) | (1 << ST_WINDOW_FAULT) | (1 << ST_TAG_ERROR)

# lane_fields_t, most significant first
FIELD_WIDTHS = [("compound", 1), ("diverging", 1), ("contrib", 4), ("lines", 5), ("incomplete", 1), ("stored", 1)]

FOUR_LINE_LIMIT = 8
WIDE_LIMIT = 32


# ============================================================================
# Model of the ring, from the interface specification
# ============================================================================


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def value_bytes(value, format16):
    if format16:
        return (saturate((value + 128) >> 8, 16) & 0xFFFF).to_bytes(2, "little")
    return (value & 0xFFFFFF).to_bytes(3, "little")


def record_data(line):
    if line["iq"]:
        raw = b"".join(value_bytes(i, line["format16"]) + value_bytes(q, line["format16"])
                       for i, q in line["outputs"])
    else:
        raw = b"".join(value_bytes(v, line["format16"]) for v in line["samples"])
    return raw + bytes(-len(raw) % 16)


def pack_fields(line):
    word = 0
    for name, width in FIELD_WIDTHS:
        word = (word << width) | (line[name] & ((1 << width) - 1))
    return word


def header_bytes(line, slot, status):
    samples = 0 if status & ((1 << ST_DROPPED) | (1 << ST_NO_FIT)) else (
        line["length"] >> line["decim"] if line["iq"] else line["length"])
    mode = line["overlap"] | (line["format16"] << 1) | (line["compound"] << 2) | (line["diverging"] << 3)
    iq = (1 | (line["decim"] << 1)) if line["iq"] else 0
    return b"".join((
        line["frame"].to_bytes(2, "little"),
        line["tx_index"].to_bytes(2, "little"),
        line["number"].to_bytes(1, "little"),
        mode.to_bytes(1, "little"),
        line["direction"].to_bytes(2, "little"),
        line["angle"].to_bytes(2, "little"),
        iq.to_bytes(1, "little"),
        line["contrib"].to_bytes(1, "little"),
        status.to_bytes(4, "little"),
        samples.to_bytes(4, "little"),
        line["length"].to_bytes(4, "little"),
        slot.to_bytes(4, "little"),
        line["lines"].to_bytes(1, "little"),
        bytes(3),
    ))


def make_window(rng, lines, length, tx_index, iq=False, decim=0, format16=0, window=0):
    """Lines 0 to L - 1 of one window, line l on lane l mod 2 as lane record l >> 1."""
    group_position = rng.randrange(4)
    window_lines = []
    for number in range(lines):
        line = {
            "number": number, "lane": number % 2, "record": number >> 1, "frame": rng.getrandbits(16),
            "tx_index": tx_index, "overlap": 0, "format16": format16, "iq": int(iq), "decim": decim if iq else 0,
            "direction": (lines * (tx_index - group_position) + number) & 0xFFFF,
            "angle": rng.getrandbits(16), "length": length, "window": window,
            "status": rng.choice([0, 0, 1 << ST_MISSING_SAMPLE, 1 << ST_TAG_ERROR]),
            "compound": rng.getrandbits(1), "diverging": rng.getrandbits(1), "contrib": rng.randrange(1, 9),
            "lines": lines, "incomplete": rng.getrandbits(1), "stored": 0, "saturated": 0,
        }
        if iq:
            line["outputs"] = [(rng.randrange(-(1 << 23), 1 << 23), rng.randrange(-(1 << 23), 1 << 23))
                               for _ in range(length >> decim)]
            line["saturated"] = int(rng.random() < 0.3)
        else:
            line["samples"] = [rng.randrange(-(1 << 23), 1 << 23) for _ in range(length)]
        window_lines.append(line)
    return window_lines


def tokens(line):
    """DMA tokens of one record as an IQ lane hands them on."""
    if line["iq"]:
        out = [dict(open=1, data=0, last=0, value=0, value_q=0, saturated=0)]
        count = len(line["outputs"])
        for m, (i, q) in enumerate(line["outputs"]):
            out.append(dict(open=0, data=1, last=int(m == count - 1), value=i, value_q=q,
                            saturated=line["saturated"] if m == count - 1 else 0))
        return out
    count = len(line["samples"])
    return [dict(open=int(n == 0), data=1, last=int(n == count - 1), value=v, value_q=0, saturated=0)
            for n, v in enumerate(line["samples"])]


def lockstep(window):
    """Cycles of the window: the records of both lanes in turn, line pairs in one cycle,
    one token of every record per period."""
    streams = [[line for line in window if line["lane"] == lane] for lane in range(LANES)]
    per_record = {id(line): tokens(line) for line in window}
    steps = max(len(t) for t in per_record.values())
    cycles = []
    for step in range(steps):
        count = max(len(s) for s in streams)
        for index in range(count):
            entry = []
            for lane in range(LANES):
                line = streams[lane][index] if index < len(streams[lane]) else None
                record_tokens = per_record[id(line)] if line is not None else []
                entry.append((line, record_tokens[step]) if step < len(record_tokens) else None)
            cycles.append(entry)
        cycles.extend([[None, None]] * max(0, PERIOD - count))
    return cycles


# ============================================================================
# Environment
# ============================================================================


class Env:
    def __init__(self, dut, slots, shift):
        self.dut = dut
        self.slots = slots
        self.shift = shift
        self.ram = AxiRamWrite(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                               reset_active_level=False, size=MEMORY_SIZE)
        self.ram.log.setLevel("WARNING")
        self.cycle = 0
        self.drops = 0
        self.done = 0
        self.bank_enables = [0] * 4
        self.lane1_edges = 0
        self.out_of_reset = False

    async def start(self):
        dut = self.dut
        for lane in range(LANES):
            self.idle(lane)
        dut.window_status_word.value = 0
        dut.window_final.value = 0
        dut.ring_base.value = RING_BASE
        dut.ring_slots.value = self.slots
        dut.ring_slot_shift.value = self.shift
        dut.ring_consumer.value = 0
        dut.ring_clear.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.count_lane1())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.out_of_reset = True

    async def count_lane1(self):
        """Edges of lane 1's clock from the first cycle after reset on. The gate is open in reset."""
        dut = self.dut
        while True:
            await RisingEdge(dut.u_dma.lane1_clk)
            if self.out_of_reset:
                self.lane1_edges += 1

    def idle(self, lane):
        getattr(self.dut, f"l{lane}_valid").value = 0

    async def monitor(self):
        dut = self.dut
        regions = dut.u_dma.u_regions
        banks = [regions.u_line_fifo] + [regions.g_wide_bank[b].u_bank for b in range(1, 4)]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog: cycle limit reached"
            if str(dut.rst_n.value) != "1":
                continue
            self.drops += int(dut.line_drop_event.value)
            self.done += int(dut.record_done.value)
            for bank, ram in enumerate(banks):
                self.bank_enables[bank] += int(ram.i_en.value)

    def drive(self, lane, line, token):
        dut = self.dut
        prefix = f"l{lane}_"
        values = {
            "valid": 1, "record": line["record"], "open": token["open"], "data": token["data"],
            "last": token["last"], "value": token["value"] & 0xFFFFFF, "value_q": token["value_q"] & 0xFFFFFF,
            "saturated": token["saturated"], "format16": line["format16"], "iq": line["iq"],
            "decim": line["decim"], "window": line["window"], "frame": line["frame"],
            "tx_index": line["tx_index"], "number": line["number"], "overlap": line["overlap"],
            "direction": line["direction"], "angle": line["angle"], "length": line["length"],
            "status": line["status"], "fields": pack_fields(dict(line, incomplete=line["incomplete"] if token["last"] else 0)),
        }
        for name, value in values.items():
            getattr(dut, prefix + name).value = value

    async def run(self, cycles):
        dut = self.dut
        for entry in cycles:
            await RisingEdge(dut.clk)
            for lane in range(LANES):
                if entry[lane] is None:
                    self.idle(lane)
                else:
                    self.drive(lane, *entry[lane])
        await RisingEdge(dut.clk)
        for lane in range(LANES):
            self.idle(lane)

    async def final(self, window_id, status):
        """The window control marks the window final with its status."""
        dut = self.dut
        await RisingEdge(dut.clk)
        word = int(dut.window_status_word.value) & ~(0xFF << (8 * window_id))
        dut.window_status_word.value = word | (status << (8 * window_id))
        dut.window_final.value = int(dut.window_final.value) | (1 << window_id)

    async def wait_producer(self, producer, limit=100_000):
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.dma_idle.value) and int(dut.ring_producer.value) == producer:
                await ClockCycles(dut.clk, 4)
                return
        raise AssertionError(f"producer index {int(dut.ring_producer.value)} never reached {producer}")

    def read_slot(self, slot, size):
        return self.ram.read((RING_BASE + (slot << self.shift)) % MEMORY_SIZE, size)

    def check(self, lines, first_slot, window_status=0):
        for index, line in enumerate(lines):
            slot = (first_slot + index) % self.slots
            status = line["status"] | (window_status & WINDOW_FLAGS) | (line["saturated"] << ST_SATURATED) | (
                line["incomplete"] << ST_INCOMPLETE)
            header = header_bytes(line, slot, status)
            got = self.read_slot(slot, 32)
            assert got == header, f"line {line['number']} slot {slot}: header\n got {got.hex()}\nwant {header.hex()}"
            data = record_data(line)
            got = self.read_slot(slot, 32 + len(data))[32:]
            assert got == data, f"line {line['number']} slot {slot}: data differs"


async def start(dut, slots=40, shift=13):
    env = Env(dut, slots, shift)
    await env.start()
    return env


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def sixteen_lines_rf(dut):
    """Sixteen RF24 and then sixteen RF16 lines on both lanes, slots in line order, every byte."""
    rng = random.Random(simulation.seed() + 41)
    env = await start(dut)
    env.ram.aw_channel.set_pause_generator((rng.random() < 0.2 for _ in itertools.count()))
    env.ram.w_channel.set_pause_generator((rng.random() < 0.2 for _ in itertools.count()))
    produced = 0
    for window_id, format16 in enumerate((0, 1)):
        window = make_window(rng, 16, 264, tx_index=100 + window_id, format16=format16, window=window_id)
        await env.run(lockstep(window))
        status = 1 << ST_WINDOW_FAULT
        await env.final(window_id, status)
        produced += 16
        await env.wait_producer(produced % env.slots)
        env.check(sorted(window, key=lambda line: line["number"]), produced - 16, status)
    assert env.done == 32, f"{env.done} record-done pulses, want 32"
    assert env.drops == 0, f"{env.drops} lines dropped"
    assert all(count > 0 for count in env.bank_enables), f"bank enables {env.bank_enables}"


@cocotb.test()
async def sixteen_lines_iq(dut):
    """Sixteen IQ24 lines at D = 2 and eight IQ16 lines at D = 1, outputs of both lanes together."""
    rng = random.Random(simulation.seed() + 42)
    env = await start(dut)
    produced = 0
    for window_id, (lines, decim, format16) in enumerate(((16, 1, 0), (8, 0, 1))):
        window = make_window(rng, lines, 256, tx_index=7, iq=True, decim=decim, format16=format16,
                             window=window_id)
        await env.run(lockstep(window))
        await env.final(window_id, 0)
        produced += lines
        await env.wait_producer(produced)
        env.check(window, produced - lines)
    assert env.drops == 0, f"{env.drops} lines dropped"


@cocotb.test()
async def record_limit_of_each_mode(dut):
    """With write responses held, a four-line record finds eight records open and is dropped, while
    records of a 16-line bank are taken until 32 are open."""
    rng = random.Random(simulation.seed() + 43)
    env = await start(dut, slots=60, shift=12)
    env.ram.b_channel.set_pause_generator(itertools.repeat(True))

    # Eight four-line records on lane 0 use eight contexts
    # Short RF16 records of one burst each, so the held responses never fill
    # the writer's queue before the last record is open
    four = make_window(rng, 8, 64, tx_index=1, format16=1)
    for line in four:
        line.update(lane=0, record=line["number"] % 6, lines=0, contrib=0, compound=0, diverging=0,
                    incomplete=0, stored=int(line["number"] % 6 >= 4))
    for line in four:
        await env.run([[(line, token), None] for token in tokens(line)])
    await env.final(0, 0)
    assert env.drops == 0, f"{env.drops} drops before the limit"
    assert env.lane1_edges == 0, f"lane 1 took {env.lane1_edges} clock edges in a four-line transmit"

    # A ninth four-line record is dropped whole
    extra = dict(four[0], number=3, record=3)
    await env.run([[(extra, token), None] for token in tokens(extra)])
    await ClockCycles(dut.clk, 4)
    assert env.drops == 1, f"{env.drops} drops, the ninth four-line record must be dropped"

    # Records of a 16-line bank are taken up to 32 contexts: 24 more fit
    wide = make_window(rng, 16, 64, tx_index=2, format16=1, window=1)
    await env.run(lockstep(wide))
    wide2 = make_window(rng, 16, 64, tx_index=3, format16=1, window=2)
    await env.run(lockstep(wide2))
    await ClockCycles(dut.clk, 4)
    assert env.drops == 1 + 8, f"{env.drops} drops, want the last 8 of 40 wide records dropped"
    assert env.lane1_edges > 0, "lane 1 took no clock edge for its records"

    # Two drops in one cycle leave as two pulses
    env.ram.b_channel.clear_pause_generator()
    env.ram.b_channel.pause = False
    await env.final(1, 0)
    await env.final(2, 0)
    await env.wait_producer(8 + 24)
    env.check(four, 0)
    env.check(wide, 8)
    env.check(wide2[:8], 24)


@cocotb.test()
async def sixteen_line_stall(dut):
    """A W stall of 4,000 cycles in a 16-line window: every line is exact or dropped whole with a header."""
    rng = random.Random(simulation.seed() + 44)
    env = await start(dut)
    env.ram.w_channel.set_pause_generator(itertools.chain(itertools.repeat(False, 2000),
                                                          itertools.repeat(True, 4000), itertools.repeat(False)))
    window = make_window(rng, 16, 1024, tx_index=9)
    await env.run(lockstep(window))
    await env.final(0, 0)
    await env.wait_producer(16)
    dropped = 0
    for slot, line in enumerate(window):
        header = env.read_slot(slot, 32)
        status = int.from_bytes(header[12:16], "little")
        if status & (1 << ST_DROPPED):
            dropped += 1
            want = header_bytes(line, slot, line["status"] | (1 << ST_DROPPED) | (line["incomplete"] << ST_INCOMPLETE))
            assert header == want, f"line {line['number']}: dropped header\n got {header.hex()}\nwant {want.hex()}"
        else:
            env.check([line], slot)
    assert dropped > 0, "the stall dropped no line"
    assert env.drops == dropped, f"{env.drops} drop events for {dropped} dropped headers"
    assert env.done == 16, f"{env.done} record-done pulses, want 16"


# ============================================================================
# Runner
# ============================================================================

TESTS = ["sixteen_lines_rf", "sixteen_lines_iq", "record_limit_of_each_mode", "sixteen_line_stall"]


@pytest.fixture(scope="module")
def runner():
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "common" / "gmb_ram_1rw.sv",
        simulation.RTL / "common" / "gmb_clock_gate.sv",
        simulation.RTL / "common" / "gmb_skid_slice.sv",
        simulation.RTL / "common" / "gmb_sync_fifo.sv",
    ] + sorted((simulation.RTL / "dma").glob("*.sv")) + [simulation.DV / "unit" / "tb_output_dma_lanes.sv"]
    sources += simulation.read_file_list(simulation.RTL / "sim_models.f")
    return simulation.build(TOPLEVEL, sources, name="output_dma_lanes")


@pytest.mark.parametrize("testcase", TESTS)
def test_output_dma_lanes(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_output_dma_lanes", testcase=testcase)
