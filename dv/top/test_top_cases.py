# ============================================================================
# test_top_cases.py  Review, trigger-phase and disable cases
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

import model
from tb import regs, top_build
from tb.env import Testbench
from tb.power_monitor import PowerMonitor, runs_text
from tb.scenario import TopRun
from test_top import finish_run, lanes_for, make_bank
from test_top_power import accept_cycle, check_power, gated_record, schedule_of, tick0_cycle, transmit

BUILD = "gmb_bf64"
PERIOD = regs.CYCLES_PER_PERIOD
RECORD_DEADLINE = regs.RECORD_DEADLINE

# Recording clock after recording falls, at most two periods
RECORD_TAIL = 2 * PERIOD


# ============================================================================
# Helpers
# ============================================================================


async def start_monitored(dut, bank, records, seed, ring_slots=32, rejected=(), attach=True):
    """Reset, configure and enable, with the power monitor attached unless not wanted."""
    for record in records:
        failed = model.validate(record, bank, record.tx_index)
        assert bool(failed) == (record.tx_index in rejected), \
            f"record {record.tx_index}: model rules failed {failed}"
    tb = Testbench(dut, seed=seed)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, records, ring_slots=ring_slots)
    await run.enable()
    monitor = PowerMonitor.attach(tb) if attach else None
    return tb, run, monitor


def stream_extras_zero(build):
    return {regs.extra_address(stream): 0 for stream in range(build.streams)}


async def wait_until(tb, stream_cycle):
    remaining = stream_cycle - tb.timeline.stream_cycle()
    if remaining > 0:
        await tb.cycles(remaining)


