# ============================================================================
# test_output_dma.py  Output DMA against a model of the ring layout
# ============================================================================

import itertools
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus

import simulation

TOPLEVEL = "tb_output_dma"
MEMORY_SIZE = 1 << 22
RING_BASE = 0x10_0000
HIGH_RING_BASE = 0xC5_9A3D_7000
PERIOD = 9
LINES = 4
WATCHDOG_CYCLES = 400_000

ST_MISSING_SAMPLE = 0
ST_WINDOW_FAULT = 1
ST_DROPPED = 2
ST_BUS_ERROR = 3
ST_TAG_ERROR = 6
ST_NO_FIT = 7
ST_SATURATED = 8


# ============================================================================
# Model
# ============================================================================


def saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def round16(value):
    return saturate((value + 128) >> 8, 16)


def value_bytes(value, format16):
    if format16:
        return (round16(value) & 0xFFFF).to_bytes(2, "little")
    return (value & 0xFFFFFF).to_bytes(3, "little")


def data_bytes(samples, format16):
    """Sample area of an RF record, padded with zeros to whole beats."""
    raw = b"".join(value_bytes(v, format16) for v in samples)
    return raw + bytes(-len(raw) % 16)


def record_data(line):
    """Sample area of any record: IQ records carry I then Q of each output."""
    if not line.get("iq"):
        return data_bytes(line["samples"], line["format16"])
    raw = b"".join(value_bytes(i, line["format16"]) + value_bytes(q, line["format16"])
                   for i, q, _ in line["outputs"])
    return raw + bytes(-len(raw) % 16)


def record_samples(line):
    """The samples field: W for RF, M = W / D for IQ."""
    return line["length"] >> line["decim"] if line.get("iq") else line["length"]


def iq_byte(line):
    return (1 | (line["decim"] << 1)) if line.get("iq") else 0


def saturated(line):
    return any(sat for _, _, sat in line.get("outputs", []))


def header_bytes(line, slot, status):
    samples = 0 if status & ((1 << ST_DROPPED) | (1 << ST_NO_FIT)) else record_samples(line)
    return b"".join(
        (
            line["frame"].to_bytes(2, "little"),
            line["tx_index"].to_bytes(2, "little"),
            line["line"].to_bytes(1, "little"),
            (line["overlap"] | (line["format16"] << 1)).to_bytes(1, "little"),
            line["direction"].to_bytes(2, "little"),
            (line["angle"] & 0xFFFF).to_bytes(2, "little"),
            iq_byte(line).to_bytes(1, "little"),
            bytes(1),
            status.to_bytes(4, "little"),
            samples.to_bytes(4, "little"),
            line["length"].to_bytes(4, "little"),
            slot.to_bytes(4, "little"),
            bytes(4),
        )
    )


def fits(line, shift):
    return 32 + len(record_data(line)) <= (1 << shift)


def make_window(rng, frame, tx_index, length, bank, format16, extremes=False):
    lines = []
    for number in range(LINES):
        if extremes:
            pool = [-(1 << 23), (1 << 23) - 1, (1 << 23) - 128, (1 << 23) - 129, -129, -128, -1, 0, 127, 128]
            samples = [rng.choice(pool) if rng.random() < 0.3 else rng.randrange(-(1 << 23), 1 << 23)
                       for _ in range(length)]
        else:
            samples = [rng.randrange(-(1 << 23), 1 << 23) for _ in range(length)]
        status = rng.choice([0, 0, 1 << ST_MISSING_SAMPLE, 1 << ST_WINDOW_FAULT, 1 << ST_TAG_ERROR])
        lines.append(
            {
                "frame": frame,
                "tx_index": tx_index,
                "line": number,
                "overlap": 0,
                "format16": format16,
                "bank": bank,
                "direction": 4 * tx_index + number,
                "angle": rng.randrange(-(1 << 15), 1 << 15),
                "length": length,
                "status": status,
                "samples": samples,
            }
        )
    return lines


def make_iq_window(rng, frame, tx_index, length, bank, format16, decim, saturate_rate=0.0):
    """Four IQ lines of M = W / D random complex outputs, each with a flag
    for a saturated I or Q value."""
    lines = make_window(rng, frame, tx_index, length, bank, format16)
    for line in lines:
        pool = [-(1 << 23), (1 << 23) - 1, (1 << 23) - 128, (1 << 23) - 129, -129, -128, -1, 0, 127, 128]
        outputs = []
        for _ in range(length >> decim):
            i, q = (rng.choice(pool) if rng.random() < 0.2 else rng.randrange(-(1 << 23), 1 << 23)
                    for _ in range(2))
            outputs.append((i, q, int(rng.random() < saturate_rate)))
        line.update(iq=1, decim=decim, outputs=outputs, samples=None)
    return lines


def as_record(line, record):
    """The same line as record 4 or 5, a stored line written on its own."""
    return dict(line, record=record, overlap=1, direction=2 * line["tx_index"] + record - 2)


def record_of(line):
    return line.get("record", line["line"])


def record_tokens(line):
    """DMA tokens of one record in order. An IQ record opens with a token
    that carries no sample, an RF record opens with its first sample."""
    if line.get("iq"):
        tokens = [{"open": 1, "data": 0, "last": 0, "value": 0, "value_q": 0, "saturated": 0}]
        for m, (i, q, sat) in enumerate(line["outputs"]):
            tokens.append({"open": 0, "data": 1, "last": int(m == len(line["outputs"]) - 1),
                           "value": i, "value_q": q, "saturated": sat})
        return tokens
    length = len(line["samples"])
    return [{"open": int(n == 0), "data": 1, "last": int(n == length - 1), "value": v, "value_q": 0,
             "saturated": 0} for n, v in enumerate(line["samples"])]


