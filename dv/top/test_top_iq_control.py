# ============================================================================
# test_top_iq_control.py  IQ demodulation control cases on the small build
# ============================================================================

import struct

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import model
from tb import regs, top_build
from tb.env import Testbench, handshake
from tb.scenario import FRAME_TABLE_BASE, TopRun
from test_top import lanes_for, make_bank, run_transmits, sector_records, start
from test_top_overlap import FIRST_TRANSMIT, overlap_bank, overlap_frame, ring_order, run_frame
from test_top_power import HELD_PERIODS, HELD_SLICE, RELEASE_PERIODS, gated_record

BUILD = "gmb_bf64"
WINDOW = 512
LINE_RECORDS = 6
PERIOD = regs.CYCLES_PER_PERIOD

# Demodulation at 2.5 MHz, low-pass cut off at 2 MHz
PHASE_INC = 4096
CUTOFF = 0.1

# Earliest cycle after the tick of period n + READ_LAG in which the last
# token of sample n can have left the IQ demodulator: line 3 passes the last
# node of the small build in cycle 29 (Cascade pacing), leaves the corrector
# a cycle later at the earliest, is captured a cycle after that and reaches
# the output queue nine cycles after its capture. At D = 1 its four tail
# outputs follow one per cycle.
LAST_NODE_CYCLE = 22 + 7
EARLIEST_LEAVE = LAST_NODE_CYCLE + 1 + 1 + 9 + 1
TAIL_OUTPUTS = 4

# Header layout, byte 11 and bytes 28 to 31 reserved
HEADER_FORMAT = "<HHBBHhBBIIIII"
HEADER_FIELDS = ("frame", "tx_index", "line", "mode", "direction", "angle", "iq", "reserved_11",
                 "status", "samples", "length", "slot", "reserved_28")

SECOND_TABLE = FRAME_TABLE_BASE + 0x10000

# ============================================================================
# Helpers
# ============================================================================


def set_iq(bank, decim, format16=False, phase_inc=PHASE_INC, cutoff=CUTOFF):
    """IQ mode with a window-method low-pass of 8 D taps."""
    bank.iq_enable = True
    bank.decimation = decim
    bank.phase_inc = phase_inc
    bank.format16 = format16
    bank.iq_coeff = np.array(model.lowpass(decim, cutoff), dtype=np.int64)
    return bank


def set_rf(bank, format16=False):
    bank.iq_enable = False
    bank.decimation = 0
    bank.format16 = format16
    return bank


def iq_bank(window=WINDOW, decim=0, format16=False, **options):
    return set_iq(make_bank(64, window, **options), decim, format16)


def iq_overlap_bank(transmits, decim=0, format16=False, window=WINDOW):
    return set_iq(overlap_bank(transmits, window=window), decim, format16)


def slot_shift_any_format(bank):
    """Smallest slot that holds a record of the bank in any format."""
    need = regs.HEADER_BYTES + 6 * bank.window
    return max(12, (need - 1).bit_length())


def tick_cycle(tb, window, period):
    """Absolute cycle of the tick of ``period`` of a window."""
    return tb.timeline.origin + tb.timeline.tick_cycle(window.first_beat + period)


def check_header(tb, run, expected, where, status_mask=0xFFFFFFFF):
    """Header of one record against the model, every field. Returns False when unwritten."""
    address = run.ring.slot_address(expected.slot)
    if not tb.check(run.ring.header_written(expected.slot), f"{where}: header never written"):
        return False
    got = struct.unpack(HEADER_FORMAT, tb.memory.peek(address, regs.HEADER_BYTES))
    want = struct.unpack(HEADER_FORMAT, expected.header_bytes())
    for name, value, model_value in zip(HEADER_FIELDS, got, want):
        if name == "status":
            value &= status_mask
            model_value &= status_mask
        tb.check(value == model_value, f"{where}: header {name} {value}, model {model_value}")
    return True


def sample_words(raw, width):
    body = np.frombuffer(raw, dtype=np.uint8).reshape(-1, width).astype(np.int64)
    values = sum(body[:, b] << (8 * b) for b in range(width))
    return np.where(values >= 1 << (8 * width - 1), values - (1 << (8 * width)), values)


def check_data(tb, run, expected, where):
    """Sample bytes of one record, with the zero padding to the last whole beat."""
    address = run.ring.slot_address(expected.slot) + regs.HEADER_BYTES
    want = expected.data_bytes()
    got = tb.memory.peek(address, len(want))
    if got == want:
        return
    width = 2 if expected.format16 else 3
    used = expected.outputs * width * (2 if expected.iq else 1)
    words = sample_words(got[:used], width)
    model_words = sample_words(want[:used], width)
    wrong = np.nonzero(words != model_words)[0]
    if wrong.size:
        first = int(wrong[0])
        if expected.iq:
            label = f"output m={first // 2} {'IQ'[first % 2]}"
        else:
            label = f"sample n={first}"
        tb.check(False, f"{where}: {wrong.size} words differ, first {label} design {int(words[first])} "
                        f"model {int(model_words[first])}")
    tb.check(not any(got[used:]), f"{where}: bytes past the last sample are not zero")