def aligned_trigger(tb, earliest, offset):
    """Stream cycle ``offset`` cycles after the first beat of the first sample
    whose beats all arrive from ``earliest`` on."""
    beat = -(-(earliest - min(tb.timeline.phases)) // PERIOD)
    return PERIOD * beat + offset, beat


class ReadBeats:
    """Cycles of the last beat of every record read on the memory port."""

    def __init__(self, tb):
        self.tb = tb
        self.last_beats = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        edge = RisingEdge(dut.clk)
        settle = ReadOnly()
        while True:
            await edge
            await settle
            if dut.rst_n.value != 1 or not dut.m_axi_rvalid.value.is_resolvable:
                continue
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.last_beats.append(self.tb.timeline.cycle)

    def first_from(self, cycle):
        later = [beat for beat in self.last_beats if beat >= cycle]
        return later[0] if later else None


class ComputeStarts:
    """Cycles in which each slice's compute-clock enable rises, watched on its edges.

    A lighter watch than the power monitor, for long runs. A rise is taken
    once the time step has settled, so that its cycle is counted as the
    power monitor counts it.
    """

    def __init__(self, tb):
        self.tb = tb
        self.starts = []
        self.errors = []
        try:
            top = tb.dut.u_dut.u_top
            handles = [top.g_slice[k].u_slice.u_compute_gate.i_en for k in range(tb.channels // 8)]
        except (AttributeError, IndexError, KeyError) as error:
            tb.check(False, f"compute gate enables not found ({error})")
            handles = []
        for k, handle in enumerate(handles):
            self.starts.append([])
            cocotb.start_soon(self._watch(k, handle))

    async def _watch(self, k, handle):
        high = False
        while True:
            await RisingEdge(handle)
            await ReadOnly()
            value = handle.value
            if not value.is_resolvable:
                self.errors.append(f"slice {k} compute enable unknown in cycle {self.tb.timeline.cycle}")
                continue
            if int(value) == 1 and not high:
                self.starts[k].append(self.tb.timeline.cycle)
            high = int(value) == 1
            if high:
                await FallingEdge(handle)
                high = False


def schedule_window(run, tx_index, frame_start, lanes, cycle):
    """The timeline part of TopRun.transmit alone: beats and trigger."""
    timeline = run.tb.timeline
    first = timeline.first_sample_beat(cycle)
    timeline.add_window(first, lanes)
    timeline.schedule_trigger(cycle, tx_index, frame_start)
    return first


def model_window(run, tx_index, frame_start, record, lanes, cycle, first, fetch):
    """The model part of TopRun.transmit, for a trigger already scheduled.

    Used where the fetch outcome depends on the cycle in which the record
    arrives and is taken once the deadline has passed. No held frame start
    may be pending.
    """
    assert not run.frame_start_held
    if frame_start and run.commit_pending:
        run.shadow, run.active = run.active, run.shadow
        run.commit_pending = False
    bank = run.block.pending if (frame_start and run.block.pending is not None) else run.block.active
    recorded = bank.window + model.READ_LAG
    window = run.block.transmit(tx_index, frame_start=frame_start, record=record,
                                lanes=np.asarray(lanes)[:, :recorded], fetch=fetch)
    window.trigger_cycle = cycle
    window.first_beat = first
    window.lanes = lanes
    window.origin = run.tb.timeline.origin
    window.published = None
    run.windows.append(window)
    if window.skip is not None:
        run.tb.cover[f"C12 record {window.skip}"] += 1
    return window


def log_compute_stops(tb, window, power, monitor, next_accept):
    """Cycle of each slice's compute-clock stop against its last handover, logged."""
    tick0 = tick0_cycle(tb, window)
    end_tick = tick0 + PERIOD * (power.length + model.READ_LAG)
    stops = []
    for k, expected in enumerate(power.slices):
        if not expected.awake:
            continue
        runs = monitor.runs_from("compute", k, accept_cycle(window), next_accept - 1)
        handovers = [cycle for cycle, sample in monitor.handovers[k] if sample == power.length - 1
                     and tick0 <= cycle < next_accept]
        if runs and runs[-1][1] is not None and handovers:
            stops.append((k, runs[-1][1] - end_tick, handovers[0] - end_tick))
    tb.dut._log.info("tx %d compute clock stop and handover of sample W - 1, in cycles from the tick of "
                     "period W + 272, per awake slice: %s", window.tx_index, stops)
    return stops


# ============================================================================
# 1 Slot release over twelve transmits (design review R3)
# ============================================================================

RELEASE_INDEXES = (0, 1, 2, 3, 5, 6, 7, 12, 13, 14, 15, 0)


@cocotb.test()
async def slot_release_twelve_transmits(dut):
    """Twelve transmits of W = 256 at F-number 3 (PITCH 64) with every channel
    of slice 2 dead, so that slice 2 never wakes and slices 0, 1, 6 and 7
    would wake only past the window. The transmit index runs 0 to 3, skips to
    5 (the prefetched record 5 binds and record 4 is discarded), runs to 7,
    skips to 12 (both prefetched records are discarded and record 12 is
    fetched on demand), runs to 15 and starts a new frame at 0. Every trigger
    after the first comes in the first accepted cycle, while the previous
    window drains. No transmit is skipped: every record bit-exact, ISSUED and
    the counters equal to the model, LAST_TX 0, FRAME 1, RECORD_DONE alone
    raised, and every slice's compute clock starting in the cycles that the
    model's wake schedule gives, never for slices 0, 1, 2, 6 and 7."""
    bank = make_bank(64, 256, tx_per_frame=16, pitch=64)
    bank.dead[16:24] = True
    records = [gated_record(t, 48, degrees=(-20 + 3 * t)) for t in range(16)]
    tb, run, _ = await start_monitored(dut, bank, records, seed=41, ring_slots=64, attach=False)
    starts = ComputeStarts(tb)

    for number, tx_index in enumerate(RELEASE_INDEXES):
        cycle = None if number == 0 else run.window_end_cycle(run.windows[-1])
        window = transmit(run, tx_index, number in (0, len(RELEASE_INDEXES) - 1), records[tx_index],
                          lanes_for(run, bank, records[tx_index], 500 + number), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 6000, f"transmit {number}")
        await wait_until(tb, run.window_end_cycle(window) - 20 * PERIOD)
    await run.wait_recorded(run.windows[-1])
    await run.wait_published(run.wait_budget(run.windows[-1]))
    for window in run.windows:
        window.published = tb.timeline.cycle

    tb.check([w.skip for w in run.windows] == [None] * len(RELEASE_INDEXES),
             f"model skips {[w.skip for w in run.windows]}")
    await finish_run(tb, run)
    last_tx = await tb.read(regs.LAST_TX)
    tb.check(last_tx == 0, f"LAST_TX {last_tx}")
    frame = await tb.read(regs.FRAME)
    tb.check(frame == 1 and run.windows[-1].frame == 1, f"FRAME {frame}, model {run.windows[-1].frame}")

    # Compute-clock starts of every slice against the model's wake schedule
    schedules = [schedule_of(window, run.build) for window in run.windows]
    wake = schedules[0].wake
    tb.check(all(power.wake == wake for power in schedules), "model: windows differ in their wake samples")
    asleep = [k for k, sample in enumerate(wake) if sample == model.NEVER_WAKE]
    tb.check(asleep == [0, 1, 2, 6, 7], f"model: slices {asleep} never wake, wake samples {wake}")
    for message in starts.errors[:1]:
        tb.check(False, message)
    for k, seen in enumerate(starts.starts):
        want = [tick0_cycle(tb, window) + power.slices[k].compute_first
                for window, power in zip(run.windows, schedules) if power.slices[k].awake]
        tb.check(seen == want, f"slice {k}: compute clock starts in cycles {seen}, model {want}")
    if starts.starts and not starts.starts[2]:
        tb.cover["C16 slice never woken by the dead mask"] += 1
    if starts.starts and not any(starts.starts[k] for k in (0, 1, 6, 7)):
        tb.cover["C16 slice never woken past the window"] += 1
    tb.finish()


# ============================================================================
# 2 Record armed just inside its deadline (design review R7)
# ============================================================================

# Margins, in cycles before the deadline tick, at which a trial's record read
# is released. A margin of 0 returns the record after the tick, so it must be
# late. The specification gives no time from a record's last beat to armed,
# so the widest margin, at which the record must be armed, is the test's own.
MARGIN_LATE = 0
MARGIN_ARMED = 1024
TRIAL_STRIDE = 8
TRIALS = 14


@cocotb.test()
async def record_inside_deadline(dut):
    """Windows of W = 256 whose records are fetched on demand (the transmit
    index jumps by 8, so both prefetched records are discarded) and held in
    memory until a chosen number of cycles before the deadline tick of period
    240. A binary search over that margin, from 0 to 1,024 cycles, finds the
    smallest margin at which the record is armed, the outcome of each trial
    being read from CNT_REC_LATE after its deadline. The outcome must step
    once: every smaller margin late and every larger one armed, the 0-cycle
    trial late, the 1,024-cycle trial armed, and no armed record with its
    last beat at or after the deadline tick. Each trial is held against the
    model for its outcome: an armed window bit-exact, a late one writing
    nothing to the ring and counted in CNT_REC_LATE with RECORD_ERROR. The
    two margins on either side of the step are then run again with the power
    monitor attached, with the same outcomes. The window armed just inside
    its deadline wakes every slice at the tick of period w_k + 242 with its
    delay state (the centre slices at period 242) and is bit-exact, and the
    late one wakes no slice and stops every recording clock from the tick of
    period 242."""
    bank = make_bank(64, 256, tx_per_frame=4096, pitch=64)
    records = [gated_record(TRIAL_STRIDE * t, 16) for t in range(TRIALS)]
    for record in records:
        assert not model.validate(record, bank, record.tx_index), f"record {record.tx_index} rejected"
    tb = Testbench(dut, seed=43)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, [], ring_slots=64)
    for record in records:
        tb.memory.load(bank.frame_table + regs.RECORD_BYTES * record.tx_index, record.to_bytes())
    await run.enable()
    beats = ReadBeats(tb)
    outcomes = {}
    late_count = 0

    async def trial(margin):
        nonlocal late_count
        number = len(run.windows)
        if not tb.check(number < TRIALS, f"more than {TRIALS} trials needed"):
            return None
        record = records[number]
        cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        lanes = lanes_for(run, bank, record, 700 + number)
        first = schedule_window(run, record.tx_index, number == 0, lanes, cycle)
        deadline = tb.timeline.tick_cycle(first + RECORD_DEADLINE)
        gate = Event()
        tb.memory.read_gate[bank.frame_table + regs.RECORD_BYTES * record.tx_index] = gate
        tb.timeline.actions[deadline - margin] = gate.set
        tb.timeline.set_watchdog(9 * (bank.window + model.READ_LAG) + 8000, f"trial {number}")

        await wait_until(tb, deadline + 3 * PERIOD)
        late = await tb.read(regs.CNT_REC_LATE)
        fetch = "late" if late > late_count else "ok"
        late_count = late
        window = model_window(run, record.tx_index, number == 0, record, lanes, cycle, first, fetch)
        last_beat = beats.first_from(window.origin + deadline - margin)
        window.margin = margin
        window.beat_margin = None if last_beat is None else window.origin + deadline - last_beat
        outcomes.setdefault(margin, []).append((fetch, window.beat_margin))
        dut._log.info("trial %d, tx %d: record released %d cycles before the deadline tick, last beat %s "
                      "cycles before it, %s", number, record.tx_index, margin, window.beat_margin, fetch)
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        window.published = tb.timeline.cycle
        return window

    # Search for the smallest margin that arms the record
    low, high = MARGIN_LATE, MARGIN_ARMED
    while high - low > 1 and len(run.windows) < TRIALS - 4:
        middle = (low + high) // 2
        window = await trial(middle)
        if window is None:
            break
        if window.skip is None:
            high = middle
        else:
            low = middle
    for margin in (MARGIN_LATE, MARGIN_ARMED):
        if margin not in outcomes:
            await trial(margin)
    tb.check(high - low == 1, f"search stopped between margins {low} and {high}")

    # Both sides of the step again, with the gate enables watched
    monitor = PowerMonitor.attach(tb)
    boundary = [await trial(low), await trial(high)]

    ordered = sorted(outcomes.items())
    dut._log.info("margins and outcomes: %s", ordered)
    armed = [margin for margin, results in ordered if results[0][0] == "ok"]
    late = [margin for margin, results in ordered if results[0][0] == "late"]
    for margin, results in ordered:
        tb.check(len({fetch for fetch, _ in results}) == 1, f"margin {margin}: outcomes differ, {results}")
        for fetch, beat_margin in results:
            tb.check(beat_margin is not None, f"margin {margin}: no record beat seen after release")
            if fetch == "ok" and beat_margin is not None:
                tb.check(beat_margin > 0, f"margin {margin}: record armed with its last beat "
                                          f"{-beat_margin} cycles after the deadline tick")
    tb.check(armed and late and max(late) < min(armed),
             f"outcome does not step once from late to armed over the margins: {ordered}")
    tb.check(outcomes[MARGIN_LATE][0][0] == "late", "a record returned after its deadline tick was armed")
    tb.check(outcomes[MARGIN_ARMED][0][0] == "ok",
             f"a record returned {MARGIN_ARMED} cycles before its deadline was late")
    inside = [w for w in run.windows if w.skip is None and w.beat_margin is not None]
    if inside:
        closest = min(inside, key=lambda w: w.beat_margin)
        dut._log.info("record just inside its deadline: tx %d, last beat %d cycles before the deadline tick",
                      closest.tx_index, closest.beat_margin)

    irq = regs.IRQ_RECORD_DONE | (regs.IRQ_RECORD_ERROR if late else 0)
    await finish_run(tb, run, irq_expected=irq)
    for window in run.windows:
        if window.skip is not None:
            tb.check(not window.records, f"model: late tx {window.tx_index} writes records")
    if None in boundary:
        tb.finish()
        return
    tb.check([w.skip for w in boundary] == ["late", None],
             f"margins {low} and {high} again: {[w.skip for w in boundary]}")
    schedules = check_power(tb, run, monitor, windows=boundary)
    tb.check(schedules[1].wake[3] == schedules[1].wake[4] == 0,
             f"model: the armed window's centre slices wake at {schedules[1].wake[3:5]}")
    tb.finish()


# ============================================================================
# 3 Trigger between the first beat of sample 0 and its tick
# ============================================================================

# Trigger cycles after the first beat of sample 0 on the earliest stream. The
# tick comes five cycles after that beat, and the streams arrive at phases
# 0, 3, 1 and 4.
TRIGGER_OFFSETS = (0, 1, 2, 3, 4)


@cocotb.test()
async def trigger_before_first_tick(dut):
    """Five transmits of W = 256 on streams at phases 0, 3, 1 and 4 cycles. The
    triggers are accepted 0 to 4 cycles after the first beat of the sample
    that the next tick captures, so some or all of that sample's beats have
    arrived, while the block is enabled and idle, before the trigger. That
    sample is sample 0 of the window: every record bit-exact, no missing or
    extra beat counted on any stream, no STREAM_ERROR, ISSUED equal to the
    model."""
    bank = make_bank(64, 256, tx_per_frame=len(TRIGGER_OFFSETS), pitch=64)
    records = [gated_record(t, 16, degrees=5 * t - 10) for t in range(len(TRIGGER_OFFSETS))]
    tb = Testbench(dut, seed=47)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, records)
    await run.enable()
    tb.check(tb.timeline.phases == [0, 3, 1, 4], f"stream phases {tb.timeline.phases}")

    for t, offset in enumerate(TRIGGER_OFFSETS):
        cycle, beat = aligned_trigger(tb, tb.timeline.stream_cycle() + 64, offset)
        window = run.transmit(t, t == 0, records[t], lanes_for(run, bank, records[t], 800 + t), cycle=cycle)
        tb.check(window.first_beat == beat and tb.timeline.tick_cycle(beat) - cycle == regs.TICK_LEAD - offset,
                 f"testbench placed trigger {t} at cycle {cycle}, sample 0 is beat {window.first_beat}")
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
    await finish_run(tb, run)
    await run.check_counters(extra=stream_extras_zero(run.build))
    tb.finish()


# ============================================================================
# 4 Missing beats on streams 0 and 3
# ============================================================================


@cocotb.test()
async def missing_beat_outer_streams(dut):
    """One transmit of W = 256. Stream 0 misses the beat of sample 0 and of
    sample 200, stream 3 that of sample 100 and of the last recorded sample
    W + 271: each missing sample reads as zero on its stream's channels,
    every line carries MISSING_SAMPLE and is otherwise bit-exact,
    CNT_MISSING[0] and CNT_MISSING[3] are 2, the other stream counters and
    every CNT_EXTRA are 0, and STREAM_ERROR is raised (cover point C1 on
    streams 0 and 3)."""
    bank = make_bank(64, 256, pitch=64)
    record = gated_record(0, 16)
    tb = Testbench(dut, seed=53)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, [record])
    await run.enable()

    missing = [(0, 0), (0, 200), (3, 100), (3, bank.window + model.READ_LAG - 1)]
    window = run.transmit(0, True, record, lanes_for(run, bank, record, 900), missing=missing)
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    tb.check(all(r.status & model.MISSING_SAMPLE for r in window.records), "model lines lack MISSING_SAMPLE")
    counters = run.block.counters
    tb.check([counters[f"missing{s}"] for s in range(4)] == [2, 0, 0, 2],
             f"model missing counts {[counters[f'missing{s}'] for s in range(4)]}")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_STREAM_ERROR)
    await run.check_counters(extra=stream_extras_zero(run.build))
    tb.require_cover(["C1 missing beat on stream 0", "C1 missing beat on stream 3"])
    tb.finish()


