# ============================================================================
# test_top_cases.py  Review, record-bound, trigger-phase and disable cases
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
# late. At 1,024 the last beat still comes more than 1,008 cycles before the
# tick, where a record is armed whatever the other slots do. With the checker
# idle the step lies at a last beat 505 cycles before the tick.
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
    delay state (the centre slices at period 258, their wake at the four-line
    depth floor) and is bit-exact, and the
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
    bursts = RecordBursts(tb)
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
        last_beat = bursts.first_from(window.origin + deadline - margin)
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
    idle = model.latest_idle_last_beat(model.check_time(records[0], bank))
    for window in run.windows:
        if window.beat_margin is not None:
            want = None if window.beat_margin >= idle else "late"
            tb.check(window.skip == want, f"tx {window.tx_index}: last beat {window.beat_margin} cycles before "
                                          f"the deadline tick gives {window.skip}, model {want}")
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
    tb.check(schedules[1].wake[3] == schedules[1].wake[4] == 16,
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
# 6 Triggers with ENABLE clear while a window records
# ============================================================================


async def check_ignored(tb, when, recording):
    """Counters and registers that an ignored trigger must leave as they were."""
    expected = {
        "CNT_TRIG_OVERRUN": 0,
        "CNT_TRANSMITS": 1,
        "LAST_TX": 0,
        "FRAME": 0,
        "BANK_GEN": 1,
    }
    for name, want in expected.items():
        value = await tb.read(getattr(regs, name))
        tb.check(value == want, f"{name} reads {value} {when}, {want} expected")
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_COMMIT_PENDING, f"STATUS 0x{status:x} {when}: commit no longer pending")
    tb.check(bool(status & regs.STATUS_RECORDING) == recording, f"STATUS 0x{status:x} {when}")
    irq = await tb.check_irq_level()
    tb.check(irq & regs.IRQ_TRIG_OVERRUN == 0, f"IRQ_STATUS 0x{irq:x} {when}: TRIG_OVERRUN set")


@cocotb.test()
async def trigger_disabled_while_recording(dut):
    """A transmit of W = 512 at F-number 3 (PITCH 64) starts a frame, a bank
    with other gains is committed at period 40, and ENABLE is cleared at
    period 100. Two frame-start triggers come while ENABLE is clear: one at
    period 300, while the window records, and one in the tick cycle of
    period W + 272, which an enabled block would accept. Both are ignored.
    CNT_TRIG_OVERRUN stays 0 and TRIG_OVERRUN clear, CNT_TRANSMITS 1,
    LAST_TX 0, FRAME 0, BANK_GEN 1 with COMMIT_PENDING set, RECORDING set at
    period 304 and clear after the window, and IDLE set once its records are
    published. The window is bit-exact with ISSUED equal to the model. With
    ENABLE set again, a transmit without a frame start stays in frame 0 on
    the old bank, so no flag was held: bit-exact, FRAME 0, BANK_GEN 1,
    LAST_TX 1 and RECORD_DONE the only cause."""
    bank = make_bank(64, 512, tx_per_frame=4, pitch=64)
    records = [gated_record(t, 48, degrees=degrees) for t, degrees in enumerate((10, -15, 5, -5))]
    tb, run, _ = await start_monitored(dut, bank, records, seed=61, attach=False)

    first = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 1100))
    tb.timeline.set_watchdog(run.wait_budget(first) + 8000, "window with ENABLE clear")
    await wait_until(tb, tb.timeline.tick_cycle(first.first_beat + 40))

    # Commit pending, applied only by an accepted frame start
    other = bank.copy()
    other.gain[:, :] = 12000
    await run.write_shadow(other)
    await run.commit()

    await wait_until(tb, tb.timeline.tick_cycle(first.first_beat + 100))
    await tb.write(regs.CTRL, 0)

    # Ignored triggers
    during = run.trigger_cycle(tb.timeline.tick_cycle(first.first_beat + 300))
    run.ignored_trigger(during, 3, True)
    run.ignored_trigger(run.window_end_cycle(first), 2, True)
    await wait_until(tb, during + 4 * PERIOD)
    await check_ignored(tb, "while the window records", recording=True)

    await run.wait_recorded(first)
    await run.wait_published(run.wait_budget(first))
    status = await tb.wait_register(regs.STATUS, lambda value: value & regs.STATUS_IDLE, 2000, "STATUS.IDLE")
    if status is not None:
        tb.check(status & regs.STATUS_RECORDING == 0, f"STATUS 0x{status:x} after the window")
    await check_ignored(tb, "after the window", recording=False)

    # ENABLE again, next transmit without a frame start
    await run.enable()
    second = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 1101))
    tb.check(second.frame == first.frame == 0 and second.bank.gain[0, 0] == bank.gain[0, 0],
             f"model: frames {first.frame} and {second.frame}, gain {second.bank.gain[0, 0]}")
    tb.timeline.set_watchdog(run.wait_budget(second) + 4000, "second window")
    await run.wait_recorded(second)
    await run.wait_published(run.wait_budget(second))
    await finish_run(tb, run)
    for name, want in (("FRAME", 0), ("BANK_GEN", 1), ("LAST_TX", 1)):
        value = await tb.read(getattr(regs, name))
        tb.check(value == want, f"{name} reads {value} after the second transmit, {want} expected")
    tb.finish()


