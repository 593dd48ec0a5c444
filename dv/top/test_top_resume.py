# ============================================================================
# test_top_resume.py  Recording schedule of late-waking slices
# ============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import model
from tb import regs, top_build
from tb.monitors import DelayMonitor
from tb.power_monitor import runs_text
from tb.scenario import FRAME_TABLE_BASE, TopRun
from test_top import finish_run, lanes_for, make_bank
from test_top_power import (FLOOR_WAKE, HELD_SLICE, accept_cycle, first_cycle_access, gated_record, publish,
                            schedule_of, slice_slot_cycle, start_gated, tick0_cycle, transmit)

BUILD = "gmb_bf64"
PERIOD = regs.CYCLES_PER_PERIOD
WAKE_PERIOD = model.WAKE_PERIOD
SINE_45 = 23170

# ============================================================================
# Helpers
# ============================================================================


def log_schedule(tb, window, power):
    tb.dut._log.info("tx %d F-number %d/16 W %d PITCH %d: wake samples %s, resume points %s", window.tx_index,
                     window.record.fnumber, power.length, window.bank.pitch, power.wake, power.resume)


def check_schedule(tb, run, monitor, windows=None, end=None):
    """Every window's compute clocks, bank accesses and bank write periods, and
    every slice's recording enable in every cycle from the first trigger to
    ``end``, against the model. Counts C20 for each pause the design makes as
    the model gives it."""
    windows = run.windows if windows is None else windows
    end = tb.timeline.cycle if end is None else end
    if monitor is None:
        tb.check(False, "power monitor not attached, recording schedule not compared")
        return [schedule_of(window, run.build) for window in windows]

    schedules = []
    spans = [[] for _ in range(run.build.slices)]
    for index, window in enumerate(windows):
        power = schedule_of(window, run.build)
        schedules.append(power)
        log_schedule(tb, window, power)
        later = windows[index + 1] if index + 1 < len(windows) else None
        accept, tick0 = accept_cycle(window), tick0_cycle(tb, window)
        next_accept = accept_cycle(later) if later is not None else end
        deadline = window.published if window.published is not None else end
        monitor.check_window(window, power, accept, tick0, next_accept, deadline)
        where = f"tx {window.tx_index} "
        for k, item in enumerate(power.slices):
            monitor.check_write_periods(k, item.write_periods, tick0, accept, next_accept - 1, where)
            spans[k] += [(tick0 + start, tick0 + stop) for start, stop in power.record_runs(k, accept - tick0)]

    for k in range(run.build.slices):
        monitor.compare_enable("record", k, spans[k], accept_cycle(windows[0]), end)
    for window, power in zip(windows, schedules):
        count_pauses(tb, monitor, window, power)
    monitor.finish()
    return schedules


def paused_as_modelled(monitor, tb, window, power, k):
    """The design stopped slice k's recording clock at the tick of period 242
    and started it again at the tick of period R_k."""
    tick0 = tick0_cycle(tb, window)
    runs = monitor.all_runs("record", k)
    stop = any(end == tick0 + PERIOD * WAKE_PERIOD - 1 for _, end in runs)
    restart = any(start == tick0 + PERIOD * power.slices[k].resume for start, _ in runs)
    return stop and restart


def count_pauses(tb, monitor, window, power):
    for k, item in enumerate(power.slices):
        if item.paused and paused_as_modelled(monitor, tb, window, power, k):
            tb.cover[f"C20 slice resumed in phase {item.resume % 8}"] += 1


def check_model_resume(tb, power, want, what):
    tb.check(power.resume == want, f"model resume points {power.resume} for {what}, chosen for {want}")


async def transmit_and_publish(tb, run, tx_index, frame_start, record, bank, seed, cycle=None, **stimulus):
    if cycle is None and run.windows:
        cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    window = run.transmit(tx_index, frame_start, record, lanes_for(run, bank, record, seed), cycle=cycle,
                          **stimulus)
    window.origin = tb.timeline.origin
    window.published = None
    await publish(tb, run, window)
    await run.release()
    return window


# ============================================================================
# 1 Deep wake on the small build
# ============================================================================