# ============================================================================
# 5 Window that ends with ENABLE cleared
# ============================================================================


@cocotb.test()
async def window_ends_disabled(dut):
    """ENABLE is cleared at period 100 of a transmit of W = 512 at F-number 3
    (PITCH 64), before its deadline and before any slice wakes. The window runs
    to its end: every record bit-exact, ISSUED equal to the model, each
    slice's compute clock from the tick of period w_k + 242 to the cycle of
    its handover of sample W - 1 (the cycle of that stop relative to the tick
    of period W + 272 is logged), its bank accesses equal to the model's, and
    its recording clock as the model schedules it up to the tick of period
    W + 272, where recording falls, and then on for at most two periods.
    STATUS then shows IDLE with RECORDING clear. A frame-start trigger while
    ENABLE is clear is ignored, counted nowhere, starts no clock and holds no
    flag, so after ENABLE is set again the next transmit, triggered without
    a frame start, carries the same frame number. It is bit-exact and gated
    as the model schedules it."""
    bank = make_bank(64, 512, tx_per_frame=4, pitch=64)
    records = [gated_record(0, 48), gated_record(1, 48, degrees=-15)]
    tb, run, monitor = await start_monitored(dut, bank, records, seed=59)

    first = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 1000))
    tb.timeline.set_watchdog(run.wait_budget(first) + 8000, "disabled window")
    await wait_until(tb, tb.timeline.tick_cycle(first.first_beat + 100))
    await tb.write(regs.CTRL, 0)
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_RECORDING, f"STATUS 0x{status:x}: recording stopped by clearing ENABLE")
    await run.wait_recorded(first)
    await run.wait_published(run.wait_budget(first))
    first.published = tb.timeline.cycle
    status = await tb.wait_register(regs.STATUS, lambda value: value & regs.STATUS_IDLE, 2000, "STATUS.IDLE")
    if status is not None:
        tb.check(status & regs.STATUS_RECORDING == 0, f"STATUS 0x{status:x} after the window")

    # Ignored trigger with a frame start
    ignored = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    tb.timeline.schedule_trigger(ignored, 1, True)
    await wait_until(tb, ignored + 9 * 300)
    quiet = (tb.timeline.origin + ignored, tb.timeline.cycle)
    transmits = await tb.read(regs.CNT_TRANSMITS)
    tb.check(transmits == 1, f"CNT_TRANSMITS {transmits} after a trigger with ENABLE clear")
    last_tx = await tb.read(regs.LAST_TX)
    tb.check(last_tx == 0, f"LAST_TX {last_tx} after a trigger with ENABLE clear")
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_RECORDING == 0, f"STATUS 0x{status:x} after a trigger with ENABLE clear")

    # ENABLE again, next transmit without a frame start
    await run.enable()
    second = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 1001))
    tb.check(second.frame == first.frame == 0, f"model frames {first.frame} and {second.frame}")
    tb.timeline.set_watchdog(run.wait_budget(second) + 4000, "second window")
    await run.wait_recorded(second)
    await run.wait_published(run.wait_budget(second))
    second.published = tb.timeline.cycle
    await finish_run(tb, run)
    frame = await tb.read(regs.FRAME)
    tb.check(frame == 0, f"FRAME {frame} after the ignored frame start")
    if monitor is None:
        tb.finish()
        return

    # First window: compute clocks and bank accesses against the model
    power = schedule_of(first, run.build)
    accept, tick0 = accept_cycle(first), tick0_cycle(tb, first)
    monitor.check_window(first, power, accept, tick0, accept_cycle(second), first.published)
    log_compute_stops(tb, first, power, monitor, accept_cycle(second))

    # First window: recording clocks, with the tail after the fall bounded
    fall = tick0 + PERIOD * (power.length + model.READ_LAG)
    tails = []
    for k in range(run.build.slices):
        want = [(tick0 + start, tick0 + end) for start, end in power.record_runs(k, accept - tick0)]
        runs = monitor.runs_from("record", k, accept, quiet[0])
        if runs and runs[-1][1] is not None:
            tails.append(runs[-1][1] - fall)
        ended = runs and runs[-1][1] is not None and fall <= runs[-1][1] < fall + RECORD_TAIL
        tb.check(len(runs) == len(want) and runs[:-1] == want[:-1] and runs[-1][0] == want[-1][0] and ended,
                 f"slice {k}: recording clock runs {runs_text(runs)}, model {runs_text(want)} with the last "
                 f"ending in cycles {fall} to {fall + RECORD_TAIL - 1}")
    dut._log.info("recording clock after the fall of recording with ENABLE clear, last cycle from the "
                  "tick of period W + 272, per slice: %s", tails)

    # Nothing runs for the ignored trigger
    for k in range(run.build.slices):
        for kind in ("record", "compute"):
            runs = monitor.runs_from(kind, k, *quiet)
            tb.check(not runs, f"slice {k} {kind} clock runs {runs_text(runs)} after the trigger with ENABLE clear")

    check_power(tb, run, monitor, windows=[second])
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_review_cases": ["slot_release_twelve_transmits", "record_inside_deadline"],
    "test_trigger_phase": ["trigger_before_first_tick"],
    "test_missing_outer_streams": ["missing_beat_outer_streams"],
    "test_disable_window_end": ["window_ends_disabled"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