# ============================================================================
# 7 Record read at the latest last beat
# ============================================================================

# Cycles from the first trigger to the release of its held record
CALIBRATION_DELAY = 200

# Transmit indexes of the two cases, far enough apart that no prefetch of
# one is the record of another
DEMAND_INDEX         = 5
PREFETCH_FIRST       = 20
PREFETCH_SKIPPED     = 40
PREFETCH_IDLE        = 30
PREFETCH_INTERLEAVED = 50


class RecordBursts:
    """Record bursts on the read channels: ID, address, AR cycles and last beat."""

    def __init__(self, tb):
        self.tb = tb
        self.bursts = []
        self._presented = None
        self._open = {}
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        edge = RisingEdge(dut.clk)
        settle = ReadOnly()
        while True:
            await edge
            await settle
            if dut.rst_n.value != 1 or not dut.m_axi_arvalid.value.is_resolvable:
                continue
            cycle = self.tb.timeline.cycle

            # Address channel
            if int(dut.m_axi_arvalid.value):
                if self._presented is None:
                    self._presented = cycle
                if int(dut.m_axi_arready.value):
                    burst = {"id": int(dut.m_axi_arid.value), "address": int(dut.m_axi_araddr.value),
                             "presented": self._presented, "accepted": cycle, "last_beat": None,
                             "error": False}
                    self.bursts.append(burst)
                    self._open.setdefault(burst["id"], []).append(burst)
                    self._presented = None

            # Data channel
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                rid = int(dut.m_axi_rid.value)
                queue = self._open.get(rid)
                if not queue:
                    self.tb.check(False, f"R beat with rid {rid} in cycle {cycle} and no open burst")
                    continue
                queue[0]["error"] |= int(dut.m_axi_rresp.value) != 0
                if int(dut.m_axi_rlast.value):
                    queue.pop(0)["last_beat"] = cycle

    def first_from(self, cycle):
        """Earliest last beat of any burst in or after ``cycle``, or None."""
        later = [burst["last_beat"] for burst in self.bursts
                 if burst["last_beat"] is not None and burst["last_beat"] >= cycle]
        return min(later, default=None)

    def find(self, address, after):
        """Position of the first burst at ``address`` presented in or after ``after``, or None."""
        for number, burst in enumerate(self.bursts):
            if burst["address"] == address and burst["presented"] >= after:
                return number
        return None


def record_address(bank, index):
    return bank.frame_table + regs.RECORD_BYTES * index


def release_at(tb, gate, cycle):
    """Open a read gate in absolute cycle ``cycle``."""
    stream_cycle = cycle - tb.timeline.origin
    assert stream_cycle > tb.timeline.stream_cycle(), f"gate release in cycle {cycle} is past"
    tb.timeline.actions[stream_cycle] = gate.set


def model_trigger(tb, bank, accept, index, first):
    """Model trigger for the window of ``index`` accepted in absolute cycle ``accept``."""
    deadline = tb.timeline.origin + tb.timeline.tick_cycle(first + RECORD_DEADLINE)
    return model.Trigger(cycle=accept, index=index, deadline=deadline, frame=bank.tx_per_frame)


def predict_checks(tb, bank, bursts, until, triggers):
    """The model's check of every burst whose last beat comes by ``until``, by position.

    Each record is taken from memory as the burst read it. The model binds
    and discards slots from ``triggers``, the accepted triggers of the run.
    """
    numbers, reads = [], []
    for number, burst in enumerate(bursts):
        if burst["last_beat"] is None or burst["last_beat"] > until:
            continue
        index = (burst["address"] - bank.frame_table) // regs.RECORD_BYTES
        numbers.append(number)
        record = model.Record.from_bytes(tb.memory.peek(burst["address"], regs.RECORD_BYTES))
        reads.append(model.RecordRead(slot=burst["id"], last_beat=burst["last_beat"],
                                      check=model.check_time(record, bank), error=burst["error"],
                                      name=f"record {index}", index=index, presented=burst["presented"]))
    return dict(zip(numbers, model.check_schedule(reads, triggers)))