def check_records(tb, run, windows=None, compare_data=True):
    """Every expected record of the windows, header and sample bytes, bit-exact."""
    windows = run.windows if windows is None else windows
    checked = 0
    for window in windows:
        for expected in window.records:
            where = f"tx {expected.tx_index} line {expected.line} slot {expected.slot}"
            if not check_header(tb, run, expected, where):
                continue
            if compare_data and expected.samples:
                check_data(tb, run, expected, where)
            tb.cover["C14 16-bit format" if expected.format16 else "C14 24-bit format"] += 1
            checked += 1
    return checked


async def finish_iq(tb, run, irq_expected=regs.IRQ_RECORD_DONE, extra=None, sticky=0, compare=True):
    """Records, counters, interrupt causes, sticky errors and an idle DMA."""
    if compare:
        checked = check_records(tb, run)
        tb.check(checked == sum(len(window.records) for window in run.windows), f"{checked} records compared")
    await run.check_counters(extra=extra)
    status = await tb.check_irq_level()
    tb.check(status & regs.IRQ_ALL == irq_expected, f"IRQ_STATUS 0x{status:x}, expected 0x{irq_expected:x}")
    value = await tb.read(regs.STICKY_ERR)
    tb.check(value == sticky, f"STICKY_ERR 0x{value:x}, expected 0x{sticky:x}")
    dut_status = await tb.read(regs.STATUS)
    tb.check(dut_status & regs.STATUS_DMA_IDLE, f"STATUS 0x{dut_status:x} shows the DMA busy at the end")


async def start_iq(dut, bank, records, ring_slots=32, seed=11):
    """Reset, configure with slots that fit IQ24 at D = 1, and enable."""
    tb = Testbench(dut, seed=seed)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, records, ring_slots=ring_slots, slot_shift=slot_shift_any_format(bank))
    await run.enable()
    return tb, run


async def publish(tb, run, window, extra=0):
    tb.timeline.set_watchdog(run.wait_budget(window) + extra + 4000, f"tx {window.tx_index}")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window) + extra)


async def wait_for(tb, cycle):
    """Sleep until absolute cycle ``cycle``."""
    if cycle > tb.timeline.cycle:
        await tb.cycles(cycle - tb.timeline.cycle)


class SlotWrites:
    """Cycles of the first and last data write and the first header write of each slot."""

    def __init__(self, tb, run):
        self.tb = tb
        self.run = run
        self.first_data = {}
        self.last_data = {}
        self.header = {}
        self.last_byte = {}
        tb.memory.write_listeners.append(self._on_write)

    def _on_write(self, address, length):
        ring = self.run.ring
        offset = address - ring.base
        if not 0 <= offset < ring.slots * ring.slot_bytes:
            return
        slot, within = divmod(offset, ring.slot_bytes)
        cycle = self.tb.timeline.cycle
        if within < regs.HEADER_BYTES:
            self.header.setdefault(slot, cycle)
        else:
            self.first_data.setdefault(slot, cycle)
            self.last_data[slot] = cycle
            self.last_byte[slot] = max(self.last_byte.get(slot, 0), within + length - 1)

    def written_through(self, slot, last_byte):
        """Cycle of the write that carried byte ``last_byte`` of the slot, or None."""
        if self.last_byte.get(slot, -1) >= last_byte:
            return self.last_data[slot]
        return None

    def most_open(self, slots):
        """Largest number of the slots whose data has started and whose header is unwritten."""
        edges = []
        for slot in slots:
            if slot in self.first_data and slot in self.header:
                edges += [(self.first_data[slot], 1), (self.header[slot], -1)]
        count = best = 0
        for _, step in sorted(edges, key=lambda edge: (edge[0], edge[1])):
            count += step
            best = max(best, count)
        return best


class PortLog:
    """Register-port handshakes, sampled in the middle of each cycle.

    A handshake seen in cycle c (timeline numbering) completes at the edge
    that ends c, so the access is accepted in c and performed in c + 1.
    """

    def __init__(self, tb):
        self.tb = tb
        self.aw = []
        self.w = []
        self.b = []
        self.ar = []
        self.r = []
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut = self.tb.dut

        while True:
            await FallingEdge(dut.clk)
            cycle = self.tb.timeline.cycle
            if handshake(dut.s_axil_awvalid, dut.s_axil_awready):
                self.aw.append((cycle, int(dut.s_axil_awaddr.value)))
            if handshake(dut.s_axil_wvalid, dut.s_axil_wready):
                self.w.append(cycle)
            if handshake(dut.s_axil_bvalid, dut.s_axil_bready):
                self.b.append((cycle, int(dut.s_axil_bresp.value)))
            if handshake(dut.s_axil_arvalid, dut.s_axil_arready):
                self.ar.append((cycle, int(dut.s_axil_araddr.value)))
            if handshake(dut.s_axil_rvalid, dut.s_axil_rready):
                self.r.append((cycle, int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)))

    def writes(self):
        """(accept cycle, address, bresp) of every answered write."""
        return [(max(aw[0], w), aw[1], b[1]) for aw, w, b in zip(self.aw, self.w, self.b)]

    def reads(self):
        """(accept cycle, address, rdata, rresp) of every answered read."""
        return [(ar[0], ar[1], r[1], r[2]) for ar, r in zip(self.ar, self.r)]