@cocotb.test()
async def resume_schedule(dut):
    """A frame of two transmits of W = 2,048 at PITCH 256. The first is the
    worked example of the recording schedule (F-number 1, resume points 505 and
    249 on slices 0, 7 and 1, 6), the second wakes deeper at F-number 2.5625
    (resume points 1730, 1074 and 418). Every record bit-exact, ISSUED equal to
    the model, and per slice the recording enable in every cycle, the periods
    of its bank writes, its compute clock and its bank reads as the model
    schedules them, with no window fault."""
    bank = make_bank(64, 2048, tx_per_frame=2, pitch=256)
    records = [gated_record(0, 16), gated_record(1, 41, degrees=-20)]
    tb, run, monitor = await start_gated(dut, bank, records, seed=71)
    for t, record in enumerate(records):
        await transmit_and_publish(tb, run, t, t == 0, record, bank, 300 + t)
    await finish_run(tb, run)
    if monitor is not None:
        await monitor.check_fault_status(run)

    first, second = check_schedule(tb, run, monitor)
    check_model_resume(tb, first, [505, 249, 0, 0, 0, 0, 249, 505], "the worked example")
    check_model_resume(tb, second, [1730, 1074, 418, 0, 0, 418, 1074, 1730], "F-number 41/16")
    tb.finish()


# ============================================================================
# 2 Deep wake on the large build
# ============================================================================


@cocotb.test()
async def resume_schedule_large(dut):
    """The large build's CI transmit (W = 1,024, F-number 1, PITCH 128), whose
    slices 3 and 12 wake at sample 505 and whose slices 0 to 2 pause, then a
    frame at PITCH 32 committed during it, with transmits at F-numbers 43/16
    and 37/16 that wake slices 1 and 14 at sample 506 and slices 0 and 15 at
    507. Resume points 0, 0 and 243 for these, bit-exact records, ISSUED equal
    to the model and the recording enable, bank writes and compute clocks of
    all sixteen slices as the model schedules them."""
    bank = make_bank(128, 1024, pitch=128)
    deep = make_bank(128, 1024, tx_per_frame=2, pitch=32)
    deep.frame_table = FRAME_TABLE_BASE + 0x1_0000
    first = gated_record(0, 16)
    records = [gated_record(0, 43), gated_record(1, 37, degrees=-20)]
    for record in records:
        failed = model.validate(record, deep, record.tx_index)
        assert not failed, f"record {record.tx_index}: model rules failed {failed}"
    tb, run, monitor = await start_gated(dut, bank, [first], seed=73, large=True)

    window = run.transmit(0, True, first, lanes_for(run, bank, first, 310))
    window.origin = tb.timeline.origin
    window.published = None
    await tb.cycles(PERIOD * 150)
    run.load_frame_table(records, deep.frame_table)
    await run.write_shadow(deep)
    await run.commit()
    await publish(tb, run, window)
    for t, record in enumerate(records):
        await transmit_and_publish(tb, run, t, t == 0, record, deep, 311 + t)
    await finish_run(tb, run)
    if monitor is not None:
        await monitor.check_fault_status(run)

    schedules = check_schedule(tb, run, monitor)
    wakes = [power.wake for power in schedules]
    tb.check(wakes[0][3] == wakes[0][12] == 505 and schedules[0].resume[3] == 0, f"model: CI transmit {wakes[0]}")
    tb.check(wakes[1][1] == wakes[1][14] == 506 and schedules[1].resume[1] == 0, f"model: second {wakes[1]}")
    tb.check(wakes[2][0] == wakes[2][15] == 507 and schedules[2].resume[0] == 243, f"model: third {wakes[2]}")
    tb.finish()


# ============================================================================
# 3 Delay bound at the first issued sample
# ============================================================================