def fetch_outcome(checks, number, deadline):
    """``ok`` when the model arms the burst's slot by the deadline tick, else ``late``."""
    check = checks.get(number)
    return "ok" if check is not None and check.in_time(deadline) else "late"


def log_checks(dut, checks, bursts):
    for number, check in checks.items():
        burst = bursts[number]
        dut._log.info("%s, slot %d: AR presented %d, last beat %d, model check %s to armed %s",
                      check.read.name, check.read.slot, burst["presented"], burst["last_beat"],
                      check.start, check.armed)


async def bound_start(dut, records, seed, tx_per_frame=4096, interleaved_reads=False):
    """Testbench with the records loaded and ENABLE set. Every record must be valid
    and take the longest check."""
    tb = Testbench(dut, seed=seed, interleaved_reads=interleaved_reads)
    bank = make_bank(tb.channels, 256, tx_per_frame=tx_per_frame, pitch=64)
    build = model.BF128 if tb.large else model.BF64
    longest = model.longest_check(build)
    for record in records.values():
        assert not model.validate(record, bank, record.tx_index), f"record {record.tx_index} rejected"
        assert model.check_time(record, bank) == longest, f"record {record.tx_index} is not a longest check"
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, [], ring_slots=64)
    for index, record in records.items():
        tb.memory.load(record_address(bank, index), record.to_bytes())
    await run.enable()
    return tb, run, bank, build


async def calibrated_window(tb, run, bank, bursts, records, index, seed):
    """First window, a frame start, whose record is held and then released.

    Returns the window, its model trigger and the cycles from a gate release
    to the last beat of the burst behind it, which every later release aims
    with. With the interleaving responder the record is not held and the
    lead is None.
    """
    address = record_address(bank, index)
    gate = None
    if tb.reads is None:
        gate = Event()
        tb.memory.read_gate[address] = gate
    record = records[index]
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    lanes = lanes_for(run, bank, record, seed)
    first = schedule_window(run, index, True, lanes, cycle)
    origin = tb.timeline.origin
    release = origin + cycle + CALIBRATION_DELAY
    if gate is not None:
        release_at(tb, gate, release)
    trigger = model_trigger(tb, bank, origin + cycle, index, first)
    tb.timeline.set_watchdog(9 * (bank.window + model.READ_LAG) + 8000, "first window")
    await wait_until(tb, trigger.deadline - origin + PERIOD)

    number = bursts.find(address, origin + cycle)
    assert number is not None and bursts.bursts[number]["last_beat"] is not None, \
        f"record {index} of the first window was not read"
    burst = bursts.bursts[number]
    lead = None if gate is None else burst["last_beat"] - release
    checks = predict_checks(tb, bank, bursts.bursts, trigger.deadline, [trigger])
    fetch = fetch_outcome(checks, number, trigger.deadline)
    tb.check(fetch == "ok", f"model: the record of the first window is {fetch}")
    window = model_window(run, index, True, record, lanes, cycle, first, fetch)
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    window.published = tb.timeline.cycle
    if gate is not None:
        tb.memory.read_gate.pop(address)
    return window, trigger, lead


async def check_bound_outcome(tb, run, window, fetch):
    """Late or armed and bit-exact, as the model predicts, at the interface."""
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    window.published = tb.timeline.cycle
    tb.check(window.skip == (None if fetch == "ok" else "late"), f"model skip {window.skip} for {fetch}")
    if fetch == "late":
        tb.check(not window.records, "model: the late window writes records")
    irq = regs.IRQ_RECORD_DONE | (regs.IRQ_RECORD_ERROR if fetch == "late" else 0)
    await finish_run(tb, run, irq_expected=irq)
    producer = await tb.read(regs.RING_PRODUCER)
    tb.check(producer & 0xFFFF == run.expected_producer,
             f"RING_PRODUCER {producer & 0xFFFF} at the end, model {run.expected_producer}")