class OpenRecords:
    """Cycles in which the IQ demodulator's six records all become open in IQ mode."""

    def __init__(self, tb):
        self.tb = tb
        self._task = cocotb.start_soon(self._watch())

    async def _watch(self):
        unit = self.tb.dut.u_dut.u_top.u_iq_demod
        every = (1 << LINE_RECORDS) - 1
        previous = False
        while True:
            await RisingEdge(self.tb.dut.clk)
            await ReadOnly()
            all_iq = False
            if unit.open_r.value.is_resolvable and int(unit.open_r.value) == every:
                modes = [unit.settings_r[record].value for record in range(LINE_RECORDS)]
                all_iq = all(int(mode) >> (len(mode) - 1) & 1 for mode in modes)
            if all_iq and not previous:
                self.tb.cover["C26 six IQ records open at once"] += 1
            previous = all_iq


# ============================================================================
# 1 Six live records at D = 1
# ============================================================================


@cocotb.test()
async def iq_flush_six_records(dut):
    """A frame of three transmits of W = 512 in IQ24 at D = 1: an overlap
    transmit that stores lines 2 and 3, a no-overlap transmit that flushes
    them beside its own four lines, and the frame's last transmit in overlap
    mode. The flushed lines run from period 240 of the second window and its
    own lines from period 274, so six IQ records are open together and end
    within about 34 periods, with 5 tail outputs each. The ring holds, in slot
    order, lines 0 and 1 of the first transmit, its lines 2 and 3, the four
    lines of the second and the four of the third. Every record bit-exact,
    IQ_OPS as the model."""
    bank = iq_overlap_bank(3, decim=0)
    records = overlap_frame(3)
    records[1] = model.sector_record(FIRST_TRANSMIT // 2 + 1, overlap=False, tx_index=1, fnumber=16, shape=1)
    tb, run = await start_iq(dut, bank, records)
    writes = SlotWrites(tb, run)
    OpenRecords(tb)
    await run_frame(tb, run, bank, records, 110)

    order = ring_order(run)
    layout = [(r.tx_index, r.line) for r in order]
    want = [(0, 0), (0, 1), (0, 2), (0, 3), (1, 0), (1, 1), (1, 2), (1, 3), (2, 0), (2, 1), (2, 2), (2, 3)]
    tb.check(layout == want, f"model ring order {layout}")
    tb.check(all(r.iq and r.decim == 0 for r in order), "model: a record is not IQ at D = 1")
    second = [r.slot for r in run.windows[1].records]
    tb.check(len(second) == 6, f"model: second window writes {len(second)} records")
    for record in run.windows[1].records[:2]:
        tb.check(record.status & model.NO_PARTNER and record.samples == WINDOW,
                 f"model: flushed line {record.line} status 0x{record.status:x}, {record.samples} outputs")

    together = writes.most_open(second)
    ends = [writes.last_data.get(slot) for slot in second]
    dut._log.info("second window: %d records open together (first data write to header write), last data "
                  "writes in cycles %s, spread %s cycles", together, ends,
                  max(ends) - min(ends) if None not in ends else "unknown")
    tb.check(together == 6, f"setup: only {together} records of the second window were open together")
    await finish_iq(tb, run)
    tb.require_cover(["C26 six IQ records open at once"])
    tb.finish()


# ============================================================================
# 2 Stored RF lines across a swap to an IQ bank
# ============================================================================


@cocotb.test()
async def iq_kept_settings_after_rewrite(dut):
    """Review finding I4. Two overlap transmits of W = 512 in RF24 (TX_PER_FRAME
    3), the second storing its lines 2 and 3. A bank with IQ16 at D = 2 and a
    table of no-overlap records is committed during the second window, and the
    next trigger starts a frame, so the stored lines wait through the swap. Once
    the old bank is unlocked, the host rewrites it with IQ16 at D = 8, another
    phase increment and other coefficients, before period 240 of the new window
    at which the flush starts. The flushed lines go out as RF24 records of
    transmit 1 with NO_PARTNER (header iq byte 0, 512 samples), beside the four
    IQ16 lines of the new window, every record bit-exact. A rejected last
    transmit would flush the stored lines in its own skipped window, before
    any swap (iq_rejected_last_transmit), so this frame is cut short
    instead."""
    bank = set_rf(overlap_bank(3))
    records = overlap_frame(3)
    new_bank = iq_bank(decim=1, format16=True)
    new_bank.frame_table = SECOND_TABLE
    new_records = sector_records(1, fnumber=16)
    tb, run = await start_iq(dut, bank, records)
    run.load_frame_table(new_records, SECOND_TABLE)

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 120))
    await publish(tb, run, first)
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    second = run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 121), cycle=cycle)
    await tb.cycles(9 * 100)
    await run.write_shadow(new_bank)
    await run.commit()
    await publish(tb, run, second)

    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    third = run.transmit(0, True, new_records[0], lanes_for(run, new_bank, new_records[0], 122), cycle=cycle)
    await wait_for(tb, tb.timeline.origin + cycle + 2)
    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 2, f"BANK_GEN {generation} after the frame start")

    # Rewrite of the old bank
    await tb.wait_register(regs.STATUS, lambda value: not value & regs.STATUS_SHADOW_LOCKED, 600,
                           "shadow bank unlocked after the swap")
    rewritten = set_iq(bank.copy(), 3, format16=True, phase_inc=9000, cutoff=0.05)
    rewritten.iq_coeff[1:] = -rewritten.iq_coeff[1:]
    await run.write_shadow(rewritten)
    done = tb.timeline.cycle
    flush_start = tick_cycle(tb, third, regs.RECORD_DEADLINE)
    dut._log.info("old bank rewritten by cycle %d, %d cycles before period 240 of the flushing window",
                  done, flush_start - done)
    tb.check(done < flush_start, f"setup: rewrite ended in cycle {done}, after the flush start {flush_start}")
    for address in (regs.IQ_CTRL, regs.FORMAT, regs.IQ_PHASE_INC):
        value = await tb.read(address)
        want = dict(model.bank_register_writes(rewritten))[address]
        tb.check(value == want, f"rewritten shadow register 0x{address:04x} reads 0x{value:x}, written 0x{want:x}")
    await publish(tb, run, third)

    flushed = third.records[:2]
    tb.check([(r.tx_index, r.line, r.iq, r.format16) for r in flushed] == [(1, 2, False, False), (1, 3, False, False)],
             f"model: flushed records {[(r.tx_index, r.line, r.iq, r.format16) for r in flushed]}")
    tb.check(all(r.iq and r.format16 and r.decim == 1 for r in third.records[2:]), "model: new window not IQ16")
    for record in flushed:
        raw = tb.memory.peek(run.ring.slot_address(record.slot), regs.HEADER_BYTES)
        dut._log.info("flushed line %d: header iq byte 0x%02x, mode 0x%02x, %d samples", record.line, raw[10],
                      raw[5], struct.unpack_from("<I", raw, 16)[0])
    await finish_iq(tb, run)
    tb.finish()


