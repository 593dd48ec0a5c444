# ============================================================================
# test_top_stress.py  Cascade chain at its derived worst case
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import model
from tb import regs, top_build
from tb.stop_monitor import StopMonitor, read_bits, signal_width
from test_top import dut_is_large, lanes_for, make_bank, start

WINDOW = 256
TX_PER_FRAME = 63
RING_SLOTS = 64
OPEN_RECORDS = 8
SPAN = regs.CYCLES_PER_PERIOD * (WINDOW + model.READ_LAG)

# Longest held stop per node, derived from Cascade pacing and Internal
# interfaces of the design specification. At the head pace no node waits
# for a partial and the corrector's input FIFO never fills, so the chain is
# never stopped and no stop reaches the line engines, which feed the read
# scheduler. The handover is not free of stop: the partials of sample n + 2
# are offered in cycle 32 after the tick of period n + 272, while node k
# keeps sample n in its two-sample queue until the token of line 3 passes in
# cycle 22 + k, so the handover of slice k waits up to k - 9 cycles. The
# delay interface is held by the read scheduler's own slot schedule and is
# measured without a bound.
def stop_bounds(slices):
    return {"chain": 0, "handover": [max(0, k - 9) for k in range(slices)], "engine": 0, "delay": None}


# Stream and sample of one missing beat, by window
NO_OVERLAP_MISSING = {0: [(1, 100)], 3: [(3, 200)], 5: [(0, 50)]}
OVERLAP_MISSING = {0: [(2, 120)]}

# ============================================================================
# Helpers
# ============================================================================


def dead_slice(large):
    """A slice next to the centre, so its neighbours still wake."""
    return 10 if large else 3


def stress_bank(large, pitch, overlap=False):
    """Bank of W = 256 with one dead slice, no transmit the frame's last."""
    channels = 128 if large else 64
    bank = make_bank(channels, WINDOW, tx_per_frame=TX_PER_FRAME, pitch=pitch)
    first = 8 * dead_slice(large)
    bank.dead[first:first + 8] = True
    if overlap:
        bank.depth_weight[:] = np.round(np.linspace(32768, 8192, model.build.TABLE_POINTS)).astype(np.int64)
    return bank


def frame_table(records):
    """Frame table with record t at index t, valid fillers between the used indices."""
    table = []
    used = {record.tx_index: record for record in records}
    for index in range(max(used) + 3):
        table.append(used.get(index) or model.sector_record(model.nearest_transmit(0), tx_index=index,
                                                            fnumber=16, shape=1))
    return table


def response_stall(tb, first, last):
    """Hold bvalid low from stream cycle first to stream cycle last."""
    channel = tb.memory.write_if.b_channel

    def hold():
        def pattern():
            while True:
                yield True
        channel.set_pause_generator(pattern())

    def release():
        channel.clear_pause_generator()
        channel.pause = False

    tb.timeline.actions[first] = hold
    tb.timeline.actions[last] = release


class HeaderLog:
    """Stream cycle of every header write into the ring, by slot."""

    def __init__(self, tb, run):
        self.tb = tb
        self.run = run
        self.headers = {}
        self.slots_written = set()
        tb.memory.write_listeners.append(self._on_write)

    def _on_write(self, address, length):
        ring = self.run.ring
        offset = address - ring.base
        if 0 <= offset < ring.slots * ring.slot_bytes:
            slot, within = divmod(offset, ring.slot_bytes)
            self.slots_written.add(slot)
            if within < regs.HEADER_BYTES:
                self.headers[slot] = self.tb.timeline.stream_cycle()