async def demand_fetch_bound(dut, beyond):
    """Record ``a`` fetched on demand behind the two prefetches of the window
    before, with its last beat ``beyond`` cycles after the latest last beat."""
    a = DEMAND_INDEX
    records = {index: gated_record(index, 16) for index in (a, a + 1, a + 2)}
    tb, run, bank, build = await bound_start(dut, records, seed=61)
    bursts = RecordBursts(tb)
    longest = model.longest_check(build)
    spacing = model.latest_idle_last_beat(longest)
    margin = model.latest_last_beat(build) - beyond

    # First window, its prefetches held
    held = Event()
    tb.memory.read_gate[record_address(bank, a + 1)] = held
    first_window, opening, lead = await calibrated_window(tb, run, bank, bursts, records, a, seed=1100)

    # Same index again, so no slot holds it
    demand_gate = Event()
    tb.memory.read_gate[record_address(bank, a)] = demand_gate
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    lanes = lanes_for(run, bank, records[a], 1101)
    first = schedule_window(run, a, False, lanes, cycle)
    origin = tb.timeline.origin
    accept = origin + cycle
    trigger = model_trigger(tb, bank, accept, a, first)
    deadline = trigger.deadline
    target = deadline - margin
    release_at(tb, held, target - spacing - lead)
    release_at(tb, demand_gate, target - lead)
    tb.timeline.set_watchdog(run.wait_budget(first_window) + 8000, "demand window")
    await wait_until(tb, deadline - origin + PERIOD)

    # Setup: a + 1 checked first, a + 2 started in the cycle of the demand's last beat
    ahead = [bursts.find(record_address(bank, a + k), first_window.origin + first_window.trigger_cycle)
             for k in (1, 2)]
    demand = bursts.find(record_address(bank, a), accept)
    if not tb.check(None not in ahead and demand is not None, f"bursts of a + 1, a + 2 and a: {ahead}, {demand}"):
        tb.finish()
        return
    beats = [bursts.bursts[number]["last_beat"] for number in ahead + [demand]]
    dut._log.info("last beats of records %d, %d and %d: %s, deadline tick %d", a + 1, a + 2, a, beats, deadline)
    if not tb.check(None not in beats, f"last beats {beats}"):
        tb.finish()
        return
    tb.check(bursts.bursts[ahead[0]]["presented"] < accept and bursts.bursts[ahead[1]]["presented"] < accept,
             "the prefetches of a + 1 and a + 2 were not presented before the trigger")
    tb.check(bursts.bursts[demand]["presented"] >= accept + 4,
             f"demand read presented in cycle {bursts.bursts[demand]['presented']}, trigger in {accept}")
    tb.check(beats[2] - beats[0] == spacing, f"demand last beat {beats[2] - beats[0]} cycles after that of "
                                             f"a + 1, not {spacing}")
    tb.check(beats[0] < beats[1] < beats[2], f"last beats out of order: {beats}")
    tb.check(beats[2] == target, f"demand last beat {deadline - beats[2]} cycles before the deadline tick, "
                                 f"not {margin}")

    # Model
    checks = predict_checks(tb, bank, bursts.bursts, beats[2], [opening, trigger])
    log_checks(dut, checks, bursts.bursts)
    fetch = fetch_outcome(checks, demand, deadline)
    tb.check(fetch == ("ok" if beyond == 0 else "late"),
             f"model: the demand record is {fetch} with its last beat {margin} cycles before the deadline tick")
    tb.check(checks[ahead[1]].start == beats[2], "model: a + 2 does not start in the demand's last beat")
    window = model_window(run, a, False, records[a], lanes, cycle, first, fetch)
    await check_bound_outcome(tb, run, window, fetch)
    tb.finish()