@cocotb.test()
async def iq_rejected_last_transmit(dut):
    """Three overlap transmits of W = 512 in RF24 whose last record has
    F-number 0.25 (rule V3). A bank with IQ16 at D = 2 is committed during the
    second window, which stores its lines 2 and 3. The skipped third window
    flushes them with the commit still pending: two RF24 records of transmit
    1 with NO_PARTNER, bit-exact. The next frame start swaps in the IQ bank,
    the host rewrites the old bank with IQ on once it is unlocked, and the new
    window's four IQ16 records are bit-exact. CNT_REC_REJECT is 1."""
    bank = set_rf(overlap_bank(3))
    records = overlap_frame(3)
    records[2] = model.sector_record(FIRST_TRANSMIT + 2, overlap=True, tx_index=2, fnumber=4, shape=1)
    new_bank = iq_bank(decim=1, format16=True)
    new_bank.frame_table = SECOND_TABLE
    new_records = sector_records(1, fnumber=16)
    tb, run = await start_iq(dut, bank, records)
    run.load_frame_table(new_records, SECOND_TABLE)

    for t in range(3):
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, records[t], lanes_for(run, bank, records[t], 200 + t), cycle=cycle)
        if t == 1:
            await tb.cycles(9 * 100)
            await run.write_shadow(new_bank)
            await run.commit()
        await publish(tb, run, window)
    skipped = run.windows[2]
    flushed = [(r.tx_index, r.line, r.iq, r.format16) for r in skipped.records]
    tb.check(skipped.skip == "reject" and flushed == [(1, 2, False, False), (1, 3, False, False)],
             f"model: third window {skipped.skip}, flushed {flushed}")
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_COMMIT_PENDING, f"STATUS 0x{status:x}: commit no longer pending after the frame")

    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    last = run.transmit(0, True, new_records[0], lanes_for(run, new_bank, new_records[0], 203), cycle=cycle)
    await wait_for(tb, tb.timeline.origin + cycle + 2)
    await tb.wait_register(regs.STATUS, lambda value: not value & regs.STATUS_SHADOW_LOCKED, 600,
                           "shadow bank unlocked after the swap")
    rewritten = set_iq(bank.copy(), 3, format16=True, phase_inc=9000, cutoff=0.05)
    await run.write_shadow(rewritten)
    await publish(tb, run, last)
    tb.check(all(r.iq and r.format16 for r in last.records), "model: new window not IQ16")
    await finish_iq(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)
    tb.finish()