def first_sample_delays(transfers, slice_index):
    """Smallest i - n over the issued channel-lines of a slice at its first
    issued sample, with that sample, from (channel, sample, weight, delays)."""
    issued = [(sample, delays) for channel, sample, weight, delays in transfers
              if channel // 8 == slice_index and weight]
    if not issued:
        return None, None
    first = min(sample for sample, _ in issued)
    return first, min((delay >> 6) - first for sample, delays in issued if sample == first for delay in delays)


def model_first_sample_delay(window, slice_index):
    result = window.result
    members = slice(8 * slice_index, 8 * slice_index + 8)
    issued = result.weights[members] != 0
    first = int(issued.any(axis=0).argmax())
    relative = (result.delays[members, :, first] >> 6) - first
    return first, int(relative[issued[:, first]].min())


@cocotb.test()
async def resume_delay_bound(dut):
    """Two transmits of W = 4,096 at PITCH 434 and F-number 3, steered to +45
    and -45 degrees with four equal line sines, so that the deficit side's
    outer slice (7 at +45, 0 at -45) first issues at sample 3,988 with a
    relative delay of about -220 samples, the most negative that the
    validation rules allow at its first sample on this window length, and
    resumes recording at 3,708. The design's delays are probed: the reached
    relative delay equal to the model's and logged, no window fault,
    bit-exact records, ISSUED and the recording schedule as the model."""
    bank = make_bank(64, 4096, tx_per_frame=2, pitch=434)
    records = [model.make_record(tx_index=0, sine_tx=SINE_45, fnumber=48),
               model.make_record(tx_index=1, sine_tx=-SINE_45, fnumber=48)]
    tb, run, monitor = await start_gated(dut, bank, records, seed=79)
    probe = DelayMonitor.attach(tb)
    tb.check(probe is not None, "delay interface of the slices not found, reached delays not measured")

    reached = []
    for t, (record, deficit) in enumerate(zip(records, (7, 0))):
        if probe is not None:
            probe.transfers.clear()
        window = await transmit_and_publish(tb, run, t, t == 0, record, bank, 320 + t)
        want = model_first_sample_delay(window, deficit)
        got = first_sample_delays(probe.transfers, deficit) if probe is not None else (None, None)
        reached.append((deficit, got, want))
        tb.dut._log.info("tx %d slice %d: first issued sample %s with smallest relative delay %s samples, model "
                         "%d and %d, resume point %d", t, deficit, got[0], got[1], want[0], want[1],
                         schedule_of(window, run.build).resume[deficit])
        tb.check(got == want, f"tx {t} slice {deficit}: first issued sample and relative delay {got}, model {want}")
        tb.check(window.result.fault_samples == 0, f"model: tx {t} has {window.result.fault_samples} faults")
        if probe is not None:
            worst, count, mismatches = probe.check(window)
            tb.check(mismatches == 0, f"tx {t}: {mismatches} probed delays differ from the model")
    await finish_run(tb, run)
    if monitor is not None:
        await monitor.check_fault_status(run)
    schedules = check_schedule(tb, run, monitor)
    for (deficit, _, want), power in zip(reached, schedules):
        tb.check(power.slices[deficit].paused, f"model: slice {deficit} does not pause")
        tb.check(want[1] <= -215, f"model: smallest relative delay {want[1]} at the first sample")
    tb.finish()


# ============================================================================
# 4 Resume in every word phase
# ============================================================================

# F-numbers that put R_k mod 8 of slices 0 and 7 at 0 to 7 with W = 640 and PITCH 16
PHASE_FNUMBERS = (175, 183, 173, 181, 171, 174, 182, 172)


async def resume_in_every_phase(dut, phases):
    bank = make_bank(64, 640, tx_per_frame=len(PHASE_FNUMBERS), pitch=16)
    records = [gated_record(t, fnumber, degrees=8 * t - 30) for t, fnumber in enumerate(PHASE_FNUMBERS)]
    tb, run, monitor = await start_gated(dut, bank, records, seed=83, phases=phases)
    for t, record in enumerate(records):
        await transmit_and_publish(tb, run, t, t == 0, record, bank, 330 + t)
    await finish_run(tb, run)
    if monitor is not None:
        await monitor.check_fault_status(run)

    schedules = check_schedule(tb, run, monitor)
    got = [power.resume[0] % 8 for power in schedules]
    tb.check(got == list(range(8)) and all(power.resume[0] == power.resume[7] for power in schedules),
             f"model: resume phases {got} of slices 0 and 7")
    tb.finish()


@cocotb.test()
async def resume_phases_late(dut):
    """Eight transmits of W = 640 whose slices 0 and 7 resume recording at
    samples 256, 281, 250, 275, 244, 253, 278 and 247, one in each phase
    R_k mod 8 from 0 to 7, with stream 3 (slices 6 and 7) four cycles late:
    every record bit-exact with no stream error, ISSUED and the recording
    schedule of every slice as the model."""
    await resume_in_every_phase(dut, [0, 0, 0, 4])


@cocotb.test()
async def resume_phases_early(dut):
    """The eight transmits of the late case with stream 0 (slices 0 and 1) four
    cycles ahead of the others."""
    await resume_in_every_phase(dut, [0, 4, 4, 4])


# ============================================================================
# 5 Missing beats around a pause
# ============================================================================


def clock_on(monitor, k, cycle):
    return any(start <= cycle <= (cycle if end is None else end) for start, end in monitor.all_runs("record", k))


@cocotb.test()
async def resume_missing_beat(dut):
    """Three transmits of W = 1,024 at PITCH 128 and F-number 2, whose slices 0
    and 7 pause from period 242 to 504 and slices 1 and 6 to 248. The first
    misses the beat of stream 0 at sample 245, which no slice of the stream
    records, and carries an extra beat on stream 0 at sample 246. The second
    misses stream 0 at sample 508 (in periods R_k to R_k + 6 of slice 0) and
    700, and stream 3 at 508. The third has no stream error. CNT_MISSING and
    CNT_EXTRA count every beat, MISSING_SAMPLE is set on all four lines of
    the first two windows only, STREAM_ERROR is raised, and every record is
    bit-exact with ISSUED and the recording schedule as the model."""
    bank = make_bank(64, 1024, tx_per_frame=3, pitch=128)
    records = [gated_record(t, 32, degrees=10 - 12 * t) for t in range(3)]
    stimulus = [{"missing": [(0, 245)], "extra": [(0, 246)]},
                {"missing": [(0, 508), (0, 700), (3, 508)]},
                {}]
    tb, run, monitor = await start_gated(dut, bank, records, seed=89)
    for t, record in enumerate(records):
        await transmit_and_publish(tb, run, t, t == 0, record, bank, 340 + t, **stimulus[t])
    errors = len(tb.errors)
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_STREAM_ERROR)
    extra = await tb.read(regs.extra_address(0))
    tb.check(extra == 1, f"CNT_EXTRA[0] {extra}, one extra beat sent")
    if monitor is not None:
        await monitor.check_fault_status(run)
    for t, window in enumerate(run.windows):
        want = model.MISSING_SAMPLE if t < 2 else 0
        tb.check(len(window.records) == 4 and all(r.status & model.MISSING_SAMPLE == want for r in window.records),
                 f"model: tx {t} line status {[hex(r.status) for r in window.records]}")

    schedules = check_schedule(tb, run, monitor)
    check_model_resume(tb, schedules[0], [505, 249, 0, 0, 0, 0, 249, 505], "the missing-beat windows")
    if monitor is not None and len(tb.errors) == errors:
        first, second = run.windows[:2]
        pause = tick0_cycle(tb, first) + PERIOD * 245
        if not clock_on(monitor, 0, pause) and not clock_on(monitor, 1, pause):
            tb.cover["C21 missing beat in a slice's pause"] += 1
        if paused_as_modelled(monitor, tb, second, schedules[1], 0):
            tb.cover["C21 missing beat after a slice's resume"] += 1
    tb.finish()