def tokens_after_sample(line, sample):
    """Tokens the IQ demodulator has handed on once the corrector token of
    this sample has gone in (Design Specification, Emission). Output m leaves
    with sample (m + 4) D, and the last sample sends the tail outputs."""
    if not line.get("iq"):
        return sample + 1
    outputs = len(line["outputs"])
    if sample == line["length"] - 1:
        return 1 + outputs
    return 1 + max(0, sample // (1 << line["decim"]) - 3)


def paced_stream(window, flush=(), rate=PERIOD):
    """Cycle-by-cycle DMA tokens as the IQ demodulator gives them: the
    corrector hands lines 0 to 3 in the first four cycles of each period and
    the stored lines 4 and 5 in the next two, and the demodulator's output
    queue passes one token per cycle in the order its input tokens made them."""
    lines = list(window) + list(flush)
    tokens = {id(line): record_tokens(line) for line in lines}
    sent = {id(line): 0 for line in lines}
    queue = []
    stream = []
    periods = max(line["length"] for line in lines)
    for period in range(periods):
        for slot in range(rate):
            line = lines[slot] if slot < len(lines) else None
            if line is not None and period < line["length"]:
                upto = tokens_after_sample(line, period)
                queue += [(line, token) for token in tokens[id(line)][sent[id(line)]:upto]]
                sent[id(line)] = upto
            stream.append(queue.pop(0) if queue else None)
    while queue:
        stream.append(queue.pop(0))
    return stream


def dense_stream(rng, lines):
    """One token in every cycle, records interleaved at random. The tail
    outputs of an IQ record stay together, as the demodulator emits them."""
    blocks = {}
    for line in lines:
        tokens = record_tokens(line)
        tail = (5 if line["decim"] == 0 else 4) if line.get("iq") else 1
        blocks[id(line)] = [[token] for token in tokens[:-tail]] + [tokens[-tail:]]
    stream = []
    pending = list(lines)
    while pending:
        line = rng.choice(pending)
        stream += [(line, token) for token in blocks[id(line)].pop(0)]
        if not blocks[id(line)]:
            pending.remove(line)
    return stream


def longest_run(stream):
    """Longest run of one record's tokens in consecutive cycles that the
    token of another record follows in the next cycle."""
    best = 0
    run = 0
    for previous, current in zip(stream, stream[1:] + [None]):
        if previous is None:
            run = 0
            continue
        run += 1
        if current is not None and record_of(current[0]) != record_of(previous[0]):
            best = max(best, run)
            run = 0
        elif current is None:
            run = 0
    return best


def crosses_last_beat(line):
    """The last IQ24 output runs into one more beat."""
    return line.get("iq") and not line["format16"] and (6 * len(line["outputs"])) % 16 in (2, 4)


def expected_status(line, extra=0):
    return line["status"] | extra | ((1 << ST_SATURATED) if saturated(line) else 0)


# ============================================================================
# Environment
# ============================================================================


class ErrorRam(AxiRamWrite):
    """Memory that answers SLVERR for bursts touching chosen 16-byte beats."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_beats = set()
        self.addresses = []

    async def _write(self, address, data):
        self.addresses.append(address)
        if (address >> 4) in self.error_beats:
            raise ValueError("injected error")
        await super()._write(address, data)


class Env:
    def __init__(self, dut, slots, shift, formats=(0, 1), base=RING_BASE):
        self.dut = dut
        self.slots = slots
        self.shift = shift
        self.base = base
        self.formats = formats
        self.ram = ErrorRam(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                            reset_active_level=False, size=MEMORY_SIZE)
        self.ram.log.setLevel("WARNING")
        self.events = {"record_done": 0, "line_drop_event": 0, "bus_error_event": 0, "header_error": 0}
        self.header_error_slots = []
        self.consumer = 0
        self.cycle = 0
        self.published = 0
        self.producer_seen = 0
        self.fifo_enables = 0

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        dut.rst_n.value = 1
        await ReadOnly()
        assert int(dut.m_axi_bready.value) == 1, "bready low in the first cycle after reset"
        assert int(dut.dma_idle.value) == 1, "DMA not idle after reset"
        self.consumer = 0

    def configure(self):
        dut = self.dut
        dut.ring_base.value = self.base
        dut.ring_slots.value = self.slots
        dut.ring_slot_shift.value = self.shift
        dut.ring_consumer.value = self.consumer
        dut.ring_clear.value = 0
        dut.format0.value = self.formats[0]
        dut.format1.value = self.formats[1]

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog: cycle limit reached"
            if str(dut.rst_n.value) != "1":
                self.producer_seen = 0
                continue
            self.fifo_enables += int(dut.u_dma.u_regions.u_line_fifo.i_en.value)

            # Slots passed by the producer index
            producer = int(dut.ring_producer.value)
            self.published += (producer - self.producer_seen) % self.slots
            self.producer_seen = producer

            for name in self.events:
                if int(getattr(dut, name).value):
                    self.events[name] += 1
            if self.events["record_done"] > self.published:
                raise AssertionError(
                    f"cycle {self.cycle}: record-done pulse {self.events['record_done']} "
                    f"with {self.published} slots published"
                )
            if int(dut.header_error.value):
                self.header_error_slots.append(int(dut.header_error_slot.value))

    async def drive(self, windows, gap_periods=4, rate=PERIOD):
        """Tokens in sample order, lines 0 to 3 in the first cycles of a period."""
        dut = self.dut
        for lines in windows:
            length = lines[0]["length"]
            for sample in range(length):
                for line in lines:
                    await RisingEdge(dut.clk)
                    dut.line_valid.value = 1
                    dut.line_record.value = line["line"]
                    dut.line_first.value = int(sample == 0)
                    dut.line_data.value = 1
                    dut.line_last.value = int(sample == length - 1)
                    dut.line_value.value = line["samples"][sample] & 0xFFFFFF
                    dut.line_value_q.value = 0
                    dut.line_saturated.value = 0
                    dut.line_iq.value = 0
                    dut.line_decim.value = 0
                    dut.line_bank.value = line["bank"]
                    dut.line_frame.value = line["frame"]
                    dut.line_tx_index.value = line["tx_index"]
                    dut.line_number.value = line["line"]
                    dut.line_overlap.value = line["overlap"]
                    dut.line_direction.value = line["direction"]
                    dut.line_angle.value = line["angle"] & 0xFFFF
                    dut.line_length.value = length
                    dut.line_status.value = line["status"]
                    dut.line_window.value = line.get("window", 0)
                await RisingEdge(dut.clk)
                dut.line_valid.value = 0
                for _ in range(rate - LINES - 1):
                    await RisingEdge(dut.clk)
            for _ in range(gap_periods * PERIOD):
                await RisingEdge(dut.clk)

    async def drive_stream(self, stream):
        """One DMA token, or none, per cycle."""
        dut = self.dut
        for entry in stream:
            await RisingEdge(dut.clk)
            if entry is None:
                dut.line_valid.value = 0
                continue
            line, token = entry
            dut.line_valid.value = 1
            dut.line_record.value = record_of(line)
            dut.line_first.value = token["open"]
            dut.line_data.value = token["data"]
            dut.line_last.value = token["last"]
            dut.line_value.value = token["value"] & 0xFFFFFF
            dut.line_value_q.value = token["value_q"] & 0xFFFFFF
            dut.line_saturated.value = token["saturated"]
            dut.line_iq.value = line.get("iq", 0)
            dut.line_decim.value = line.get("decim", 0)
            dut.line_bank.value = line["bank"]
            dut.line_frame.value = line["frame"]
            dut.line_tx_index.value = line["tx_index"]
            dut.line_number.value = line["line"]
            dut.line_overlap.value = line["overlap"]
            dut.line_direction.value = line["direction"]
            dut.line_angle.value = line["angle"] & 0xFFFF
            dut.line_length.value = line["length"]
            dut.line_status.value = line["status"]
            dut.line_window.value = line.get("window", 0)
        await RisingEdge(dut.clk)
        dut.line_valid.value = 0

    async def wait_idle(self, limit=200_000):
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.dma_idle.value) and int(dut.ring_producer.value) == self.expected_producer:
                # Events are registered one cycle after the index moves
                await ClockCycles(dut.clk, 4)
                return
        raise AssertionError("DMA did not become idle")

    def check_record_done(self):
        """One record-done pulse for each slot the producer index has passed."""
        assert self.events["record_done"] == self.published, (
            f"{self.events['record_done']} record-done pulses for {self.published} slots published"
        )

    def slot_address(self, slot):
        return self.base + (slot << self.shift)

    def read_slot(self, slot, size):
        return self.ram.read(self.slot_address(slot) % MEMORY_SIZE, size)


def idle_inputs(dut):
    for name in ("line_valid", "line_record", "line_first", "line_last", "line_value", "line_bank",
                 "line_frame", "line_tx_index", "line_number", "line_overlap", "line_direction",
                 "line_angle", "line_length", "line_status", "line_window", "window_status_word",
                 "line_value_q", "line_saturated", "line_iq", "line_decim"):
        getattr(dut, name).value = 0
    # RF tokens carry a sample unless a test drives IQ records
    dut.line_data.value = 1
    # Every window status final unless a test models the window control
    dut.window_final.value = 0xF
    dut.m_axi_awready.value = 0
    dut.m_axi_wready.value = 0
    dut.m_axi_bvalid.value = 0


async def start(dut, slots, shift, formats=(0, 1), base=RING_BASE):
    idle_inputs(dut)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    env = Env(dut, slots, shift, formats, base)
    env.configure()

    # Monitor through reset, so the first cycle after it is counted too
    cocotb.start_soon(env.monitor())
    await env.reset()
    return env


def random_pauses(rng, busy):
    while True:
        yield rng.random() < busy


def check_published(env, expected, slot_of):
    """Compare every published record with the model."""
    for index, (line, status, check_data) in enumerate(expected):
        slot = slot_of[index]
        header = header_bytes(line, slot, status)
        got = env.read_slot(slot, 32)
        assert got == header, (
            f"record {index} slot {slot}: header\n got {got.hex()}\nwant {header.hex()}"
        )
        if check_data:
            want = record_data(line)
            got = env.read_slot(slot, 32 + len(want))[32:]
            if got != want:
                first = next(i for i in range(len(want)) if got[i] != want[i])
                raise AssertionError(
                    f"record {index} slot {slot}: data differs from byte {first}: "
                    f"got {got[first:first + 16].hex()} want {want[first:first + 16].hex()}"
                )


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def records_exact(dut):
    """Both formats, odd beat counts and 4 KB crossings, with random backpressure."""
    rng = random.Random(simulation.seed())
    env = await start(dut, slots=64, shift=13)
    env.ram.aw_channel.set_pause_generator(random_pauses(rng, 0.3))
    env.ram.w_channel.set_pause_generator(random_pauses(rng, 0.3))
    env.ram.b_channel.set_pause_generator(random_pauses(rng, 0.3))

    windows = [
        make_window(rng, 7, 0, 256, 0, 0, extremes=True),
        make_window(rng, 7, 1, 264, 1, 1, extremes=True),
        make_window(rng, 7, 2, 2040, 0, 0),
        make_window(rng, 8, 0, 520, 1, 1),
    ]
    await env.drive(windows)

    expected = [(line, line["status"], True) for lines in windows for line in lines]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()

    check_published(env, expected, list(range(len(expected))))
    assert env.events["record_done"] == len(expected)
    assert env.events["line_drop_event"] == 0
    assert env.events["bus_error_event"] == 0

    # The line FIFO is enabled once to write and once to read each data beat
    beats = sum(len(data_bytes(line["samples"], line["format16"])) // 16 for line, _, _ in expected)
    assert env.fifo_enables == 2 * beats, f"{env.fifo_enables} line FIFO enables for {beats} beats"
    await ClockCycles(dut.clk, 500)
    assert env.fifo_enables == 2 * beats, "line FIFO enabled while idle"


@cocotb.test()
async def ring_wrap_and_consumer(dut):
    """A small ring wraps while the host consumes behind the producer."""
    rng = random.Random(simulation.seed() + 1)
    env = await start(dut, slots=5, shift=12)
    windows = [make_window(rng, 1, tx, 256, tx % 2, tx % 2) for tx in range(3)]

    # The host frees every published slot after checking it
    expected = [(line, line["status"], True) for lines in windows for line in lines]
    checked = []

    async def host():
        producer_seen = 0
        while len(checked) < len(expected):
            await RisingEdge(dut.clk)
            await ReadOnly()
            producer = int(dut.ring_producer.value)
            while producer_seen != producer:
                index = len(checked)
                line, status, _ = expected[index]
                assert producer_seen == index % 5
                check_published(env, [expected[index]], [producer_seen])
                checked.append(index)
                producer_seen = (producer_seen + 1) % 5
            await RisingEdge(dut.clk)
            dut.ring_consumer.value = producer_seen

    host_task = cocotb.start_soon(host())
    await env.drive(windows, gap_periods=300)
    env.expected_producer = len(expected) % 5
    await env.wait_idle()
    env.check_record_done()
    await host_task
    assert env.events["record_done"] == len(expected)
    assert env.events["line_drop_event"] == 0


@cocotb.test()
async def ring_full_drops(dut):
    """Lines that find no free slot are written nowhere and counted."""
    rng = random.Random(simulation.seed() + 2)
    env = await start(dut, slots=3, shift=12)
    windows = [make_window(rng, 2, 5, 256, 0, 0)]
    await env.drive(windows)

    # Two slots can be used, so lines 2 and 3 are dropped
    expected = [(windows[0][0], windows[0][0]["status"], True), (windows[0][1], windows[0][1]["status"], True)]
    env.expected_producer = 2
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, [0, 1])
    assert env.ram.read(env.slot_address(2) % MEMORY_SIZE, 64) == bytes(64), "dropped line was written"
    assert env.events["line_drop_event"] == 2
    assert env.events["record_done"] == 2


@cocotb.test()
async def no_fit(dut):
    """A record larger than its slot gets a NO_FIT header and no data."""
    rng = random.Random(simulation.seed() + 3)
    env = await start(dut, slots=16, shift=12)
    windows = [make_window(rng, 3, 9, 2048, 0, 0), make_window(rng, 3, 10, 2040, 1, 1)]
    await env.drive(windows)

    expected = []
    for lines in windows:
        for line in lines:
            if fits(line, 12):
                expected.append((line, line["status"], True))
            else:
                expected.append((line, line["status"] | (1 << ST_NO_FIT), False))
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    too_large = [index for index, (_, status, _) in enumerate(expected) if status & (1 << ST_NO_FIT)]
    assert too_large, "the test has no record that does not fit"
    for slot in too_large:
        assert env.read_slot(slot, 4096)[32:] == bytes(4064), f"slot {slot}: data written for NO_FIT"
    assert env.events["line_drop_event"] == len(too_large)


@cocotb.test()
async def bus_errors(dut):
    """An error on a data burst flags the header, one on a header loads the slot."""
    rng = random.Random(simulation.seed() + 4)
    env = await start(dut, slots=16, shift=12)
    windows = [make_window(rng, 4, 0, 256, 0, 0), make_window(rng, 4, 1, 256, 0, 0)]

    # Record 1 gets a data error, record 6 a header error
    data_error_slot = 1
    header_error_slot = 6
    env.ram.error_beats.add((env.slot_address(data_error_slot) + 32 + 16 * 20) >> 4)
    env.ram.error_beats.add(env.slot_address(header_error_slot) >> 4)

    await env.drive(windows)
    expected = []
    for index, line in enumerate(line for lines in windows for line in lines):
        status = line["status"] | ((1 << ST_BUS_ERROR) if index == data_error_slot else 0)
        expected.append((line, status, index not in (data_error_slot, header_error_slot)))
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()

    # The failed header never reached memory, so only the others are compared
    check_published(env, [e for i, e in enumerate(expected) if i != header_error_slot],
                    [i for i in range(len(expected)) if i != header_error_slot])
    assert env.events["bus_error_event"] == 2
    assert env.header_error_slots == [header_error_slot]
    assert env.events["record_done"] == len(expected)


@cocotb.test()
async def overflow_drops(dut):
    """A write stall that outlasts the regions drops whole lines and recovers."""
    rng = random.Random(simulation.seed() + 5)
    env = await start(dut, slots=32, shift=12)
    env.ram.w_channel.set_pause_generator(itertools.chain(itertools.repeat(True, 4000), itertools.repeat(False)))
    windows = [make_window(rng, 5, 0, 512, 0, 0), make_window(rng, 5, 1, 256, 1, 1)]
    await env.drive(windows, gap_periods=400)

    # The first window stalls long enough to fill every region
    expected = [(line, line["status"] | (1 << ST_DROPPED), False) for line in windows[0]]
    expected += [(line, line["status"], True) for line in windows[1]]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    assert env.events["line_drop_event"] == 4
    assert env.events["record_done"] == 8


@cocotb.test()
async def late_window_status(dut):
    """A tag mismatch reaches the window status after the lines' last samples:
    the headers wait until the window status is final, every header of the
    window carries it, and the status of another window is not taken."""
    rng = random.Random(simulation.seed() + 7)
    env = await start(dut, slots=16, shift=12)
    lines = make_window(rng, 3, 5, 256, 0, 0)
    for line in lines:
        line["window"] = 2
        line["status"] = 0

    await RisingEdge(dut.clk)
    dut.window_final.value = 0xF & ~(1 << 2)
    await env.drive([lines], gap_periods=20)
    await ReadOnly()
    assert int(dut.ring_producer.value) == 0, "a record was published before its status was final"
    assert env.read_slot(0, 32) == bytes(32), "a header was written before the status was final"

    await RisingEdge(dut.clk)
    dut.window_status_word.value = (1 << (8 * 2 + ST_TAG_ERROR)) | (1 << (8 * 1 + ST_MISSING_SAMPLE))
    await RisingEdge(dut.clk)
    dut.window_final.value = 0xF

    expected = [(line, 1 << ST_TAG_ERROR, True) for line in lines]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    assert env.events["record_done"] == len(expected)


@cocotb.test()
async def stall_spans_window_reuse(dut):
    """Write responses held over six windows, so the identifiers of the first
    two windows are reused while their headers wait: each header carries the
    final status of its own window, never that of the newer window."""
    rng = random.Random(simulation.seed() + 8)
    env = await start(dut, slots=32, shift=12, formats=(1, 1))
    env.ram.b_channel.set_pause_generator(itertools.repeat(True))
    await RisingEdge(dut.clk)

    final_status = [1 << ST_TAG_ERROR, 1 << ST_WINDOW_FAULT, 1 << ST_MISSING_SAMPLE,
                    1 << ST_TAG_ERROR, 1 << ST_MISSING_SAMPLE, (1 << ST_WINDOW_FAULT) | (1 << ST_TAG_ERROR)]
    windows = []
    status_word = 0
    final = 0
    dut.window_final.value = final
    for index, status in enumerate(final_status):
        window_id = index % 4
        lines = make_window(rng, 9, index, 128, 1, 1)
        for line in lines:
            line["window"] = window_id
            line["status"] = 0
        windows.append(lines)

        # Acceptance clears the identifier's status and final flag
        status_word &= ~(0xFF << (8 * window_id))
        final &= ~(1 << window_id)
        dut.window_status_word.value = status_word
        dut.window_final.value = final
        await env.drive([lines], gap_periods=0)

        # The status completes after the last samples and then becomes final
        status_word |= status << (8 * window_id)
        dut.window_status_word.value = status_word
        await ClockCycles(dut.clk, 3)
        final |= 1 << window_id
        dut.window_final.value = final
        await ClockCycles(dut.clk, 30 * PERIOD)

    await ReadOnly()
    assert int(dut.ring_producer.value) == 0, "a record was published while responses were held"
    await RisingEdge(dut.clk)
    env.ram.b_channel.clear_pause_generator()
    env.ram.b_channel.pause = False

    # Eight contexts hold the first two windows, so the later windows are dropped
    expected = [(line, final_status[index], True) for index in range(2) for line in windows[index]]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    assert env.events["record_done"] == len(expected)
    assert env.events["line_drop_event"] == 4 * (len(final_status) - 2)


@cocotb.test()
async def held_over_four_triggers(dut):
    """Window A (identifier 0, W = 256) waits for its write responses while
    triggers B, C, D and E are accepted, the last reusing identifier 0 with a
    missing beat. The identifier's flags follow the window control: cleared
    at acceptance, set while the window records and final once its lines have
    left the corrector. A's headers carry A's status, never E's."""
    rng = random.Random(simulation.seed() + 10)
    env = await start(dut, slots=32, shift=12)
    env.ram.b_channel.set_pause_generator(itertools.repeat(True))
    await RisingEdge(dut.clk)

    length = 256
    lag_periods = 272
    own_status = [1 << ST_WINDOW_FAULT, 1 << ST_TAG_ERROR, 0, 0, 1 << ST_MISSING_SAMPLE]
    windows = []
    status_word = 0
    final = 0
    dut.window_final.value = final
    cycle_accepted = []
    for index, status in enumerate(own_status):
        window_id = index % 4
        lines = make_window(rng, 7, index, length, 0, 0)
        for line in lines:
            line["window"] = window_id
            line["status"] = status
        windows.append(lines)

        # Acceptance clears the identifier, the window records for L periods
        # before its first line sample and sets its flags while it records
        status_word &= ~(0xFF << (8 * window_id))
        final &= ~(1 << window_id)
        dut.window_status_word.value = status_word
        dut.window_final.value = final
        cycle_accepted.append(env.cycle)
        await ClockCycles(dut.clk, PERIOD * lag_periods // 2)
        status_word |= status << (8 * window_id)
        dut.window_status_word.value = status_word
        await ClockCycles(dut.clk, PERIOD * lag_periods // 2)
        await env.drive([lines], gap_periods=2)
        final |= 1 << window_id
        dut.window_final.value = final

    await ReadOnly()
    held = env.cycle - cycle_accepted[1]
    dut._log.info(f"responses held for {held} cycles after the second trigger")
    assert held >= 19_000, f"hold of {held} cycles is shorter than four windows"
    assert int(dut.ring_producer.value) == 0, "a record was published while responses were held"
    assert (int(dut.window_status_word.value) & 0xFF) == 1 << ST_MISSING_SAMPLE
    await RisingEdge(dut.clk)
    env.ram.b_channel.clear_pause_generator()
    env.ram.b_channel.pause = False

    # A's bursts fill the response queue, so B overflows its regions. Eight
    # contexts hold A and B, so C, D and E find none.
    expected = [(line, own_status[0], True) for line in windows[0]]
    expected += [(line, own_status[1] | (1 << ST_DROPPED), False) for line in windows[1]]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    assert env.events["line_drop_event"] == 4 * 4


@cocotb.test()
async def format_fixed_at_first_sample(dut):
    """FORMAT of the window's bank is rewritten while its records are open and
    draining: every record keeps the format and length it had at its first
    sample."""
    rng = random.Random(simulation.seed() + 11)
    env = await start(dut, slots=16, shift=12, formats=(0, 1))
    env.ram.w_channel.set_pause_generator(random_pauses(rng, 0.5))
    lines = make_window(rng, 7, 5, 256, 0, 0)

    async def rewrite():
        await ClockCycles(dut.clk, 40 * PERIOD)
        dut.format0.value = 1

    cocotb.start_soon(rewrite())
    await env.drive([lines])
    expected = [(line, line["status"], True) for line in lines]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))


@cocotb.test()
async def geometry_change(dut):
    """A new ring geometry, taken with the clear pulse while idle, places the
    next records at the new base and slot size from slot 0."""
    rng = random.Random(simulation.seed() + 9)
    env = await start(dut, slots=8, shift=12)
    first = make_window(rng, 1, 0, 256, 0, 0)
    await env.drive([first])
    env.expected_producer = LINES
    await env.wait_idle()
    check_published(env, [(line, line["status"], True) for line in first], list(range(LINES)))

    # Geometry write as the registers make it: ports change, then one clear pulse
    await RisingEdge(dut.clk)
    env.base = 0x20_0000
    env.shift = 13
    env.slots = 6
    env.configure()
    dut.ring_clear.value = 1
    await RisingEdge(dut.clk)
    dut.ring_clear.value = 0
    await ReadOnly()
    assert int(dut.ring_producer.value) == 0, "producer index not cleared"
    env.producer_seen = 0

    second = make_window(rng, 1, 1, 2040, 0, 0)
    await env.drive([second])
    env.expected_producer = LINES
    await env.wait_idle()
    check_published(env, [(line, line["status"], True) for line in second], list(range(LINES)))
    assert fits(second[0], 13) and not fits(second[0], 12), "the window does not tell the slot sizes apart"


@cocotb.test()
async def high_ring_base(dut):
    """A ring high in the 40-bit address space is written at its own
    addresses, every address bit above the memory model's size included."""
    rng = random.Random(simulation.seed() + 19)
    env = await start(dut, slots=16, shift=12, base=HIGH_RING_BASE)
    env.ram.aw_channel.set_pause_generator(random_pauses(rng, 0.3))
    windows = [make_window(rng, 3, 0, 256, 0, 0), make_window(rng, 3, 1, 264, 1, 1)]
    await env.drive(windows)

    expected = [(line, line["status"], True) for lines in windows for line in lines]
    env.expected_producer = len(expected)
    await env.wait_idle()
    check_published(env, expected, list(range(len(expected))))

    # Slot i spans RING_BASE + i * 2^shift up to the next slot
    assert env.ram.addresses, "no write reached the memory"
    for address in env.ram.addresses:
        slot = (address - HIGH_RING_BASE) >> env.shift
        assert 0 <= slot < len(expected), f"write at {address:#012x} outside slots 0 to {len(expected) - 1}"


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-window abandons it, and the next window is exact."""
    rng = random.Random(simulation.seed() + 6)
    env = await start(dut, slots=16, shift=12)
    env.ram.b_channel.set_pause_generator(random_pauses(rng, 0.5))
    first = make_window(rng, 6, 0, 256, 0, 0)
    drive = cocotb.start_soon(env.drive([first]))
    await ClockCycles(dut.clk, 100 * PERIOD)
    drive.cancel()
    idle_inputs(dut)
    await env.reset()
    assert int(dut.ring_producer.value) == 0
    await RisingEdge(dut.clk)
    env.configure()

    second = make_window(rng, 6, 1, 256, 1, 1)
    await env.drive([second])
    expected = [(line, line["status"], True) for line in second]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))


@cocotb.test()
async def iq_records_exact(dut):
    """IQ24 and IQ16 records at every decimation code, paced as the IQ
    demodulator gives them, with stored lines 4 and 5 beside two windows:
    byte layout, iq header byte, M samples and SATURATED."""
    rng = random.Random(simulation.seed() + 12)
    env = await start(dut, slots=64, shift=13, formats=(0, 1))
    env.ram.aw_channel.set_pause_generator(random_pauses(rng, 0.3))
    env.ram.w_channel.set_pause_generator(random_pauses(rng, 0.3))
    env.ram.b_channel.set_pause_generator(random_pauses(rng, 0.3))

    # (length, bank and format, decimation code)
    settings = [(256, 0, 0), (512, 1, 1), (280, 0, 2), (264, 1, 3),
                (280, 0, 3), (256, 1, 0), (520, 0, 1), (520, 1, 2)]
    stream = []
    records = []
    for tx_index, (length, bank, decim) in enumerate(settings):
        window = make_iq_window(rng, 11, tx_index, length, bank, bank, decim, saturate_rate=0.02)
        window[0]["outputs"] = [(i, q, 0) for i, q, _ in window[0]["outputs"]]
        position = rng.randrange(len(window[1]["outputs"]))
        i, q, _ = window[1]["outputs"][position]
        window[1]["outputs"][position] = (i, q, 1)
        flush = []
        if tx_index == 1:
            flush = [as_record(line, LINES + k) for k, line in enumerate(make_window(rng, 10, 9, length, 0, 0)[2:])]
        if tx_index == 4:
            stored = make_iq_window(rng, 10, 9, length, 1, 1, 3, saturate_rate=0.05)[2:]
            flush = [as_record(line, LINES + k) for k, line in enumerate(stored)]
        part = paced_stream(window, flush)
        assert longest_run(part) >= (5 if decim == 0 else 4), "no run of tail tokens"
        stream += part + [None] * (40 * PERIOD)
        records += sorted(window + flush, key=lambda line: next(
            n for n, entry in enumerate(part) if entry is not None and entry[0] is line))
    assert any(crosses_last_beat(line) for line in records), "no IQ24 record ends past a beat"
    assert any(saturated(line) for line in records) and not all(saturated(line) for line in records)

    await env.drive_stream(stream)
    expected = [(line, expected_status(line), True) for line in records]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    assert env.events["line_drop_event"] == 0
    assert env.events["record_done"] == len(expected)


@cocotb.test()
async def iq_dense_tokens(dut):
    """A token in every cycle from six records of every kind, so that tokens
    of one record come back to back, the tail of an IQ record five in a row,
    interleaved with the other records."""
    rng = random.Random(simulation.seed() + 13)
    env = await start(dut, slots=32, shift=12, formats=(0, 1))
    env.ram.aw_channel.set_pause_generator(random_pauses(rng, 0.2))
    env.ram.w_channel.set_pause_generator(random_pauses(rng, 0.2))
    env.ram.b_channel.set_pause_generator(random_pauses(rng, 0.2))

    records = []
    for round_index in range(3):
        lines = [
            make_iq_window(rng, 12, round_index, 280, 0, 0, 3, saturate_rate=0.02)[0],
            make_iq_window(rng, 12, round_index, 280, 0, 0, 2, saturate_rate=0.02)[1],
            make_iq_window(rng, 12, round_index, 256, 1, 1, 0, saturate_rate=0.02)[2],
            make_window(rng, 12, round_index, 256, 0, 0, extremes=True)[3],
            as_record(make_iq_window(rng, 12, round_index, 256, 0, 0, 0, saturate_rate=0.02)[2], 4),
            as_record(make_window(rng, 12, round_index, 264, 1, 1, extremes=True)[3], 5),
        ]
        stream = dense_stream(rng, lines)
        assert None not in stream and longest_run(stream) >= 5
        order = sorted(lines, key=lambda line: next(n for n, entry in enumerate(stream) if entry[0] is line))
        records += order
        await env.drive_stream(stream)
        env.expected_producer = len(records) % env.slots
        await env.wait_idle()
    assert any(crosses_last_beat(line) for line in records)

    expected = [(line, expected_status(line), True) for line in records]
    env.check_record_done()
    check_published(env, expected, [n % env.slots for n in range(len(expected))])
    assert env.events["line_drop_event"] == 0
    assert env.events["record_done"] == len(expected)


@cocotb.test()
async def iq_overflow_drops(dut):
    """A write stall fills the regions of IQ records whose tokens come back
    to back. Those lines are dropped whole, the records that fit their
    regions are exact, and the next records of every region are exact."""
    rng = random.Random(simulation.seed() + 14)
    env = await start(dut, slots=32, shift=13, formats=(0, 1))
    env.ram.w_channel.set_pause_generator(itertools.chain(itertools.repeat(True, 4000), itertools.repeat(False)))

    # 192, 64 and 96 beats overflow the 42 of a region, 8 and 33 beats fit
    overflowing = [
        make_iq_window(rng, 13, 0, 512, 0, 0, 0, saturate_rate=0.01)[0],
        make_iq_window(rng, 13, 0, 512, 1, 1, 1, saturate_rate=0.01)[1],
        make_iq_window(rng, 13, 0, 512, 0, 0, 1, saturate_rate=0.01)[2],
        make_iq_window(rng, 13, 0, 512, 0, 0, 0)[3],
    ]
    fitting = [
        as_record(make_iq_window(rng, 13, 0, 256, 1, 1, 3, saturate_rate=0.05)[2], 4),
        as_record(make_window(rng, 13, 0, 264, 1, 1)[3], 5),
    ]
    assert saturated(overflowing[0]) or saturated(overflowing[1])

    # Record 0 runs alone, so its region fills while its next token follows
    # in the next cycle
    stream = [(overflowing[0], token) for token in record_tokens(overflowing[0])]
    stream += dense_stream(rng, overflowing[1:] + fitting)
    await env.drive_stream(stream)
    order = [overflowing[0]] + sorted(overflowing[1:] + fitting, key=lambda line: next(
        n for n, entry in enumerate(stream) if entry[0] is line))
    expected = [(line, expected_status(line, (1 << ST_DROPPED) if line in overflowing else 0),
                 line not in overflowing) for line in order]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    assert env.events["line_drop_event"] == len(overflowing)

    # The regions hold nothing of the dropped lines
    again = [make_iq_window(rng, 13, 1, 280, 0, 0, 3, saturate_rate=0.02)[number] for number in range(LINES)]
    again += [as_record(line, LINES + k) for k, line in enumerate(make_window(rng, 13, 1, 256, 1, 1)[2:])]
    stream = dense_stream(rng, again)
    await env.drive_stream(stream)
    order = sorted(again, key=lambda line: next(n for n, entry in enumerate(stream) if entry[0] is line))
    expected_again = [(line, expected_status(line), True) for line in order]
    env.expected_producer = len(expected) + len(expected_again)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected_again, list(range(len(expected), len(expected) + len(expected_again))))
    assert env.events["line_drop_event"] == len(overflowing)


@cocotb.test()
async def overflow_at_last_token(dut):
    """Under a write stall, RF16 records of 40 to 55 beats on record 0 are
    each followed in the next cycle by the open token of the next record 0.
    One of them overflows first on its last token, and the next record, whose
    open meets that overflow, keeps every sample."""
    rng = random.Random(simulation.seed() + 17)
    env = await start(dut, slots=64, shift=12, formats=(0, 1))
    expected = []
    dropped = []
    for beats in range(40, 56):
        first = make_window(rng, 16, beats, 8 * beats, 1, 1)[0]
        second = make_iq_window(rng, 16, beats, 256, 1, 1, 3, saturate_rate=0.05)[0]
        second_tokens = record_tokens(second)

        env.ram.w_channel.set_pause_generator(itertools.repeat(True))
        await env.drive_stream([(first, token) for token in record_tokens(first)] + [(second, second_tokens[0])])
        env.ram.w_channel.clear_pause_generator()
        env.ram.w_channel.pause = False
        await env.drive_stream([None] * 200 + [(second, token) for token in second_tokens[1:]])
        env.expected_producer = len(expected) + 2
        await env.wait_idle()

        # The first record is exact or dropped, the second always exact
        slot = len(expected)
        drop = env.read_slot(slot, 32) != header_bytes(first, slot, first["status"])
        dropped.append(drop)
        expected.append((first, first["status"] | ((1 << ST_DROPPED) if drop else 0), not drop))
        expected.append((second, expected_status(second), True))
        check_published(env, expected[-2:], [slot, slot + 1])

    assert dropped == sorted(dropped) and any(dropped) and not all(dropped), dropped
    assert env.events["line_drop_event"] == sum(dropped)
    env.check_record_done()


@cocotb.test()
async def iq_no_fit(dut):
    """NO_FIT is judged at the IQ size: 4 KB slots take 4,064 data bytes, so
    IQ24 at W = 1024 does not fit although its RF size would, IQ24 at
    W = 2048 and D = 4 fits although its RF size would not, and IQ16 at
    M = 1016 fits exactly where M = 1020 does not."""
    rng = random.Random(simulation.seed() + 15)
    env = await start(dut, slots=16, shift=12, formats=(0, 1))
    env.ram.w_channel.set_pause_generator(random_pauses(rng, 0.2))

    # (length, bank and format, decimation code, fits)
    settings = [(1024, 0, 0, False), (2048, 0, 2, True), (2032, 1, 1, True),
                (2040, 1, 1, False), (8192, 1, 3, False), (5416, 0, 3, True)]
    lines = []
    for record, (length, bank, decim, fit) in enumerate(settings):
        line = make_iq_window(rng, 14, 0, length, bank, bank, decim, saturate_rate=0.002)[record % LINES]
        if record >= LINES:
            line = as_record(line, record)
        assert fits(line, 12) == fit, f"record {record}: the model disagrees with the case"
        lines.append(line)
    assert 32 + 3 * lines[0]["length"] <= 4096 < 32 + 3 * lines[1]["length"], "RF sizes do not tell the cases apart"

    stream = dense_stream(rng, lines)
    await env.drive_stream(stream)
    order = sorted(lines, key=lambda line: next(n for n, entry in enumerate(stream) if entry[0] is line))
    expected = [(line, expected_status(line, 0 if fits(line, 12) else 1 << ST_NO_FIT), fits(line, 12))
                for line in order]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, list(range(len(expected))))
    for slot, (line, _, fit) in enumerate(expected):
        if not fit:
            assert env.read_slot(slot, 4096)[32:] == bytes(4064), f"slot {slot}: data written for NO_FIT"
    assert env.events["line_drop_event"] == sum(1 for _, _, fit in expected if not fit)


@cocotb.test()
async def iq_no_fit_64k(dut):
    """In 64 KB slots an IQ24 record of 4,092 beats fits and one of 4,095
    beats does not."""
    rng = random.Random(simulation.seed() + 16)
    env = await start(dut, slots=4, shift=16, formats=(0, 1))
    lines = [make_iq_window(rng, 15, 0, length, 0, 0, 0)[number]
             for number, length in enumerate((10920, 10912))]
    assert [len(record_data(line)) // 16 for line in lines] == [4095, 4092]
    assert [fits(line, 16) for line in lines] == [False, True]

    stream = [(line, token) for line in lines for token in record_tokens(line)]
    await env.drive_stream(stream)
    expected = [(lines[0], expected_status(lines[0], 1 << ST_NO_FIT), False),
                (lines[1], expected_status(lines[1]), True)]
    env.expected_producer = len(expected)
    await env.wait_idle()
    env.check_record_done()
    check_published(env, expected, [0, 1])
    assert env.read_slot(0, 1 << 16)[32:] == bytes((1 << 16) - 32), "data written for NO_FIT"
    assert env.events["line_drop_event"] == 1


# ============================================================================
# Runner
# ============================================================================

TESTS = ["records_exact", "ring_wrap_and_consumer", "ring_full_drops", "no_fit", "bus_errors",
         "overflow_drops", "reset_mid_traffic", "late_window_status", "stall_spans_window_reuse",
         "held_over_four_triggers", "format_fixed_at_first_sample", "geometry_change",
         "iq_records_exact", "iq_dense_tokens", "iq_overflow_drops", "overflow_at_last_token", "iq_no_fit",
         "iq_no_fit_64k", "high_ring_base"]


@pytest.fixture(scope="module")
def runner():
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "common" / "gmb_ram_1rw.sv",
        simulation.RTL / "common" / "gmb_clock_gate.sv",
        simulation.RTL / "common" / "gmb_skid_slice.sv",
        simulation.RTL / "common" / "gmb_sync_fifo.sv",
        simulation.RTL / "dma" / "gmb_dma_allocator.sv",
        simulation.RTL / "dma" / "gmb_dma_contexts.sv",
        simulation.RTL / "dma" / "gmb_dma_input.sv",
        simulation.RTL / "dma" / "gmb_dma_line_fifo.sv",
        simulation.RTL / "dma" / "gmb_dma_packer.sv",
        simulation.RTL / "dma" / "gmb_dma_planner.sv",
        simulation.RTL / "dma" / "gmb_dma_writer.sv",
        simulation.RTL / "dma" / "gmb_output_dma.sv",
        simulation.DV / "unit" / "tb_output_dma.sv",
    ] + simulation.read_file_list(simulation.RTL / "sim_models.f")
    return simulation.build(TOPLEVEL, sources, name="output_dma")


@pytest.mark.parametrize("testcase", TESTS)
def test_output_dma(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_output_dma", testcase=testcase)