async def prefetch_after_discard_bound(dut, beyond):
    """Record ``q + 1``, prefetched by the late window ``q``, whose last beat
    comes ``beyond`` cycles after the latest one with the checker idle, just
    behind the discarded prefetches of window ``p``."""
    p, q = PREFETCH_FIRST, PREFETCH_SKIPPED
    indexes = (p, p + 1, p + 2, q, q + 1, q + 2, q + 3)
    records = {index: gated_record(index, 16) for index in indexes}
    tb, run, bank, build = await bound_start(dut, records, seed=67)
    bursts = RecordBursts(tb)
    longest = model.longest_check(build)
    spacing = model.latest_idle_last_beat(longest)
    margin = spacing - beyond

    # First window, its prefetches held
    held = Event()
    target_gate = Event()
    tb.memory.read_gate[record_address(bank, p + 1)] = held
    tb.memory.read_gate[record_address(bank, q + 1)] = target_gate
    first_window, opening, lead = await calibrated_window(tb, run, bank, bursts, records, p, seed=1200)

    # Window q, whose demand read waits behind the held prefetches
    origin = tb.timeline.origin
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    lanes = lanes_for(run, bank, records[q], 1201)
    first = schedule_window(run, q, False, lanes, cycle)
    skipped_trigger = model_trigger(tb, bank, origin + cycle, q, first)
    skipped_deadline = skipped_trigger.deadline
    tb.timeline.set_watchdog(3 * run.wait_budget(first_window) + 8000, "late and prefetched windows")
    await wait_until(tb, skipped_deadline - origin + PERIOD)
    skipped = bursts.find(record_address(bank, q), skipped_trigger.cycle)
    checks = predict_checks(tb, bank, bursts.bursts, skipped_deadline, [opening, skipped_trigger])
    fetch = "late" if skipped is None else fetch_outcome(checks, skipped, skipped_deadline)
    tb.check(fetch == "late", f"model: the record of window {q} is {fetch}")
    skipped_window = model_window(run, q, False, records[q], lanes, cycle, first, fetch)

    # RECORD_ERROR of window q cleared, so the last window's own shows
    await tb.write(regs.IRQ_STATUS, regs.IRQ_RECORD_ERROR)

    # Window q + 1 in the first accepted cycle
    cycle = run.trigger_cycle(run.window_end_cycle(skipped_window))
    lanes = lanes_for(run, bank, records[q + 1], 1202)
    first = schedule_window(run, q + 1, False, lanes, cycle)
    accept = origin + cycle
    trigger = model_trigger(tb, bank, accept, q + 1, first)
    deadline = trigger.deadline
    target = deadline - margin
    await run.wait_recorded(skipped_window)
    release_at(tb, held, target - spacing - lead)
    release_at(tb, target_gate, target - lead)
    await wait_until(tb, deadline - origin + PERIOD)

    # Setup: p + 1, p + 2 and q arrive discarded or released, then q + 1
    after = first_window.origin + first_window.trigger_cycle
    ahead = [bursts.find(record_address(bank, p + k), after) for k in (1, 2)]
    prefetched = bursts.find(record_address(bank, q + 1), skipped_trigger.cycle)
    numbers = ahead + [skipped, prefetched]
    if not tb.check(None not in numbers, f"bursts of p + 1, p + 2, q and q + 1: {numbers}"):
        tb.finish()
        return
    beats = [bursts.bursts[number]["last_beat"] for number in numbers]
    dut._log.info("last beats of records %d, %d, %d and %d: %s, deadline tick %d",
                  p + 1, p + 2, q, q + 1, beats, deadline)
    if not tb.check(None not in beats, f"last beats {beats}"):
        tb.finish()
        return
    tb.check(all(bursts.bursts[number]["presented"] < skipped_trigger.cycle for number in ahead),
             "the prefetches of p + 1 and p + 2 were not presented before the trigger of q")
    tb.check(bursts.bursts[prefetched]["presented"] < accept,
             f"read of q + 1 presented in cycle {bursts.bursts[prefetched]['presented']}, "
             f"not before the trigger in {accept}")
    tb.check(beats[3] - beats[0] == spacing, f"last beat of q + 1 {beats[3] - beats[0]} cycles after that of "
                                             f"p + 1, not {spacing}")
    tb.check(beats == sorted(beats) and len(set(beats)) == 4, f"last beats out of order: {beats}")
    tb.check(skipped_deadline < beats[0], "record q arrived before its deadline")
    tb.check(beats[3] == target, f"last beat of q + 1 {deadline - beats[3]} cycles before the deadline tick, "
                                 f"not {margin}")

    # Model
    checks = predict_checks(tb, bank, bursts.bursts, beats[3], [opening, skipped_trigger, trigger])
    log_checks(dut, checks, bursts.bursts)
    fetch = fetch_outcome(checks, prefetched, deadline)
    tb.check(fetch == ("ok" if beyond == 0 else "late"),
             f"model: record q + 1 is {fetch} with its last beat {margin} cycles before the deadline tick")
    tb.check(all(checks[number].start is None for number in ahead + [skipped]),
             "model: a discarded or released record is checked")
    tb.check(checks[prefetched].start == beats[3] + 1, "model: record q + 1 waits for another check")
    window = model_window(run, q + 1, False, records[q + 1], lanes, cycle, first, fetch)
    await check_bound_outcome(tb, run, window, fetch)
    tb.finish()