# ============================================================================
# 3 Stored IQ lines and bank generations
# ============================================================================


@cocotb.test()
async def iq_stored_generation(dut):
    """Overlap transmits of W = 512 in IQ16 at D = 2. Transmit 0 stores IQ lines
    and the no-overlap transmit 1 of the same bank generation flushes them as
    IQ records, bit-exact. Transmit 2 stores IQ lines, a bank with the same IQ
    settings and other gains is committed during it, and the next frame start
    changes the generation: both stored lines become records with DROPPED and
    NO_PARTNER, samples 0, length 512 and their own header fields, no data,
    CNT_LINE_DROP 2, LINE_DROP raised. The new window's four lines are
    bit-exact and IQ_OPS counts no operation for the dropped lines."""
    bank = iq_overlap_bank(4, decim=1, format16=True)
    records = overlap_frame(4)
    records[1] = model.sector_record(FIRST_TRANSMIT // 2 + 1, overlap=False, tx_index=1, fnumber=16, shape=1)
    new_bank = bank.copy()
    new_bank.tx_per_frame = 1
    new_bank.gain[:, :] = 15000
    tb, run = await start_iq(dut, bank, records)

    for t in range(3):
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, records[t], lanes_for(run, bank, records[t], 130 + t), cycle=cycle)
        if t == 2:
            await tb.cycles(9 * 100)
            await run.write_shadow(new_bank)
            await run.commit()
        await publish(tb, run, window)
    ops_before = await run.read_iq_ops()
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    last = run.transmit(0, True, records[0], lanes_for(run, new_bank, records[0], 133), cycle=cycle)
    await publish(tb, run, last)
    ops_after = await run.read_iq_ops()

    same = run.windows[1].records[:2]
    tb.check([(r.tx_index, r.line, r.iq, r.samples) for r in same] == [(0, 2, True, 256), (0, 3, True, 256)],
             f"model: same-generation flush {[(r.tx_index, r.line, r.iq, r.samples) for r in same]}")
    dropped = last.records[:2]
    tb.check([(r.tx_index, r.line, r.samples, r.length) for r in dropped] == [(2, 2, 0, 512), (2, 3, 0, 512)]
             and all(r.status & model.DROPPED and r.status & model.NO_PARTNER for r in dropped),
             f"model: cross-generation flush {[(r.tx_index, r.line, r.samples, hex(r.status)) for r in dropped]}")
    tb.check(run.block.counters["line_drop"] == 2, f"model: {run.block.counters['line_drop']} line drops")
    own_ops = sum(r.ops for r in last.records)
    dut._log.info("IQ_OPS grew by %d over the window with the dropped lines, its own four lines %d",
                  ops_after - ops_before, own_ops)
    tb.check(ops_after - ops_before == own_ops, f"IQ_OPS grew by {ops_after - ops_before}, model {own_ops}")
    await finish_iq(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_LINE_DROP)
    tb.finish()


# ============================================================================
# 4 Bank lock after a swap
# ============================================================================