# ============================================================================
# 6 Back-to-back windows
# ============================================================================


@cocotb.test()
async def resume_back_to_back(dut):
    """Two windows of W = 1,024 at PITCH 128 with resume points 505 and 249 on
    slices 0, 7 and 1, 6, then 309 on slices 0 and 7 only, so that slices 1
    and 6 record the whole second window after a pause in the first. The
    second trigger comes in the tick cycle of period W + 272 of the first,
    while the first window still drains, so every slice's last recording run
    of the first window joins the first run of the second. Both windows
    bit-exact, ISSUED and every gate enable as the model schedules them. The
    compute clocks of the first window that are still on across the trigger,
    and any that is still on when the second window pauses a slice, are
    counted."""
    bank = make_bank(64, 1024, tx_per_frame=2, pitch=128)
    records = [gated_record(0, 32), gated_record(1, 24, degrees=-15)]
    tb, run, monitor = await start_gated(dut, bank, records, seed=97)

    first = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 350))
    second = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 351),
                      cycle=run.window_end_cycle(first))
    tb.cover["C11 trigger in the cycle recording ends"] += 1
    tb.timeline.set_watchdog(3 * run.wait_budget(first), "two windows")
    await run.wait_published(2 * run.wait_budget(first))
    first.published = second.published = tb.timeline.cycle
    await finish_run(tb, run)
    if monitor is not None:
        await monitor.check_fault_status(run)

    schedules = check_schedule(tb, run, monitor)
    check_model_resume(tb, schedules[0], [505, 249, 0, 0, 0, 0, 249, 505], "the first window")
    check_model_resume(tb, schedules[1], [309, 0, 0, 0, 0, 0, 0, 309], "the second window")
    if monitor is None:
        tb.finish()
        return

    accept, pause = accept_cycle(second), tick0_cycle(tb, second) + PERIOD * WAKE_PERIOD
    across = []
    for k, item in enumerate(schedules[1].slices):
        runs = monitor.runs_from("compute", k, accept_cycle(first), accept - 1)
        if runs and (runs[-1][1] is None or runs[-1][1] >= accept):
            across.append(k)
            tb.cover["C17 compute clock on across the next trigger"] += 1
            tb.check(not item.paused or (runs[-1][1] is not None and runs[-1][1] < pause),
                     f"slice {k}: compute clock of the first window on in the second window's pause")
    tb.dut._log.info("slices whose first-window compute clock runs across the second trigger: %s, last runs %s",
                     across, [runs_text(monitor.runs_from("compute", k, accept_cycle(first), accept - 1)[-1:])
                              for k in across])
    tb.finish()