def wake_cover(tb, run):
    for window in run.windows:
        wake = model.wake_schedule(window.record, window.bank, run.build, skip=window.skipped)
        if any(3 * WINDOW // 4 <= sample < WINDOW for sample in wake):
            tb.cover["C19 slice woken in the last quarter of a window"] += 1
        if all(sample == model.NEVER_WAKE for sample in wake):
            tb.dut._log.info("tx %d: no slice owns the window", window.tx_index)


def back_to_back(tb, run, bank, records, missing, seed):
    """Every record in turn, each trigger in the first cycle that accepts it."""
    previous = None
    for t, record in enumerate(records):
        cycle = run.trigger_cycle() if previous is None else run.window_end_cycle(previous)
        previous = run.transmit(record.tx_index, t == 0, record, lanes_for(run, bank, record, seed + t),
                                cycle=cycle, missing=missing.get(t, ()))
        tb.check(previous.skip is None, f"model skipped tx {record.tx_index}: {previous.skip} "
                                        f"{previous.failed_rules}")
    return run.windows


async def wait_idle(tb, run, stall):
    last = run.windows[-1]
    budget = run.window_end_cycle(last) - tb.timeline.stream_cycle() + stall + 20000
    tb.timeline.set_watchdog(budget, "stressed windows")
    await run.wait_recorded(last)
    await tb.wait_register(regs.STATUS, lambda value: value & regs.STATUS_IDLE, stall + 20000, "STATUS.IDLE")


def predict_slots(run, stall_first, stall_last):
    """Whether each line of the model takes a ring slot.

    A line that starts while eight records are open is dropped whole. No
    record completes while the write responses are held, and the stimulus
    leaves thousands of cycles between the last data write of a record and
    the start of a stall, and between the end of a stall and the next line,
    so that every record is complete at both. A stored line starts when the
    window that flushes it passes its record deadline, a window's own line
    at its first output sample.
    """
    timeline = run.tb.timeline
    takes = {}
    open_records = 0
    for window in run.windows:
        for record in sorted(window.records, key=lambda r: r.slot):
            flushed = record.tx_index != window.tx_index
            period = regs.RECORD_DEADLINE if flushed else model.READ_LAG
            start = timeline.tick_cycle(window.first_beat + period)
            take = True
            if stall_first <= start < stall_last:
                take = open_records < OPEN_RECORDS
                open_records += int(take)
            elif start >= stall_last:
                open_records = 0
            takes[id(record)] = take
    return takes


def check_ring(tb, run, log, intact, takes):
    """Every line of the model is in the ring bit-exact, dropped with DROPPED and no
    samples, or dropped whole and written nowhere, with the ring slots taken in
    the model's order. Lines of the windows in ``intact`` are never dropped, and
    a line takes a slot exactly when ``takes`` says so. Returns the lines
    dropped whole, those flagged DROPPED and the count of placed lines."""
    expected = [record for window in run.windows for record in sorted(window.records, key=lambda r: r.slot)]
    owner = {id(record): index for index, window in enumerate(run.windows) for record in window.records}
    written = [slot for slot in range(RING_SLOTS) if run.ring.header_written(slot)]
    placed = len(written)
    tb.check(written == list(range(placed)), f"ring headers written in slots {written}")

    slot = 0
    whole = []
    flagged = []
    for record in expected:
        where = f"tx {record.tx_index} line {record.line}"
        got = run.ring.read_slot(slot) if slot < placed else None
        if got is None or (got.tx_index, got.line) != (record.tx_index, record.line):
            whole.append(record)
            record.slot = None
            tb.check(owner[id(record)] not in intact, f"{where}: dropped whole in a window without a stall")
            tb.check(not takes[id(record)], f"{where}: dropped whole while fewer than eight records were open")
            continue
        tb.check(takes[id(record)], f"{where}: took a slot while eight records were open")
        record.slot = slot
        slot += 1
        want_status = record.status
        if got.status & regs.ST_DROPPED and not record.status & model.DROPPED:
            flagged.append(record)
            tb.check(owner[id(record)] not in intact, f"{where}: DROPPED in a window without a stall")
            want_status |= model.DROPPED
        samples = 0 if want_status & (model.DROPPED | model.NO_FIT) else record.length
        fields = {
            "frame": (got.frame, record.frame & 0xFFFF),
            "direction": (got.direction, record.direction & 0xFFFF),
            "mode": (got.mode, int(record.overlap) | int(record.format16) << 1),
            "angle": (got.angle, record.angle),
            "status": (got.status, want_status),
            "samples": (got.samples, samples),
            "length": (got.length, record.length),
            "slot": (got.slot_field, record.slot),
        }
        for name, (value, want) in fields.items():
            tb.check(value == want, f"{where} slot {record.slot}: header {name} {value}, model {want}")
        if samples:
            data = got.data
            want = record.sample_words()
            wrong = np.nonzero(data != want)[0] if data.shape == want.shape else [0]
            tb.check(len(wrong) == 0, f"{where}: {len(wrong)} samples differ from the model")
            tb.check(got.tail_zero, f"{where}: bytes past the last sample are not zero")
    tb.check(slot == placed, f"{placed - slot} ring slots hold no line of the model")
    stray = sorted(s for s in log.slots_written if s >= placed)
    tb.check(not stray, f"slots {stray} written past the last placed record")
    tb.dut._log.info("%d lines placed, DROPPED %s, dropped whole %s", placed,
                     [(r.tx_index, r.line) for r in flagged], [(r.tx_index, r.line) for r in whole])
    return whole, flagged, placed


async def check_finish(tb, run, whole, flagged, placed):
    """Counters against the model with the drops found, interrupt causes, sticky errors."""
    counters = run.block.counters
    tb.check(counters["win_fault"] == 0, f"model counts {counters['win_fault']} window faults")
    counters["line_drop"] += len(whole) + len(flagged)
    counters["records"] = placed
    await run.check_counters()
    faults = await tb.read(regs.CNT_WIN_FAULT)
    tb.check(faults == 0, f"CNT_WIN_FAULT {faults}")
    producer = await tb.read(regs.RING_PRODUCER) & 0xFFFF
    tb.check(producer == placed, f"RING_PRODUCER {producer}, {placed} records placed")

    expected = regs.IRQ_RECORD_DONE | regs.IRQ_STREAM_ERROR
    if whole or flagged:
        expected |= regs.IRQ_LINE_DROP
    status = await tb.check_irq_level()
    tb.check(status == expected, f"IRQ_STATUS 0x{status:x}, expected 0x{expected:x}")
    sticky = await tb.read(regs.STICKY_ERR)
    tb.check(sticky == 0, f"STICKY_ERR 0x{sticky:x}")


def locate(run, cycle):
    """Window, period and slot of a testbench cycle, in the newest window triggered by then."""
    timeline = run.tb.timeline
    stream = cycle - timeline.origin
    window = max((w for w in run.windows if w.trigger_cycle <= stream), key=lambda w: w.trigger_cycle,
                 default=run.windows[0])
    period, slot = divmod(stream - timeline.tick_cycle(window.first_beat), regs.CYCLES_PER_PERIOD)
    return f"tx {window.tx_index} period {period} slot {slot}"


async def snapshot(tb, run, window, sample, cycles=27):
    """Log the chain valids and the handover valids and stops, node 0 first, in every
    cycle from the one before the tick of period sample + 272 of the window, with
    the block's slot."""
    try:
        top = tb.dut.u_dut.u_top
        handles = {"chain_valid": top.chain_valid, "handover_valid": top.handover_valid,
                   "handover_stop": top.handover_stop}
        slot = top.slot
    except AttributeError as error:
        tb.check(False, f"snapshot signals not found ({error})")
        return
    start = tb.timeline.tick_cycle(window.first_beat + sample + model.READ_LAG) - 1
    while tb.timeline.stream_cycle() < start:
        await RisingEdge(tb.dut.clk)
    for _ in range(cycles):
        await RisingEdge(tb.dut.clk)
        fields = []
        for name, handle in handles.items():
            bits = read_bits(handle, signal_width(handle))
            fields.append(f"{name} {''.join('x' if bit is None else str(bit) for bit in bits)}")
        tb.dut._log.info("tx %d sample %d slot %d: %s", window.tx_index, sample, int(slot.value), ", ".join(fields))


def report_stops(tb, run, monitor, label):
    if monitor is None:
        return
    thresholds = [19 - k for k in range(run.build.slices)]
    tb.dut._log.info("%s: a corrector hold of D cycles stops the line engines of slice k only at D >= %s",
                     label, thresholds)
    bounds = stop_bounds(run.build.slices)
    monitor.report(label, bounds)
    for name, runs in monitor.runs.items():
        for index, kept in enumerate(runs.kept):
            if kept and bounds[name] is not None:
                places = ", ".join(f"{length} cycles from {locate(run, start)}" for start, length in kept)
                tb.dut._log.info("%s: first held %s stops at index %d: %s", label, name, index, places)
    monitor.stop()
    tb.cover["C19 cascade stop measured on every node"] += 1


def held_across_reuse(tb, run, log):
    """Records whose header was written after the trigger that reused their window identifier."""
    count = 0
    for index, window in enumerate(run.windows[:-4]):
        reuse = run.windows[index + 4].trigger_cycle
        for record in window.records:
            if record.slot is not None and log.headers.get(record.slot, -1) > reuse:
                count += 1
    if count:
        tb.cover["C19 header held across the reuse of its window identifier"] += count
    return count


# ============================================================================
# 1 No-overlap windows under a long response stall
# ============================================================================


# PITCH by build, so that the outermost live slices wake last
NO_OVERLAP_PITCH = {False: 128, True: 64}
NO_OVERLAP_ANGLES = (10, -20, 30, -5, 40, -35, 0)
NO_OVERLAP_FNUMBERS = (8, 14, 8, 28, 8, 14, 8)


@cocotb.test()
async def no_overlap_long_stall(dut):
    """Seven no-overlap windows of W = 256 (the shortest), each trigger in the
    tick cycle of period W + 272 of the one before, PITCH 128 on the small
    build and 64 on the large one, one slice with every channel dead and
    F-numbers that wake the outer slices at samples up to 223. The memory
    holds every write response from the first trigger to 300 cycles after
    the last, a stall over six windows, so headers wait past
    the reuse of their window identifiers. Windows 0, 3 and 5 each miss one
    beat. Every line is bit-exact with its own window's status, DROPPED with
    no samples, or dropped whole and written nowhere. Windows 0 and 1 take
    eight slots, windows 2 to 5 find eight records open and are dropped whole,
    and the last window is intact. Counters and ISSUED match with
    CNT_WIN_FAULT zero. No stop is held on the chain or at the line engine
    inputs, and the handover of slice k waits at most k - 9 cycles. A snapshot
    of the chain and handover handshakes near the end of the first window is
    logged."""
    large = dut_is_large()
    bank = stress_bank(large, NO_OVERLAP_PITCH[large])
    records = [model.sector_record(model.nearest_transmit(angle), tx_index=t, fnumber=fnumber, shape=t % 4)
               for t, (angle, fnumber) in enumerate(zip(NO_OVERLAP_ANGLES, NO_OVERLAP_FNUMBERS))]
    tb, run = await start(dut, bank, frame_table(records), ring_slots=RING_SLOTS)
    monitor = StopMonitor.attach(tb)
    log = HeaderLog(tb, run)

    back_to_back(tb, run, bank, records, NO_OVERLAP_MISSING, seed=300)
    windows = run.windows
    cocotb.start_soon(snapshot(tb, run, windows[0], WINDOW - 16))
    stall_first = windows[0].trigger_cycle
    stall_last = windows[-1].trigger_cycle + 300
    response_stall(tb, stall_first, stall_last)
    dut._log.info("write responses held from stream cycle %d to %d, %.1f windows", stall_first, stall_last,
                  (stall_last - stall_first) / SPAN)
    wake_cover(tb, run)
    await wait_idle(tb, run, stall_last - stall_first)

    takes = predict_slots(run, stall_first, stall_last)
    whole, flagged, placed = check_ring(tb, run, log, {len(windows) - 1}, takes)
    held = held_across_reuse(tb, run, log)
    dut._log.info("%d headers written after the reuse of their window identifier", held)
    await check_finish(tb, run, whole, flagged, placed)
    report_stops(tb, run, monitor, f"{run.build.name} no-overlap stall")
    tb.finish()


# ============================================================================
# 2 Overlap windows with flushes of stored lines
# ============================================================================


# Sector transmit, overlap mode and F-number of each window. Transmit 2 is no
# partner of transmit 0, transmit 4 has no overlap, and F-number 255 at
# PITCH 256 leaves the window to no slice.
OVERLAP_WINDOWS = ((20, True, 8), (22, True, 14), (23, True, 255), (24, False, 8), (25, True, 28),
                   (26, True, 8))


@cocotb.test()
async def overlap_flush_stall(dut):
    """Six windows of W = 256, each trigger in the first cycle that accepts it,
    in overlap mode except the fourth, PITCH 256 and one dead slice. The second
    window is no partner of the first, the fourth has no overlap and the fifth
    finds nothing stored, so the second and fourth flush stored lines while
    their own first tokens load the tables. The third window has F-number 255,
    which leaves it to no slice. The first window misses a beat, carried by its
    flushed lines. The memory holds every write response from the middle of
    the third window to 300 cycles after the fifth trigger, over which the
    third and fourth windows open exactly eight records. Every line is
    bit-exact with its own or its stored status, or DROPPED with no samples,
    none is dropped whole, the first two and last two windows are intact,
    counters and ISSUED match with CNT_WIN_FAULT zero, no stop is held on the
    chain or at the line engine inputs, and the handover of slice k waits at
    most k - 9 cycles."""
    large = dut_is_large()
    bank = stress_bank(large, 256, overlap=True)
    transmits = []
    for t, (sector, overlap, fnumber) in enumerate(OVERLAP_WINDOWS):
        if overlap:
            transmit = sector
        else:
            transmit = model.nearest_transmit(model.transmit_degrees(sector, True))
        transmits.append(model.sector_record(transmit, overlap=overlap, tx_index=sector - 20,
                                             fnumber=fnumber, shape=1 + t % 3))
    tb, run = await start(dut, bank, frame_table(transmits), ring_slots=RING_SLOTS)
    monitor = StopMonitor.attach(tb)
    log = HeaderLog(tb, run)

    back_to_back(tb, run, bank, transmits, OVERLAP_MISSING, seed=400)
    windows = run.windows
    partners = [window.partner for window in windows]
    tb.check(partners == [False, False, True, False, False, True], f"model partners {partners}")
    for index in (1, 3):
        flushed = [(r.tx_index, r.line) for r in windows[index].records if r.tx_index != windows[index].tx_index]
        tb.check(len(flushed) == 2, f"model: window {index} flushes {flushed}")
        tb.cover["C19 table load during a flush"] += 1
    stall_first = windows[2].trigger_cycle + SPAN // 2
    stall_last = windows[4].trigger_cycle + 300
    response_stall(tb, stall_first, stall_last)
    wake_cover(tb, run)
    await wait_idle(tb, run, stall_last - stall_first)

    takes = predict_slots(run, stall_first, stall_last)
    whole, flagged, placed = check_ring(tb, run, log, {0, 1, 4, 5}, takes)
    await check_finish(tb, run, whole, flagged, placed)
    report_stops(tb, run, monitor, f"{run.build.name} overlap flushes")
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

CASES = ["no_overlap_long_stall", "overlap_flush_stall"]
PLAN = {"test_stress": CASES, "test_stress_large": CASES}

top_build.add_plan_tests(globals(), PLAN, "gmb_bf64", builds={"test_stress_large": "gmb_bf128"})