async def bank_lock_case(dut, old, new, label):
    """Old bank in RF24 (or IQ24 at D = 1), new bank the other way, W = 512.

    The new bank is committed during the old bank's window and the frame-start
    trigger comes in the tick cycle of period W + 272, so the old window's tail
    is still in the cascade at the swap. From 60 cycles before the swap the
    host polls STATUS and writes the shadow bank back to back. No access
    performed up to cycle 41 after the tick of period W + 271 (45 with the
    old bank at D = 1), the earliest in which the old window's last token
    can have left the IQ demodulator, may find the bank unlocked. Every
    access performed from two cycles after the write burst that carries the
    old window's last record's last data beat must find it unlocked. The outcome steps once from locked to unlocked.
    The writes change coefficients of the old bank, so an early release would
    also change the old window's outputs. Both windows bit-exact."""
    records = sector_records(1, fnumber=12)
    tb, run = await start_iq(dut, old, records)
    writes = SlotWrites(tb, run)

    first = run.transmit(0, True, records[0], lanes_for(run, old, records[0], 140))
    tb.timeline.set_watchdog(3 * run.wait_budget(first) + 8000, "two windows")
    await tb.cycles(9 * 60)
    await run.write_shadow(new)
    await run.commit()
    swap = run.window_end_cycle(first)
    second = run.transmit(0, True, records[0], lanes_for(run, new, records[0], 141), cycle=swap)
    swap += tb.timeline.origin
    tail_tick = tick_cycle(tb, first, WINDOW + model.READ_LAG - 1)
    earliest = tail_tick + EARLIEST_LEAVE + (TAIL_OUTPUTS if old.iq_enable and old.decimation == 0 else 0)

    last_record = max(first.records, key=lambda record: record.slot)
    last_byte = regs.HEADER_BYTES + last_record.data_length() - 1
    taps = 8
    hammered = []
    for k in range(64):
        index = 1 + k % (taps - 1)
        hammered.append((regs.IQ_COEFF + 4 * index, (int(-old.iq_coeff[index]) or k + 1) & 0x3FFFF))

    await wait_for(tb, swap - 60)
    log = PortLog(tb)
    done = False

    async def hammer():
        index = 0
        while not done:
            address, value = hammered[index % len(hammered)]
            await tb.write(address, value, expect=None)
            index += 1

    async def poll():
        while not done:
            await tb.read(regs.STATUS, expect=None)

    tasks = [cocotb.start_soon(hammer()), cocotb.start_soon(poll())]
    release_by = None
    while tb.timeline.cycle < swap + 4000:
        through = writes.written_through(last_record.slot, last_byte)
        if through is not None:
            release_by = through + 2
            break
        await tb.cycles(4)
    await wait_for(tb, (release_by or tb.timeline.cycle) + 60)
    done = True
    for task in tasks:
        await task
    log.stop()

    accesses = [(a + 1, "write", resp == 2) for a, _, resp in log.writes()]
    accesses += [(a + 1, "read", bool(data & regs.STATUS_SHADOW_LOCKED)) for a, _, data, _ in log.reads()]
    accesses.sort()
    locked = [performed for performed, _, state in accesses if state]
    unlocked = [performed for performed, _, state in accesses if not state]
    tb.check(release_by is not None, "the old window's last data beat was never written")
    tb.check(any(swap < p <= earliest for p in locked),
             f"setup: no access performed between the swap ({swap}) and cycle {earliest}")
    tb.check(bool(unlocked), "the shadow bank never unlocked")
    if locked and unlocked:
        tb.check(max(locked) < min(unlocked),
                 f"lock outcome not one step: locked until {max(locked)}, unlocked from {min(unlocked)}")
        tb.check(min(unlocked) > earliest,
                 f"access performed in cycle {min(unlocked)} found the bank unlocked, earliest release {earliest}")
        if release_by is not None:
            late = [p for p in locked if p >= release_by]
            tb.check(not late, f"{len(late)} accesses performed from cycle {release_by} still locked, "
                               f"last in {late[-1] if late else None}")
        dut._log.info("%s: swap in cycle %d, tick of period W + 271 in %d, last locked access performed in %d "
                      "(+%d), first unlocked in %d (+%d), last data beat of the old window by %s, %d accesses "
                      "(%d locked)", label, swap, tail_tick, max(locked), max(locked) - tail_tick,
                      min(unlocked), min(unlocked) - tail_tick,
                      None if release_by is None else release_by - 2, len(accesses), len(locked))

    await publish(tb, run, second)
    await finish_iq(tb, run)
    tb.finish()


@cocotb.test()
async def iq_bank_lock_rf_to_iq(dut):
    """Review finding I5: bank_lock_case with the old bank in RF24 and the new
    bank in IQ24 at D = 1."""
    old = set_rf(make_bank(64, WINDOW))
    new = iq_bank(decim=0)
    new.gain[:, :] = 14000
    await bank_lock_case(dut, old, new, "RF to IQ")


@cocotb.test()
async def iq_bank_lock_iq_to_rf(dut):
    """bank_lock_case with the old bank in IQ24 at D = 1, whose last token emits
    five outputs, and the new bank in RF24."""
    old = iq_bank(decim=0)
    new = set_rf(make_bank(64, WINDOW))
    new.gain[:, :] = 14000
    await bank_lock_case(dut, old, new, "IQ to RF")


# ============================================================================
# 5 Line FIFO overflow
# ============================================================================


@cocotb.test()
async def iq_fifo_overflow(dut):
    """IQ24 at D = 1, W = 512, which doubles the bytes per sample over RF24. The
    memory holds awready and wready low from the trigger until 4,000 cycles
    after the first output sample: every line is dropped whole (DROPPED,
    samples 0), CNT_LINE_DROP counts four, LINE_DROP is raised,
    IQ_OPS still counts the demodulated lines, and the next transmit is
    bit-exact."""
    bank = iq_bank(decim=0, tx_per_frame=2, pitch=128)
    records = sector_records(2, fnumber=12)
    tb, run = await start_iq(dut, bank, records)

    stall = 9 * (model.READ_LAG + 8) + 4000
    tb.memory.stall_writes(stall)
    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 150))
    await publish(tb, run, first, extra=stall)
    tb.memory.clear_stalls()
    for expected in first.records:
        expected.status |= model.DROPPED
        run.block.counters["line_drop"] += 1
        got = struct.unpack(HEADER_FORMAT, tb.memory.peek(run.ring.slot_address(expected.slot), regs.HEADER_BYTES))
        dut._log.info("stalled line %d: status 0x%x, samples %d, length %d", expected.line, got[8], got[9], got[10])

    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    second = run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 151), cycle=cycle)
    await publish(tb, run, second)
    await finish_iq(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_LINE_DROP)
    tb.finish()