# ============================================================================
# 7 Reset during a pause
# ============================================================================


async def quiet_window_after_reset(tb, monitor, bank, record, seed, reset_cycle, released):
    """A window from its own trigger after a reset, with no gated clock
    running between the reset and that trigger, checked against the model's
    schedule. Returns the checked windows of check_schedule."""
    run = TopRun(tb)
    await run.configure(bank, [record])
    await run.enable()
    window = transmit(run, record.tx_index, True, record, lanes_for(run, bank, record, seed))
    quiet_end = accept_cycle(window)
    await publish(tb, run, window)
    await finish_run(tb, run)
    if monitor is not None:
        await monitor.check_fault_status(run)
        for k in range(run.build.slices):
            for kind in ("record", "compute"):
                runs = monitor.runs_from(kind, k, reset_cycle, quiet_end)
                tb.check(not runs, f"slice {k} {kind} clock runs {runs_text(runs)} between reset and the next "
                                   f"trigger (released in cycle {released})")
    return check_schedule(tb, run, monitor)


@cocotb.test()
async def resume_reset(dut):
    """Reset at period 300 of a window of W = 1,024 at F-number 2 and PITCH 128,
    while slices 0 and 7 are paused (resume point 505) and slices 1 and 6 have
    resumed at 249. Up to reset every recording enable is as the model gives
    it, from the second reset cycle every enable is low, and in the first
    cycle after reset a register write, a register read and a trigger are
    presented. The trigger is ignored because ENABLE is clear and starts no
    clock. After the block is configured again, a window at F-number 2.5 is
    recorded from its own trigger with its own resume points 701 and 381,
    bit-exact with ISSUED and every gate enable as the model."""
    bank = make_bank(64, 1024, pitch=128)
    record = gated_record(0, 32)
    later = gated_record(0, 40, degrees=-15)
    tb, run, monitor = await start_gated(dut, bank, [record], seed=101)
    timeline = tb.timeline

    first = transmit(run, 0, True, record, lanes_for(run, bank, record, 360))
    power = schedule_of(first, run.build)
    log_schedule(tb, first, power)
    reset_tau = timeline.tick_cycle(first.first_beat + 300) + 4
    reset_cycle = first.origin + reset_tau
    timeline.actions[reset_tau] = lambda: setattr(dut.rst_n, "value", 0)
    timeline.set_watchdog(PERIOD * 400 + 4000, "reset")
    await tb.cycles(reset_cycle - timeline.cycle + 12)
    tb.cover["C13 reset in mid-window"] += 1

    # Recording enables up to reset
    accept, tick0 = accept_cycle(first), tick0_cycle(tb, first)
    paused = []
    for k, item in enumerate(power.slices):
        spans = [(tick0 + start, tick0 + end) for start, end in power.record_runs(k, accept - tick0)]
        if monitor is not None:
            monitor.compare_enable("record", k, spans, accept, reset_cycle - 1, "before reset ")
            if item.paused and item.resume > 300 and not clock_on(monitor, k, reset_cycle - 1) \
                    and clock_on(monitor, k, tick0 + PERIOD * WAKE_PERIOD - 1):
                paused.append(k)
    tb.check(power.resume == [505, 249, 0, 0, 0, 0, 249, 505], f"model resume points {power.resume}")
    tb.dut._log.info("slices paused by the design when reset was asserted: %s", paused)
    if paused == [0, 7]:
        tb.cover["C23 reset while a slice is paused"] += 1

    # First cycle after reset: write, read and trigger
    released = await first_cycle_access(tb, 0x21)
    transmits = await tb.read(regs.CNT_TRANSMITS)
    tb.check(transmits == 0, f"CNT_TRANSMITS {transmits} after the trigger in the first cycle after reset")

    # Next window from its own trigger
    (after,) = await quiet_window_after_reset(tb, monitor, bank, later, 361, reset_cycle, released)
    check_model_resume(tb, after, [701, 381, 0, 0, 0, 0, 381, 701], "the window after reset")
    tb.check(tb.cover["C18 gated clocks running in reset"] > 0, "no reset cycle with every gated clock running")
    tb.finish()