async def prefetch_interleaved_bound(dut, beyond):
    """Record ``t`` prefetched by the window before, whose last beat comes one
    cycle after that of the wanted record ``t + 1`` and ``beyond`` cycles after
    the latest last beat, with the two bursts interleaved."""
    opening_index = PREFETCH_INTERLEAVED
    t = opening_index + 1
    records = {index: gated_record(index, 16) for index in range(opening_index, opening_index + 4)}
    tb, run, bank, build = await bound_start(dut, records, seed=73, interleaved_reads=True)
    bursts = RecordBursts(tb)
    margin = model.latest_last_beat(build) - beyond

    # First window, its prefetches held
    for index in (t, t + 1):
        tb.reads.hold(record_address(bank, index))
    first_window, opening, _ = await calibrated_window(tb, run, bank, bursts, records, opening_index, seed=1400)

    # Window t binds its outstanding prefetch
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    lanes = lanes_for(run, bank, records[t], 1401)
    first = schedule_window(run, t, False, lanes, cycle)
    origin = tb.timeline.origin
    accept = origin + cycle
    trigger = model_trigger(tb, bank, accept, t, first)
    deadline = trigger.deadline
    target = deadline - margin
    tb.reads.plan(record_address(bank, t + 1), [target - 7, target - 5, target - 3, target - 1])
    tb.reads.plan(record_address(bank, t), [target - 6, target - 4, target - 2, target])
    tb.timeline.set_watchdog(run.wait_budget(first_window) + 8000, "interleaved window")
    await wait_until(tb, deadline - origin + PERIOD)

    # Setup: the beats of t + 1 and t alternate, t + 1 last
    after = first_window.origin + first_window.trigger_cycle
    numbers = [bursts.find(record_address(bank, index), after) for index in (t, t + 1, t + 2)]
    if not tb.check(None not in numbers, f"bursts of t, t + 1 and t + 2: {numbers}"):
        tb.finish()
        return
    bound_burst, ahead_burst, following_burst = (bursts.bursts[number] for number in numbers)
    sent = [tb.reads.burst_at(record_address(bank, index), after) for index in (t, t + 1)]
    dut._log.info("beats of record %d: %s, of record %d: %s, last beat of %d: %s, deadline tick %d",
                  t, sent[0].beats, t + 1, sent[1].beats, t + 2, following_burst["last_beat"], deadline)
    if not tb.check(bound_burst["last_beat"] is not None and ahead_burst["last_beat"] is not None,
                    "a held record was not read by the deadline tick"):
        tb.finish()
        return
    tb.check(bound_burst["id"] != ahead_burst["id"], f"records {t} and {t + 1} share arid {bound_burst['id']}")
    tb.check(bound_burst["presented"] < accept and ahead_burst["presented"] < accept,
             f"reads of records {t} and {t + 1} not presented before the trigger in {accept}")
    tb.check(sent[0].beats == [target - 6, target - 4, target - 2, target]
             and sent[1].beats == [target - 7, target - 5, target - 3, target - 1],
             f"beats of records {t} and {t + 1} not interleaved as planned: {sent[0].beats}, {sent[1].beats}")
    tb.check(bound_burst["last_beat"] == target, f"last beat of record {t} "
                                                 f"{deadline - bound_burst['last_beat']} cycles before the "
                                                 f"deadline tick, not {margin}")

    # Model
    checks = predict_checks(tb, bank, bursts.bursts, target, [opening, trigger])
    log_checks(dut, checks, bursts.bursts)
    fetch = fetch_outcome(checks, numbers[0], deadline)
    tb.check(fetch == ("ok" if beyond == 0 else "late"),
             f"model: record {t} is {fetch} with its last beat {margin} cycles before the deadline tick")
    tb.check(checks[numbers[1]].start == target, f"model: record {t + 1} does not start in the last beat of {t}")
    tb.check(checks[numbers[0]].start == checks[numbers[1]].armed,
             f"model: record {t} does not wait for the check of record {t + 1}")
    if numbers[2] in checks:
        tb.check(checks[numbers[2]].armed < target, f"model: record {t + 2} is still checked at the last beat")
    window = model_window(run, t, False, records[t], lanes, cycle, first, fetch)
    await check_bound_outcome(tb, run, window, fetch)
    tb.finish()