# ============================================================================
# 6 Reset in mid-line
# ============================================================================


@cocotb.test()
async def iq_reset_mid_line(dut):
    """Reset asserted at period 530 of an IQ24 window of W = 512 at D = 1, while
    its lines are halfway through the demodulator. In the first cycle after
    reset a write of IQ_PHASE_INC, a read of IQ_OPS_LO and a trigger are
    presented: the write is answered OKAY and reads back, IQ_OPS_LO reads 0,
    the trigger is ignored, and the IQ registers read their reset values. A
    new IQ window after reconfiguration is bit-exact from output 0, with
    IQ_OPS counting that window alone."""
    bank = iq_bank(decim=0, pitch=128)
    records = sector_records(1, fnumber=12)
    tb, run = await start_iq(dut, bank, records)

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 160))
    tb.timeline.set_watchdog(3 * run.wait_budget(first) + 8000, "reset case")
    await wait_for(tb, tick_cycle(tb, first, model.READ_LAG + WINDOW // 2 + 2))
    ops = await run.read_iq_ops()
    dut._log.info("IQ_OPS %d before the reset, model %d for the whole window", ops, run.block.counters["iq_ops"])
    tb.check(0 < ops < run.block.counters["iq_ops"], f"setup: IQ_OPS {ops} is not mid-window")

    tb.cover["C13 reset in mid-window"] += 1
    dut.rst_n.value = 0
    await tb.cycles(10)
    await tb.first_cycle_access(regs.IQ_PHASE_INC, 0x1234, regs.IQ_OPS_LO, 0, tx_index=0)

    resets = {
        regs.IQ_PHASE_INC: 0x1234, regs.IQ_CTRL: 0, regs.IQ_COEFF + 4 * 5: 0, regs.IQ_OPS_LO: 0,
        regs.IQ_OPS_HI: 0, regs.CNT_IQ_SAT: 0, regs.CNT_TRANSMITS: 0, regs.CNT_RECORDS: 0, regs.BANK_GEN: 0,
        regs.RING_PRODUCER: 0,
    }
    for address, want in resets.items():
        value = await tb.read(address)
        tb.check(value == want, f"register 0x{address:04x} reads 0x{value:x} after reset, expected 0x{want:x}")

    run = TopRun(tb)
    run.load_frame_table(records, bank.frame_table)
    await run.write_shadow(bank)
    await run.commit()
    await run.setup_ring(32, slot_shift_any_format(bank))
    await run.setup_interrupts()
    await run.enable()
    await run_transmits(tb, run, bank, records, 1, seed=161)
    await finish_iq(tb, run)
    tb.finish()


# ============================================================================
# 7 Window status in IQ records
# ============================================================================


@cocotb.test()
async def iq_missing_sample(dut):
    """Two overlap transmits of W = 512 in IQ24 at D = 2 (TX_PER_FRAME 2). Stream
    1 misses the beat of sample 300 of the first window and stream 2 carries
    an extra beat at sample 200. Every IQ record of the first window carries
    MISSING_SAMPLE, and so do the combined lines 0 and 1 of the second, which
    take the status kept with the stored lines, while its lines 2 and 3 do
    not. CNT_MISSING[1] and CNT_EXTRA[2] are 1, STREAM_ERROR is raised, and
    every record is bit-exact."""
    bank = iq_overlap_bank(2, decim=1)
    records = overlap_frame(2)
    tb, run = await start_iq(dut, bank, records)
    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 170),
                         missing=[(1, 300)], extra=[(2, 200)])
    await publish(tb, run, first)
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    second = run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 171), cycle=cycle)
    await publish(tb, run, second)

    for window in run.windows:
        for record in window.records:
            want = window is first or record.line < 2
            tb.check(bool(record.status & model.MISSING_SAMPLE) == want and record.iq,
                     f"model: tx {record.tx_index} line {record.line} status 0x{record.status:x}")
    tb.check(second.partner, "model: the second transmit found no partner")
    extra = {regs.extra_address(s): int(s == 2) for s in range(4)}
    await finish_iq(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_STREAM_ERROR, extra=extra)
    tb.finish()