# ============================================================================
# 8 Reset in the cycle of a loss or an abandonment
# ============================================================================

BACKLOG_ENTRIES = 8


def fate_cycles(tb, window, power, k):
    """Cycles in which slice k's read scheduler decides the fate of its
    channel samples, one cycle before each slot."""
    return sorted(slice_slot_cycle(tb, window, n, c) - 1
                  for n in range(power.wake[k], power.length) for c in range(8))


def check_recording_before_reset(tb, run, monitor, windows, reset_cycle):
    if monitor is None:
        return
    spans = [[] for _ in range(run.build.slices)]
    for window in windows:
        power = schedule_of(window, run.build)
        tick0 = tick0_cycle(tb, window)
        for k in range(run.build.slices):
            spans[k] += [(tick0 + start, tick0 + end)
                         for start, end in power.record_runs(k, accept_cycle(window) - tick0)]
    for k in range(run.build.slices):
        monitor.compare_enable("record", k, spans[k], accept_cycle(windows[0]), reset_cycle - 1, "before reset ")


async def window_after_reset(tb, monitor, bank, record, reset_cycle, seed):
    """First-cycle access, then a window from its own trigger, bit-exact and
    gated as the model schedules it, with no clock between reset and that
    trigger and no fault carried over the reset."""
    released = await first_cycle_access(tb, 0x21)
    faults = await tb.read(regs.CNT_WIN_FAULT)
    sticky = await tb.read(regs.STICKY_ERR)
    transmits = await tb.read(regs.CNT_TRANSMITS)
    tb.check((faults, sticky, transmits) == (0, 0, 0),
             f"after reset CNT_WIN_FAULT {faults}, STICKY_ERR 0x{sticky:x}, CNT_TRANSMITS {transmits}")

    await quiet_window_after_reset(tb, monitor, bank, record, seed, reset_cycle, released)
    tb.check(tb.cover["C18 gated clocks running in reset"] > 0, "no reset cycle with every gated clock running")