async def prefetch_in_order_bound(dut, ahead, beyond):
    """Record prefetched by the window before, read in order with ``ahead`` (0 or
    1) checks before it, its deciding last beat ``beyond`` cycles after the
    latest one that is armed."""
    if ahead:
        first_index, tx_per_frame = 0, 3
        bound_index, held_index = 2, 1
    else:
        first_index, tx_per_frame = PREFETCH_IDLE, 4096
        bound_index, held_index = PREFETCH_IDLE + 1, PREFETCH_IDLE + 1
    records = {index: gated_record(index, 16) for index in range(first_index, first_index + 3)}
    tb, run, bank, build = await bound_start(dut, records, seed=71 + ahead, tx_per_frame=tx_per_frame)
    bursts = RecordBursts(tb)
    longest = model.longest_check(build)
    spacing = model.latest_idle_last_beat(longest)
    margin = spacing + ahead * longest - beyond

    # First window, its prefetches held
    held = Event()
    tb.memory.read_gate[record_address(bank, held_index)] = held
    first_window, opening, lead = await calibrated_window(tb, run, bank, bursts, records, first_index,
                                                          seed=1300 + ahead)

    # Window that binds the outstanding prefetch
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    lanes = lanes_for(run, bank, records[bound_index], 1301 + ahead)
    first = schedule_window(run, bound_index, False, lanes, cycle)
    origin = tb.timeline.origin
    accept = origin + cycle
    trigger = model_trigger(tb, bank, accept, bound_index, first)
    deadline = trigger.deadline
    target = deadline - margin
    release_at(tb, held, target - lead)
    tb.timeline.set_watchdog(run.wait_budget(first_window) + 8000, "prefetched window")
    await wait_until(tb, deadline - origin + PERIOD)

    # Setup
    after = first_window.origin + first_window.trigger_cycle
    numbers = [bursts.find(record_address(bank, index), after) for index in (held_index, bound_index)]
    if not tb.check(None not in numbers, f"bursts of records {held_index} and {bound_index}: {numbers}"):
        tb.finish()
        return
    held_burst, bound_burst = (bursts.bursts[number] for number in numbers)
    dut._log.info("last beats of records %s: %s, deadline tick %d", sorted({held_index, bound_index}),
                  sorted({held_burst["last_beat"] or -1, bound_burst["last_beat"] or -1}), deadline)
    if not tb.check(held_burst["last_beat"] is not None and bound_burst["last_beat"] is not None,
                    "a held record was not read by the deadline tick"):
        tb.finish()
        return
    tb.check(bound_burst["presented"] < accept, f"read of record {bound_index} presented in cycle "
                                                f"{bound_burst['presented']}, not before the trigger in {accept}")
    tb.check(held_burst["last_beat"] == target, f"last beat of record {held_index} "
                                                f"{deadline - held_burst['last_beat']} cycles before the "
                                                f"deadline tick, not {margin}")
    if ahead:
        tb.check(held_burst["last_beat"] < bound_burst["last_beat"] < held_burst["last_beat"] + spacing,
                 f"last beat of record {bound_index} not while record {held_index} is checked")

    # Model
    until = bound_burst["last_beat"]
    checks = predict_checks(tb, bank, bursts.bursts, until, [opening, trigger])
    log_checks(dut, checks, bursts.bursts)
    fetch = fetch_outcome(checks, numbers[1], deadline)
    tb.check(fetch == ("ok" if beyond == 0 else "late"),
             f"model: record {bound_index} is {fetch} with the deciding last beat {margin} cycles before the tick")
    if ahead:
        tb.check(checks[numbers[1]].start == checks[numbers[0]].armed,
                 f"model: record {bound_index} does not wait for the check of record {held_index}")
    else:
        tb.check(checks[numbers[1]].start == until + 1, f"model: record {bound_index} waits for another check")
    window = model_window(run, bound_index, False, records[bound_index], lanes, cycle, first, fetch)
    await check_bound_outcome(tb, run, window, fetch)
    tb.finish()


@cocotb.test()
async def demand_fetch_at_bound(dut):
    """WINDOW_LEN 256, PITCH 64, F-number 1.0 with every line sine within
    +-16,384, so every record takes the longest check. The first window (index
    5) is triggered with the prefetches of records 6 and 7 held in memory. The
    second, again index 5, fetches its record on demand, and that read queues
    behind both prefetches. The holds are released so that the demand's last
    beat comes 505 cycles (537 on the large build) after that of record 6,
    which the checker takes first, and exactly at the interface's latest
    last beat, 1,008 cycles (1,072) before the deadline tick. Record 7 starts
    its check in the cycle of that beat. The model arms the demand record in
    the cycle of the deadline tick, so the window must be bit-exact, with no
    late count and no RECORD_ERROR."""
    await demand_fetch_bound(dut, beyond=0)


@cocotb.test()
async def demand_fetch_beyond_bound(dut):
    """demand_fetch_at_bound with every release one cycle later. The model arms
    the demand record one cycle after the deadline tick, so the window must be
    skipped: no line written, CNT_REC_LATE 1 and RECORD_ERROR raised."""
    await demand_fetch_bound(dut, beyond=1)


@cocotb.test()
async def prefetch_after_discard_at_bound(dut):
    """WINDOW_LEN 256, PITCH 64, records that take the longest check. Window 20
    is triggered with the prefetch of record 21, and so of 22 behind it,
    held in memory. Window 40 discards both slots, reads its record on
    demand and prefetches 41, all behind the held reads, so it is late.
    Window 41 is triggered in the first accepted cycle and binds the
    outstanding prefetch. The holds are released so that records 21, 22 and
    40 arrive after they were discarded or released, and the last beat of
    record 41 comes 505 cycles (537 on the large build) after that of 21 and
    as many before the deadline tick. The model checks none of the three
    and arms record 41 in the cycle of the tick, so window 41 must be
    bit-exact, CNT_REC_LATE 1 (window 40) and RECORD_ERROR not raised after
    window 40's was cleared."""
    await prefetch_after_discard_bound(dut, beyond=0)