@cocotb.test()
async def iq_window_fault(dut):
    """The handover stop of slice 3 is held at its cascade node from the slots
    of sample W - 13 to four periods after the last sample's slots, in an IQ16
    window of W = 512 at D = 4. Its samples are then not specified, but every
    IQ record is written with the model's header and WINDOW_FAULT added to its
    status, IQ_OPS counts every token of the window (8 W - 16 D per record),
    STICKY_ERR holds the window fault alone, FAULT is raised, and the next
    IQ window is bit-exact with ISSUED growing by the model's count."""
    bank = iq_bank(decim=2, format16=True, tx_per_frame=2, pitch=64)
    records = [gated_record(0, 16), gated_record(1, 24, degrees=-15)]
    tb, run = await start_iq(dut, bank, records)
    timeline = tb.timeline

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 180))
    tick0 = timeline.tick_cycle(first.first_beat)

    def slot_cycle(sample, channel):
        return tick0 + PERIOD * (sample + model.READ_LAG) + channel

    def hold(mask):
        dut.hold_handover_stop.value = mask

    hold_start = slot_cycle(WINDOW - 1 - HELD_PERIODS, 0)
    hold_end = slot_cycle(WINDOW - 1, 7) + PERIOD * RELEASE_PERIODS
    timeline.actions[hold_start] = lambda: hold(1 << HELD_SLICE)
    timeline.actions[hold_end] = lambda: hold(0)
    await publish(tb, run, first)
    issued_first = await tb.read_issued()

    cycle = run.trigger_cycle(timeline.stream_cycle() + 64)
    second = run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 181), cycle=cycle)
    await publish(tb, run, second)

    faults = await tb.read(regs.CNT_WIN_FAULT)
    dut._log.info("CNT_WIN_FAULT %d after the held stop", faults)
    tb.check(faults > 0, "no window fault counted")
    for expected in first.records:
        expected.status |= model.WINDOW_FAULT
        where = f"tx 0 line {expected.line} slot {expected.slot}"
        check_header(tb, run, expected, where, status_mask=~model.SATURATED)
    tb.check(all(r.ops == 8 * WINDOW - 16 * 4 for r in first.records), "model: operation count per record")
    checked = check_records(tb, run, windows=[second])
    tb.check(checked == len(second.records), f"{checked} records of tx 1 compared")
    issued = await tb.read_issued()
    tb.check(issued - issued_first == second.issued,
             f"ISSUED grew by {issued - issued_first} over tx 1, model {second.issued}")
    run.block.counters["issued"] = issued
    await finish_iq(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_FAULT,
                    extra={regs.CNT_WIN_FAULT: faults}, sticky=regs.STICKY_WINDOW_FAULT, compare=False)
    tb.finish()


# ============================================================================
# 8 Mode and decimation changes at a frame start
# ============================================================================


@cocotb.test()
async def iq_mode_switch_in_tail(dut):
    """Four windows of W = 512, each its own frame, each trigger in the tick
    cycle of period W + 272 of the window before, while that window's tail is
    still in the cascade, the corrector and the demodulator. The banks are
    RF24, IQ24 at D = 1, IQ16 at D = 4 with another phase increment and RF16,
    each committed during the window before it, so the frame starts switch RF
    to IQ, change D and the format, and switch IQ to RF. Every record bit-exact
    with the settings of its own window, BANK_GEN 4, IQ_OPS as the model."""
    first_bank = set_rf(make_bank(64, WINDOW, tx_per_frame=1, pitch=128))
    banks = [
        first_bank,
        set_iq(first_bank.copy(), 0),
        set_iq(first_bank.copy(), 2, format16=True, phase_inc=5000),
        set_rf(first_bank.copy(), format16=True),
    ]
    records = sector_records(1, fnumber=12)
    tb, run = await start_iq(dut, first_bank, records)

    cycle = None
    for index, bank in enumerate(banks):
        window = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 190 + index), cycle=cycle)
        tb.timeline.set_watchdog(2 * run.wait_budget(window) + 4000, f"window {index}")
        if index + 1 < len(banks):
            await wait_for(tb, tick_cycle(tb, window, 60))
            await run.write_shadow(banks[index + 1])
            await run.commit()
            cycle = run.window_end_cycle(window)
    await publish(tb, run, run.windows[-1])

    settings = [(w.bank.iq_enable, w.bank.decimation, w.bank.format16) for w in run.windows]
    want = [(b.iq_enable, b.decimation, b.format16) for b in banks]
    for window in run.windows:
        dut._log.info("window %d: trigger in stream cycle %d, IQ %s, D %d, 16-bit %s, records in slots %s",
                      window.number, window.trigger_cycle, window.bank.iq_enable, 1 << window.bank.decimation,
                      window.bank.format16, [r.slot for r in window.records])
    tb.check(settings == want, f"model windows took {settings}")
    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 4, f"BANK_GEN {generation}, four swaps")
    tb.cover["C11 trigger in the cycle recording ends"] += 1
    await finish_iq(tb, run)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_iq_flush_six": ["iq_flush_six_records"],
    "test_iq_kept_settings": ["iq_kept_settings_after_rewrite", "iq_rejected_last_transmit"],
    "test_iq_stored_generation": ["iq_stored_generation"],
    "test_iq_bank_lock": ["iq_bank_lock_rf_to_iq", "iq_bank_lock_iq_to_rf"],
    "test_iq_fifo_overflow": ["iq_fifo_overflow"],
    "test_iq_reset": ["iq_reset_mid_line"],
    "test_iq_line_status": ["iq_missing_sample", "iq_window_fault"],
    "test_iq_mode_switch": ["iq_mode_switch_in_tail"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