async def watch_held(tb, k, since, held):
    """Cycles from ``since`` in which slice k's issue stage holds a transfer
    under stop (valid and stop high at the engine input)."""
    part = tb.dut.u_dut.u_top.g_slice[k].u_slice
    clock = RisingEdge(tb.dut.clk)
    while True:
        await clock
        await ReadOnly()
        if tb.timeline.cycle < since:
            continue
        valid, stop = part.eng_valid.value, part.eng_stop.value
        if valid.is_resolvable and stop.is_resolvable and int(valid) and int(stop):
            held.append(tb.timeline.cycle)


@cocotb.test()
async def resume_reset_at_loss(dut):
    """The handover stop of slice 3 is held, as in the lost-transfer power
    case, from the slots of sample W - 13 of a window of W = 512 at F-number
    1. Once the engine input of slice 3 holds a transfer under stop, every
    channel sample due enters the issue backlog, and the ninth finds its
    eight entries full and is lost. Reset is asserted in the cycle in which
    the read scheduler decides that loss, and the stop is released in the
    next cycle. The engine input must hold its transfer in every cycle from
    the first held one to the reset, and up to reset every recording enable
    is as the model gives it. In the first cycle after reset a register
    write, a register read and a trigger are presented, CNT_WIN_FAULT,
    STICKY_ERR and CNT_TRANSMITS then read 0, and a window at F-number 1.5
    from its own trigger is bit-exact, with ISSUED, CNT_WIN_FAULT and every
    gate enable as the model."""
    length = 512
    bank = make_bank(64, length, pitch=64)
    record = gated_record(0, 16)
    later = gated_record(0, 24, degrees=-15)
    tb, run, monitor = await start_gated(dut, bank, [record], seed=103)
    timeline = tb.timeline

    first = transmit(run, 0, True, record, lanes_for(run, bank, record, 370))
    power = schedule_of(first, run.build)
    tb.check(power.wake[HELD_SLICE] == FLOOR_WAKE, f"model: slice {HELD_SLICE} wakes at {power.wake[HELD_SLICE]}")
    fates = fate_cycles(tb, first, power, HELD_SLICE)
    hold_start = slice_slot_cycle(tb, first, length - 13, 0)
    timeline.actions[hold_start - first.origin] = lambda: setattr(dut.hold_handover_stop, "value", 1 << HELD_SLICE)
    timeline.set_watchdog(run.wait_budget(first) + 4000, "loss")

    held = []
    watcher = cocotb.start_soon(watch_held(tb, HELD_SLICE, hold_start, held))
    await tb.cycles(hold_start - timeline.cycle)
    while not held and timeline.cycle < slice_slot_cycle(tb, first, length - 1, 7):
        await tb.cycles(1)
    if not tb.check(held, f"slice {HELD_SLICE}: engine input never held under the stop"):
        watcher.cancel()
        tb.finish()
        return

    # Reset in the cycle of the first loss
    entering = [cycle for cycle in fates if cycle >= held[0]]
    loss_cycle = entering[BACKLOG_ENTRIES]
    reset_tau = loss_cycle - first.origin
    timeline.actions[reset_tau] = lambda: setattr(dut.rst_n, "value", 0)
    timeline.actions[reset_tau + 1] = lambda: setattr(dut.hold_handover_stop, "value", 0)
    await tb.cycles(loss_cycle + 2 - timeline.cycle)
    watcher.cancel()
    tb.cover["C13 reset in mid-window"] += 1
    n, c = divmod(loss_cycle + 1 - slice_slot_cycle(tb, first, 0, 0), 9)
    tb.dut._log.info("stop held from cycle %d, engine input of slice %d held from %d, first loss (sample %d "
                     "channel %d) decided in cycle %d, reset asserted there", hold_start, HELD_SLICE, held[0],
                     n, c, loss_cycle)
    gaps = sorted(set(range(held[0], loss_cycle)) - set(held))
    tb.check(not gaps, f"slice {HELD_SLICE}: engine input not held in cycles {gaps[:4]} before the loss in "
                       f"cycle {loss_cycle}, backlog not full there")
    check_recording_before_reset(tb, run, monitor, [first], loss_cycle)

    await window_after_reset(tb, monitor, bank, later, loss_cycle, 371)
    tb.finish()