@cocotb.test()
async def prefetch_after_discard_beyond_bound(dut):
    """prefetch_after_discard_at_bound with every release one cycle later. The
    model arms record 41 one cycle after the deadline tick, so window 41 must
    be skipped: no line written, CNT_REC_LATE 2 and RECORD_ERROR raised."""
    await prefetch_after_discard_bound(dut, beyond=1)


@cocotb.test()
async def prefetch_interleaved_at_bound(dut):
    """WINDOW_LEN 256, PITCH 64, records that take the longest check, with the
    record reads answered by the interleaving responder. Window 50 is
    triggered with the prefetches of records 51 and 52 held. Window 51 binds
    the outstanding prefetch of 51 and keeps 52 as its t + 1. The beats of
    the two bursts then alternate, those of 52 in the cycles 7, 5, 3 and 1
    before the last beat of 51, which comes 1,008 cycles (1,072 on the large
    build) before the deadline tick. Record 52 starts its check in that cycle
    and record 51 waits for it. The model arms record 51 in the cycle of the
    tick, so window 51 must be bit-exact with no late count and no
    RECORD_ERROR."""
    await prefetch_interleaved_bound(dut, beyond=0)


@cocotb.test()
async def prefetch_interleaved_beyond_bound(dut):
    """prefetch_interleaved_at_bound with every beat one cycle later: window 51
    is late, CNT_REC_LATE 1 and RECORD_ERROR raised."""
    await prefetch_interleaved_bound(dut, beyond=1)


@cocotb.test()
async def prefetch_idle_at_bound(dut):
    """WINDOW_LEN 256, PITCH 64, records that take the longest check. Window 30
    is triggered with the prefetch of record 31 held in memory (record 32
    behind it), and window 31 binds that outstanding prefetch. The hold is
    released so that the last beat of record 31 comes 505 cycles (537 on the
    large build) before the deadline tick, with the checker idle. The model
    arms it in the cycle of the tick, so window 31 must be bit-exact with no
    late count and no RECORD_ERROR."""
    await prefetch_in_order_bound(dut, ahead=0, beyond=0)


@cocotb.test()
async def prefetch_idle_beyond_bound(dut):
    """prefetch_idle_at_bound one cycle later: window 31 is late, CNT_REC_LATE 1
    and RECORD_ERROR raised."""
    await prefetch_in_order_bound(dut, ahead=0, beyond=1)


@cocotb.test()
async def prefetch_one_ahead_at_bound(dut):
    """TX_PER_FRAME 3, so that every trigger wants all three records and none is
    discarded. Window 0 is triggered with the prefetch of record 1 held in
    memory (record 2 behind it), and window 2 binds the outstanding prefetch
    of record 2 and keeps record 1 as its t + 2. The hold is released so that
    the last beat of record 1 comes 1,009 cycles (1,073 on the large build)
    before the deadline tick. Record 2 arrives while record 1 is checked and
    waits for it. The model arms record 2 in the cycle of the tick, so window
    2 must be bit-exact with no late count and no RECORD_ERROR."""
    await prefetch_in_order_bound(dut, ahead=1, beyond=0)


@cocotb.test()
async def prefetch_one_ahead_beyond_bound(dut):
    """prefetch_one_ahead_at_bound one cycle later: window 2 is late,
    CNT_REC_LATE 1 and RECORD_ERROR raised."""
    await prefetch_in_order_bound(dut, ahead=1, beyond=1)


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_review_cases": ["slot_release_twelve_transmits", "record_inside_deadline", "demand_fetch_at_bound",
                          "demand_fetch_beyond_bound", "prefetch_idle_at_bound", "prefetch_idle_beyond_bound",
                          "prefetch_one_ahead_at_bound", "prefetch_one_ahead_beyond_bound",
                          "prefetch_after_discard_at_bound", "prefetch_after_discard_beyond_bound",
                          "prefetch_interleaved_at_bound", "prefetch_interleaved_beyond_bound"],
    "test_trigger_phase": ["trigger_before_first_tick"],
    "test_missing_outer_streams": ["missing_beat_outer_streams"],
    "test_disable_window_end": ["window_ends_disabled"],
    "test_disabled_trigger": ["trigger_disabled_while_recording"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