@cocotb.test()
async def resume_reset_at_abandon(dut):
    """The abandonment of the power case: two windows of W = 512, the second
    triggered 64 cycles after the earliest acceptance, with the handover stop
    of slice 3 held from the slots of sample 196 of the first window to the
    cycle after its last slot, so slice 3 still holds the first window when
    the second publishes its wake samples. The cycle of the second window's
    wake_valid is taken from that of the first, at the same distance from
    its tick of period 0, and reset is asserted in the cycle before it, in
    which abandon must be high for slice 3 with the first window's
    identifier. Up to reset every recording enable of both windows is as the
    model gives it. After reset the first-cycle access and a clean window
    follow as in the loss case."""
    length = 512
    bank = make_bank(64, length, tx_per_frame=2, pitch=64)
    records = [gated_record(0, 16), gated_record(1, 24, degrees=-15)]
    later = gated_record(0, 24, degrees=5)
    tb, run, monitor = await start_gated(dut, bank, records, seed=107)
    timeline = tb.timeline
    top = dut.u_dut.u_top

    first = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 380))
    second = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 381),
                      cycle=run.trigger_cycle(run.window_end_cycle(first) + 64))
    hold_start = slice_slot_cycle(tb, first, 196, 0)
    last_slot = slice_slot_cycle(tb, first, length - 1, 7)
    timeline.actions[hold_start - first.origin] = lambda: setattr(dut.hold_handover_stop, "value", 1 << HELD_SLICE)
    timeline.actions[last_slot + 1 - first.origin] = lambda: setattr(dut.hold_handover_stop, "value", 0)
    timeline.set_watchdog(run.wait_budget(first) + run.wait_budget(second) + 4000, "abandonment")

    # Publish of the first window
    clock = RisingEdge(dut.clk)
    published = None
    while published is None and timeline.cycle < tick0_cycle(tb, first) + PERIOD * 260:
        await clock
        await ReadOnly()
        if int(top.wake_valid.value):
            published = timeline.cycle
    await clock
    if not tb.check(published is not None, "no wake_valid of the first window by period 260"):
        tb.finish()
        return
    offset = published - tick0_cycle(tb, first)
    abandon_cycle = tick0_cycle(tb, second) + offset - 1
    timeline.actions[abandon_cycle - first.origin] = lambda: setattr(dut.rst_n, "value", 0)

    # Abandonment in the reset cycle
    while timeline.cycle < abandon_cycle:
        await clock
        await ReadOnly()
        if timeline.cycle < abandon_cycle and int(top.abandon.value):
            tb.check(False, f"abandonment in cycle {timeline.cycle}, before the predicted {abandon_cycle}")
    seen = (int(top.abandon.value), int(top.abandon_id.value), int(dut.rst_n.value))
    await clock
    tb.cover["C13 reset in mid-window"] += 1
    tb.dut._log.info("wake_valid of tx 0 in cycle %d (tick 0 + %d), reset in cycle %d: abandon 0x%x window %d, "
                     "rst_n %d", published, offset, abandon_cycle, *seen)
    tb.check(seen[0] >> HELD_SLICE & 1 and seen[1] == first.number % 4 and seen[2] == 0,
             f"cycle {abandon_cycle}: abandon 0x{seen[0]:x} of window {seen[1]} with rst_n {seen[2]}, slice "
             f"{HELD_SLICE} abandoning window {first.number % 4} in reset expected")
    check_recording_before_reset(tb, run, monitor, [first, second], abandon_cycle)

    await window_after_reset(tb, monitor, make_bank(64, length, pitch=64), later, abandon_cycle, 382)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_resume_schedule": ["resume_schedule"],
    "test_resume_schedule_large": ["resume_schedule_large"],
    "test_resume_delay_bound": ["resume_delay_bound"],
    "test_resume_phases": ["resume_phases_late", "resume_phases_early"],
    "test_resume_missing_beat": ["resume_missing_beat"],
    "test_resume_back_to_back": ["resume_back_to_back"],
    "test_resume_reset": ["resume_reset"],
    "test_resume_reset_loss": ["resume_reset_at_loss"],
    "test_resume_reset_abandon": ["resume_reset_at_abandon"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD, builds={"test_resume_schedule_large": "gmb_bf128"})
