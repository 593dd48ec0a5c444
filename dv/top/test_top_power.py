# ============================================================================
# test_top_power.py  Slice clock gating of the small build
# ============================================================================

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

import model
from tb import regs, top_build
from tb.env import Testbench
from tb.power_monitor import PowerMonitor, runs_text
from tb.scenario import TopRun
from tb.stop_monitor import StopMonitor, read_bits
from test_top import finish_run, lanes_for, make_bank

BUILD = "gmb_bf64"
SRAM_LIMIT = 0.3

# ============================================================================
# Helpers
# ============================================================================


LINE_SINE_STEP = 150


def gated_record(tx_index, fnumber, degrees=10, shape=1):
    """Four distinct lines around the transmit axis, so that every line has offsets."""
    axis = model.sine_value(degrees)
    sines = [axis + LINE_SINE_STEP * step for step in (-3, -1, 1, 3)]
    return model.make_record(tx_index=tx_index, sine_tx=axis, sines=sines, fnumber=fnumber, shape=shape)


def schedule_of(window, build):
    return model.window_power(window.record, window.bank, build, window.result, skip=window.skipped)


async def start_gated(dut, bank, records, seed=31, large=None, rejected=(), phases=None):
    """Reset, configure, enable and attach the power monitor."""
    tb = Testbench(dut, large=large, seed=seed, phases=phases)
    await tb.start()
    run = TopRun(tb)
    for record in records:
        failed = model.validate(record, bank, record.tx_index)
        assert bool(failed) == (record.tx_index in rejected), \
            f"record {record.tx_index}: model rules failed {failed}"
    await run.configure(bank, records)
    await run.enable()
    monitor = PowerMonitor.attach(tb)
    if monitor is None:
        tb.finish()
    return tb, run, monitor


def transmit(run, tx_index, frame_start, record, lanes, cycle=None):
    window = run.transmit(tx_index, frame_start, record, lanes, cycle=cycle)
    window.origin = run.tb.timeline.origin
    window.published = None
    return window


def accept_cycle(window):
    return window.origin + window.trigger_cycle


def tick0_cycle(tb, window):
    return window.origin + tb.timeline.tick_cycle(window.first_beat)


async def publish(tb, run, window):
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"tx {window.tx_index}")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    window.published = tb.timeline.cycle


def check_power(tb, run, monitor, windows=None):
    """Every window's gate enables and bank accesses against the model."""
    windows = run.windows if windows is None else windows
    now = tb.timeline.cycle
    schedules = []
    if monitor is None:
        tb.check(False, "power monitor not attached, gate enables not compared")
        return [schedule_of(window, run.build) for window in windows]
    for index, window in enumerate(windows):
        power = schedule_of(window, run.build)
        schedules.append(power)
        later = windows[index + 1] if index + 1 < len(windows) else None
        next_accept = accept_cycle(later) if later is not None else now
        deadline = window.published if window.published is not None else now
        tb.dut._log.info("tx %d F-number %d/16: wake samples %s", window.tx_index, window.record.fnumber,
                         power.wake)
        monitor.check_window(window, power, accept_cycle(window), tick0_cycle(tb, window), next_accept,
                             deadline)
    spans = [[] for _ in range(run.build.slices)]
    for window, power in zip(windows, schedules):
        tick0 = tick0_cycle(tb, window)
        for k in range(run.build.slices):
            spans[k] += [(tick0 + start, tick0 + end)
                         for start, end in power.record_runs(k, accept_cycle(window) - tick0)]
    monitor.check_recording(spans, accept_cycle(windows[0]), now)
    monitor.finish()
    return schedules


def report_figures(tb, run, monitor, window, power, accesses):
    """Clock fractions over the transmit and SRAM accesses per channel and input sample."""
    first, last = accept_cycle(window), window.published
    if monitor is None:
        tb.check(False, "power monitor not attached, clock shares not measured")
        return
    measured = monitor.fractions(first, last)
    span = monitor.slices * (last - first + 1)
    modelled_compute = power.compute_cycles_min / span
    modelled_record = power.record_cycles(accept_cycle(window) - tick0_cycle(tb, window)) / span
    tb.dut._log.info("%s, W = %d, F-number %d/16, %d cycles from trigger to last record: compute clock on "
                     "%.4f of slice-cycles (model at least %.4f), recording clock on %.4f (model %.4f)",
                     run.build.name, power.length, window.record.fnumber, last - first + 1,
                     measured["compute"], modelled_compute, measured["record"], modelled_record)
    inputs = run.build.channels * (power.length + model.READ_LAG)
    rate = accesses / inputs
    tb.dut._log.info("%s SRAM accesses %d over %d channel samples with gating: %.4f per channel per input "
                     "sample (slice banks in the model %.4f, limit %.1f)", run.build.name, accesses, inputs,
                     rate, power.sram_accesses / inputs, SRAM_LIMIT)
    tb.check(accesses > 0, "no SRAM access counted")
    tb.check(rate <= SRAM_LIMIT, f"{rate:.4f} SRAM accesses per channel per input sample")


# ============================================================================
# 1 Deep wake
# ============================================================================


@cocotb.test()
async def deep_wake(dut):
    """One transmit of W = 1,024 at F-number 3 (PITCH 64), so the slices wake at
    samples 573, 381, 189 and 16 from the array edge inwards (the centre slices at
    the four-line depth floor): every record
    bit-exact, ISSUED equal to the model, and for every slice the recording
    clock from the cycle after the trigger to slot 1 of period W + 272, the
    compute clock from the tick of period w_k + 242 to the handover of sample
    W - 1, and its bank reads and writes equal to the model's."""
    bank = make_bank(64, 1024, pitch=64)
    record = gated_record(0, 48)
    tb, run, monitor = await start_gated(dut, bank, [record])
    window = transmit(run, 0, True, record, lanes_for(run, bank, record, 3))
    await publish(tb, run, window)
    await finish_run(tb, run)

    (power,) = check_power(tb, run, monitor)
    tb.check(power.wake == [573, 381, 189, 16, 16, 189, 381, 573], f"model wake samples {power.wake}")
    tb.cover["C15 slice woken mid-window"] += sum(1 for w in power.wake if 0 < w < model.NEVER_WAKE)
    tb.finish()


# ============================================================================
# 2 Dead slice
# ============================================================================


@cocotb.test()
async def dead_slice(dut):
    """The dead mask kills channels 16 to 23, every channel of slice 2: slice 2
    never enables its compute clock, stops its recording clock from the tick
    of period 242 to the fall of recording and its banks see no access, the
    other slices follow the model's wake schedule, and every record is
    bit-exact with ISSUED equal to the model. A second transmit, whose record
    steers beyond 45 degrees and is rejected, wakes no slice, reads no bank
    and stops every recording clock from the tick of period 242."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=64)
    bank.dead[16:24] = True
    records = [gated_record(0, 16), gated_record(1, 16, degrees=50)]
    tb, run, monitor = await start_gated(dut, bank, records, rejected=(1,))
    window = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 5))
    await publish(tb, run, window)
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    skipped = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 6), cycle=cycle)
    await publish(tb, run, skipped)
    await tb.cycles(9 * 40)
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)

    power, skipped_power = check_power(tb, run, monitor)
    tb.check(skipped.skip == "reject" and skipped_power.wake == [model.NEVER_WAKE] * 8,
             f"model: second window skip {skipped.skip}, wake samples {skipped_power.wake}")
    if not monitor.runs_from("compute", 0, accept_cycle(skipped), tb.timeline.cycle):
        tb.cover["C16 slice never woken in a skipped window"] += 1
    tb.check(power.wake[2] == model.NEVER_WAKE and power.slices[2].writes == 0,
             f"model: slice 2 wakes at {power.wake[2]} with {power.slices[2].writes} writes")
    if tb.check(monitor.enabled_cycles("compute", 2, accept_cycle(window), window.published) == 0,
                "slice 2 compute clock enabled"):
        tb.cover["C16 slice never woken by the dead mask"] += 1
    tb.finish()


# ============================================================================
# 3 Drain and the next trigger
# ============================================================================


@cocotb.test()
async def trigger_after_gated_window(dut):
    """Two windows of W = 512 with F-numbers 3 and 1.5. The first leaves slices 0
    and 7 asleep (f_k at or past W), so their recording clocks stop from the
    tick of period 242, and wakes slices 1, 2, 5 and 6 late. The
    second trigger arrives in the cycle of the tick of period W + 272 of the
    first, the earliest accepted cycle, while the first window drains: both
    windows bit-exact, ISSUED equal to the model, no sample lost, and the gate
    enables of both windows as the model schedules them."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=64)
    records = [gated_record(0, 48), gated_record(1, 24, degrees=-15)]
    tb, run, monitor = await start_gated(dut, bank, records)

    first = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 11))
    second = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 12),
                      cycle=run.window_end_cycle(first))
    tb.cover["C11 trigger in the cycle recording ends"] += 1
    tb.timeline.set_watchdog(3 * run.wait_budget(first), "two windows")
    await run.wait_published(2 * run.wait_budget(first))
    first.published = second.published = tb.timeline.cycle
    await finish_run(tb, run)

    schedules = check_power(tb, run, monitor)
    tb.check(schedules[0].wake[0] == schedules[0].wake[7] == model.NEVER_WAKE,
             f"model: first window wakes {schedules[0].wake}")
    tb.check(schedules[1].wake != schedules[0].wake, "model: both windows share one schedule")
    for k in (0, 7):
        if not monitor.runs_from("compute", k, accept_cycle(first), accept_cycle(second) - 1):
            tb.cover["C16 slice never woken past the window"] += 1

    # Drain of the first window against the second window's recording clock
    drain = [monitor.runs_from("compute", k, accept_cycle(first), accept_cycle(second) - 1)
             for k in range(run.build.slices)]
    late = [k for k, runs in enumerate(drain) if runs and runs[0][1] is not None
            and runs[0][1] >= accept_cycle(second)]
    tb.dut._log.info("slices still draining the first window when the second is accepted: %s", late)
    tb.cover["C17 compute clock on across the next trigger"] += len(late)
    tb.finish()


# ============================================================================
# 4 Reset with slices gated
# ============================================================================


async def first_cycle_access(tb, irq_enable):
    """First-cycle write of IRQ_ENABLE and read of ID after reset. Returns the stream origin of the release."""
    return await tb.first_cycle_access(regs.IRQ_ENABLE, irq_enable, regs.ID, regs.ID_VALUE)


@cocotb.test()
async def reset_with_gated_slices(dut):
    """Reset asserted at period 300 of a window of W = 1,024 at F-number 3, while
    slices 0 to 2 and 5 to 7 are still asleep and 3 and 4 compute: from the
    second cycle of reset every gate enable is low and every gated clock still
    pulses, the window's clocks end where reset starts, and no enable is high
    in the first cycle after reset, in which a
    register write, a register read and a trigger are presented (the trigger is
    ignored because ENABLE is clear, and no clock turns on for it). A new
    transmit after reconfiguration is bit-exact and gated as the model
    schedules it."""
    bank = make_bank(64, 1024, pitch=64)
    record = gated_record(0, 48)
    tb, run, monitor = await start_gated(dut, bank, [record])
    timeline = tb.timeline

    first = transmit(run, 0, True, record, lanes_for(run, bank, record, 21))
    power = schedule_of(first, run.build)
    reset_tau = timeline.tick_cycle(first.first_beat + 300) + 4
    reset_cycle = first.origin + reset_tau
    timeline.actions[reset_tau] = lambda: setattr(dut.rst_n, "value", 0)
    timeline.set_watchdog(9 * 400 + 4000, "reset")
    await tb.cycles(reset_cycle - timeline.cycle + 12)
    tb.cover["C13 reset in mid-window"] += 1

    # The first window up to reset
    accept, tick0 = accept_cycle(first), tick0_cycle(tb, first)
    for k, expected in enumerate(power.slices):
        record_runs = monitor.runs_from("record", k, accept, reset_cycle)
        want = [(tick0 + start, min(tick0 + end, reset_cycle - 1))
                for start, end in power.record_runs(k, accept - tick0) if tick0 + start < reset_cycle]
        tb.check(record_runs == want, f"slice {k}: recording clock runs {runs_text(record_runs)} before reset, "
                                      f"model {want}")
        compute_runs = monitor.runs_from("compute", k, accept, reset_cycle)
        want = []
        if expected.awake and tick0 + expected.compute_first < reset_cycle:
            want = [(tick0 + expected.compute_first, reset_cycle - 1)]
        tb.check(compute_runs == want, f"slice {k}: compute clock runs {runs_text(compute_runs)} before reset, "
                                       f"model {want} (wake sample {expected.wake})")
    asleep = [k for k, item in enumerate(power.slices)
              if not item.awake or tick0 + item.compute_first >= reset_cycle]
    tb.check(asleep == [0, 1, 2, 5, 6, 7], f"model: slices {asleep} asleep at reset")

    # First cycle after reset: write, read and trigger
    released = await first_cycle_access(tb, 0x21)
    enable = await tb.read(regs.IRQ_ENABLE)
    tb.check(enable == 0x21, f"IRQ_ENABLE 0x{enable:x} after the first-cycle write")

    # Fresh run, then no clock may have run between reset and its trigger
    run = TopRun(tb)
    await run.configure(bank, [record])
    await run.enable()
    window = transmit(run, 0, True, record, lanes_for(run, bank, record, 22))
    quiet_end = accept_cycle(window)
    await publish(tb, run, window)
    await finish_run(tb, run)
    for k in range(run.build.slices):
        for kind in ("record", "compute"):
            runs = monitor.runs_from(kind, k, reset_cycle, quiet_end)
            tb.check(not runs, f"slice {k} {kind} clock runs {runs_text(runs)} between reset and the next trigger "
                               f"(released in cycle {released})")
    check_power(tb, run, monitor)
    tb.check(tb.cover["C18 gated clocks running in reset"] > 0, "no reset cycle with every gated clock running")
    tb.finish()


# ============================================================================
# 5 Lost transfers
# ============================================================================

HELD_SLICE = 3
# A centre slice of a four-line bank wakes 16 samples before the depth floor
FLOOR_WAKE = 16
HELD_PERIODS = 12
RELEASE_PERIODS = 4

# Channel samples of one slice that find room while its handover is stopped:
# eight in the issue backlog, seven in the issue register and the six engine
# stages, and three samples in the accumulator and its queue of two.
ABSORBED = 8 + 7 + 3 * 8

# A channel sample that leaves the read scheduler reaches the handover eight
# cycles later (design specification, section Wake schedule).
HANDOVER_LATENCY = 8


async def watch_stops(tb, slices, last_stop):
    """Last cycle in which each slice's handover was held, valid and stopped."""
    top = tb.dut.u_dut.u_top
    clock = RisingEdge(tb.dut.clk)
    while True:
        await clock
        await ReadOnly()
        stops = read_bits(top.handover_stop, slices)
        valids = read_bits(top.handover_valid, slices)
        for k in range(slices):
            if stops[k] and valids[k]:
                last_stop[k] = tb.timeline.cycle


@cocotb.test()
async def lost_transfer_recovery(dut):
    """The handover stop of slice 3 is held at its cascade node from the slots
    of sample W - 13 of a window of W = 512 to four periods after the last
    sample's slots. The chain stops behind it, so every woken slice overflows
    its issue backlog, slice 3 by far more channel samples than find room,
    channel 7 of the last sample included. The faults are counted within the
    channel samples due under the stop, no tag mismatch is flagged, every
    record of the window carries WINDOW_FAULT, and every slice's compute clock
    stops in the cycle of its last handover, no later than N + 8 cycles after
    its last held handover with N at most eight plus the slice's channel
    samples due under the stop. A second window is then bit-exact, ISSUED grows by the
    model's count, and its clocks are gated as the model schedules them."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=64)
    records = [gated_record(0, 16), gated_record(1, 24, degrees=-15)]
    tb, run, monitor = await start_gated(dut, bank, records)
    timeline = tb.timeline
    slices = run.build.slices
    length = bank.window

    first = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 51))
    power = schedule_of(first, run.build)
    tick0 = tick0_cycle(tb, first)

    def slot_cycle(sample, channel):
        return tick0 + 9 * (sample + model.READ_LAG) + channel

    hold_start = slot_cycle(length - 1 - HELD_PERIODS, 0)
    last_slot = slot_cycle(length - 1, 7)
    hold_end = last_slot + 9 * RELEASE_PERIODS

    def hold(mask):
        dut.hold_handover_stop.value = mask

    timeline.actions[hold_start - first.origin] = lambda: hold(1 << HELD_SLICE)
    timeline.actions[hold_end - first.origin] = lambda: hold(0)

    # Channel samples of each slice due from the hold on, with a period of margin
    due = []
    for k, item in enumerate(power.slices):
        count = 0
        if item.awake:
            count = sum(1 for n in range(power.wake[k], length) for c in range(8)
                        if slot_cycle(n, c) >= hold_start - 9)
        due.append(count)
    held_due = sum(1 for c in range(8) for n in range(power.wake[HELD_SLICE], length)
                   if hold_start <= slot_cycle(n, c) <= last_slot)
    tb.check(power.slices[HELD_SLICE].awake and held_due > ABSORBED,
             f"model: slice {HELD_SLICE} wakes at {power.wake[HELD_SLICE]}, {held_due} channel samples due "
             f"under the stop, more than {ABSORBED} needed to lose channel 7 of the last sample")

    last_stop = [None] * slices
    watcher = cocotb.start_soon(watch_stops(tb, slices, last_stop))
    await publish(tb, run, first)
    watcher.cancel()
    issued_first = await tb.read_issued()

    cycle = run.trigger_cycle(timeline.stream_cycle() + 64)
    second = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 52), cycle=cycle)
    await publish(tb, run, second)

    # Faults of the first window
    faults = await tb.read(regs.CNT_WIN_FAULT)
    tb.check(held_due - ABSORBED <= faults <= sum(due),
             f"CNT_WIN_FAULT {faults}, at least {held_due - ABSORBED} lost on slice {HELD_SLICE} and at "
             f"most {sum(due)} channel samples due under the stop")
    sticky = await tb.read(regs.STICKY_ERR)
    tb.check(sticky == regs.STICKY_WINDOW_FAULT, f"STICKY_ERR 0x{sticky:x}, window fault alone expected")
    for expected in first.records:
        got = run.ring.read_slot(expected.slot)
        where = f"tx 0 line {expected.line} slot {expected.slot}"
        if tb.check(run.ring.header_written(expected.slot), f"{where}: header never written"):
            tb.check((got.tx_index, got.line, got.length) == (0, expected.line, expected.length),
                     f"{where}: header tx {got.tx_index} line {got.line} length {got.length}")
            tb.check(got.status == expected.status | regs.ST_WINDOW_FAULT,
                     f"{where}: status 0x{got.status:x}, model 0x{expected.status:x} with WINDOW_FAULT")

    # Compute clock of the first window against the bound after the last stop
    accept, next_accept = accept_cycle(first), accept_cycle(second)
    for k, item in enumerate(power.slices):
        runs = monitor.runs_from("compute", k, accept, next_accept - 1)
        if not item.awake:
            tb.check(not runs, f"tx 0 slice {k}: compute clock runs {runs_text(runs)}, model never wakes")
            continue
        if not tb.check(len(runs) == 1 and runs[0][1] is not None,
                        f"tx 0 slice {k}: compute clock runs {runs_text(runs)}, one closed run expected"):
            continue
        start, end = runs[0]
        tb.check(start == tick0 + item.compute_first,
                 f"tx 0 slice {k}: compute clock from cycle {start}, model {tick0 + item.compute_first}")
        handover = [c for c, sample in monitor.handovers[k] if start <= c <= end and sample == length - 1]
        tb.check(handover and handover[-1] == end,
                 f"tx 0 slice {k}: compute clock stops in cycle {end}, handover of sample {length - 1} in "
                 f"{handover[-3:]}")
        if not tb.check(last_stop[k] is not None and last_stop[k] > last_slot,
                        f"tx 0 slice {k}: last stop in cycle {last_stop[k]}, not after the last slot {last_slot}"):
            continue
        bound = last_stop[k] + 1 + 8 + due[k] + HANDOVER_LATENCY
        tb.check(end <= bound, f"tx 0 slice {k}: compute clock on until cycle {end}, bound {bound} from the "
                               f"last stop in cycle {last_stop[k]} and {due[k]} channel samples due under it")
        tb.dut._log.info("tx 0 slice %d: last stop in cycle %d, last handover in cycle %d, bound %d", k,
                         last_stop[k], end, bound)

    # The second window clean
    checked = run.check_records(windows=[second])
    tb.check(checked == len(second.records), f"{checked} records of tx 1 compared")
    issued = await tb.read_issued()
    tb.check(issued - issued_first == second.issued,
             f"ISSUED grew by {issued - issued_first} over tx 1, model {second.issued}")
    tb.check(issued_first <= first.issued, f"ISSUED {issued_first} after tx 0, model without loss {first.issued}")
    run.block.counters["issued"] = issued
    await run.check_counters(extra={regs.CNT_WIN_FAULT: faults})
    status = await tb.check_irq_level()
    want = regs.IRQ_RECORD_DONE | regs.IRQ_FAULT
    tb.check(status & regs.IRQ_ALL == want, f"IRQ_STATUS 0x{status:x}, expected 0x{want:x}")
    check_power(tb, run, monitor, windows=[second])
    tb.finish()


# ============================================================================
# 6 Abandoned windows
# ============================================================================

# Cycles from the publish of a window's wake samples to its first tokens at
# the head: the pace of sample 0 starts at the tick of period 274.
PACE_AFTER_PUBLISH = 9 * (model.READ_LAG + 2 - 241)


async def watch_publish(tb, slices, log):
    """Cycles of every wake_valid pulse and every abandonment with its slices and window."""
    top = tb.dut.u_dut.u_top
    clock = RisingEdge(tb.dut.clk)
    while True:
        await clock
        await ReadOnly()
        if int(top.wake_valid.value):
            log["wake_valid"].append(tb.timeline.cycle)
        mask = int(top.abandon.value)
        if mask:
            log["abandon"].append((tb.timeline.cycle, mask, int(top.abandon_id.value)))


def slice_slot_cycle(tb, window, sample, channel):
    return tick0_cycle(tb, window) + 9 * (sample + model.READ_LAG) + channel


def check_compute_ends(tb, monitor, slices, first, last, length, abandons):
    """Every compute-clock run that starts in cycles first to last has ended,
    either in the cycle of a handover of sample W - 1 or in the cycle of an
    abandonment of that slice."""
    ends = 0
    for k in range(slices):
        abandoned = {cycle for cycle, mask, _ in abandons if mask >> k & 1}
        for start, end in monitor.runs_from("compute", k, first, last):
            if not tb.check(end is not None, f"slice {k}: compute clock on since cycle {start}"):
                continue
            handover = [c for c, sample in monitor.handovers[k] if start <= c <= end and sample == length - 1]
            tb.check((handover and handover[-1] == end) or end in abandoned,
                     f"slice {k}: compute run {start} to {end} ends with neither a last handover nor an "
                     f"abandonment (handovers {handover[-2:]}, abandonments {sorted(abandoned)})")
            ends += 1
    return ends


async def run_windows(tb, run, windows, read_before):
    """Run every scheduled window to its last record. ISSUED is read at period
    250 of the window read_before, after any abandonment of the window before
    it and before it issues anything."""
    timeline = tb.timeline
    budget = sum(run.wait_budget(window) for window in windows) + 4000
    timeline.set_watchdog(budget, f"{len(windows)} windows")
    await tb.cycles(tick0_cycle(tb, read_before) + 9 * 250 - timeline.cycle)
    issued = await tb.read_issued()
    await run.wait_recorded(windows[-1])
    await run.wait_published(budget)
    for window in windows:
        window.published = timeline.cycle
    return issued


def check_faulted(tb, run, window):
    """Every record of a window written, with WINDOW_FAULT added to the model's status."""
    for expected in window.records:
        got = run.ring.read_slot(expected.slot)
        where = f"tx {window.tx_index} line {expected.line} slot {expected.slot}"
        if tb.check(run.ring.header_written(expected.slot), f"{where}: header never written"):
            tb.check((got.tx_index, got.line, got.length) == (window.tx_index, expected.line, expected.length),
                     f"{where}: header tx {got.tx_index} line {got.line} length {got.length}")
            tb.check(got.status == expected.status | regs.ST_WINDOW_FAULT,
                     f"{where}: status 0x{got.status:x}, model 0x{expected.status:x} with WINDOW_FAULT")


@cocotb.test()
async def abandon_after_stop(dut):
    """Three windows of W = 512, each triggered 64 cycles after the earliest
    acceptance. The handover stop of slice 3 is held from the slots of sample
    196 of the first window to the cycle after its last slot. The chain stops
    behind it, every woken slice loses the rest of the window, and slice 3
    has at least 8 x 316 - 39 lost channel samples when the stop ends. They
    leave at one per cycle, and there are more of them than cycles from the
    last slot to the publish of the second window, so slice 3 still holds
    the first window there, abandons it in the cycle before wake_valid, and
    its compute clock stops in that cycle. Its node takes one sample per
    eight lost ones, so with fewer than 594 left at the publish the first
    window's remaining tokens leave the head at one per cycle before the
    second window's pace begins 297 cycles after the publish. The first
    window carries WINDOW_FAULT, no tag mismatch is flagged, CNT_WIN_FAULT
    lies between the losses of slice 3 plus one abandonment and every
    channel sample due under the stop plus one abandonment per slice, and
    the second and third windows are bit-exact, with ISSUED growing by the
    model's count and their clocks gated as the model schedules them."""
    length = 512
    first_held = 196
    bank = make_bank(64, length, tx_per_frame=3, pitch=64)
    records = [gated_record(0, 16), gated_record(1, 24, degrees=-15), gated_record(2, 16, degrees=5)]
    tb, run, monitor = await start_gated(dut, bank, records)
    timeline = tb.timeline
    slices = run.build.slices

    first = transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 61))
    power = schedule_of(first, run.build)
    second = transmit(run, 1, False, records[1], lanes_for(run, bank, records[1], 62),
                      cycle=run.trigger_cycle(run.window_end_cycle(first) + 64))
    third = transmit(run, 2, False, records[2], lanes_for(run, bank, records[2], 63),
                     cycle=run.trigger_cycle(run.window_end_cycle(second) + 64))
    windows = [first, second, third]

    hold_start = slice_slot_cycle(tb, first, first_held, 0)
    last_slot = slice_slot_cycle(tb, first, length - 1, 7)
    timeline.actions[hold_start - first.origin] = lambda: setattr(dut.hold_handover_stop, "value", 1 << HELD_SLICE)
    timeline.actions[last_slot + 1 - first.origin] = lambda: setattr(dut.hold_handover_stop, "value", 0)

    due = [0] * slices
    for k, item in enumerate(power.slices):
        if item.awake:
            due[k] = sum(1 for n in range(power.wake[k], length) for c in range(8)
                         if slice_slot_cycle(tb, first, n, c) >= hold_start - 9)
    held_due = sum(1 for n in range(power.wake[HELD_SLICE], length) for c in range(8)
                   if hold_start <= slice_slot_cycle(tb, first, n, c) <= last_slot)
    publish_bound = tick0_cycle(tb, second) + 9 * 241
    left = held_due - ABSORBED - (publish_bound + 9 - last_slot)
    tb.check(power.wake[HELD_SLICE] == FLOOR_WAKE and 0 < left and left // 2 < PACE_AFTER_PUBLISH,
             f"model: slice {HELD_SLICE} wakes at {power.wake[HELD_SLICE]}, {held_due} channel samples due "
             f"under the stop, at least {left} lost ones left at the publish of tx 1")

    log = {"wake_valid": [], "abandon": []}
    last_stop = [None] * slices
    watchers = [cocotb.start_soon(watch_publish(tb, slices, log)),
                cocotb.start_soon(watch_stops(tb, slices, last_stop))]
    issued_first = await run_windows(tb, run, windows, second)
    for watcher in watchers:
        watcher.cancel()

    # The abandonment at the publish of the second window
    publishes = [cycle for cycle in log["wake_valid"] if cycle > tick0_cycle(tb, second)]
    abandons = log["abandon"]
    if tb.check(publishes and abandons, f"publishes {publishes}, abandonments {abandons}"):
        cycle, mask, window_id = abandons[0]
        tb.check(cycle == publishes[0] - 1, f"abandonment in cycle {cycle}, wake_valid of tx 1 in {publishes[0]}")
        tb.check(mask >> HELD_SLICE & 1, f"slices 0x{mask:x} abandon, slice {HELD_SLICE} not among them")
        tb.check(window_id == first.number % 4, f"abandoned window {window_id}, tx 0 has {first.number % 4}")
        tb.check(len(abandons) == 1, f"abandonments {abandons}")
    abandoned = sum(bin(mask).count("1") for _, mask, _ in abandons)

    faults = await tb.read(regs.CNT_WIN_FAULT)
    low, high = held_due - ABSORBED + 1, sum(due) + abandoned
    tb.check(low <= faults <= high, f"CNT_WIN_FAULT {faults}, expected {low} to {high}")
    sticky = await tb.read(regs.STICKY_ERR)
    tb.check(sticky == regs.STICKY_WINDOW_FAULT, f"STICKY_ERR 0x{sticky:x}, window fault alone expected")
    check_faulted(tb, run, first)
    ends = check_compute_ends(tb, monitor, slices, accept_cycle(first), accept_cycle(second) - 1, length,
                              abandons)
    tb.check(ends == sum(item.awake for item in power.slices), f"{ends} compute runs of tx 0")

    # A slice that drained the first window did so within the bound after its last stop
    for k, item in enumerate(power.slices):
        runs = monitor.runs_from("compute", k, accept_cycle(first), accept_cycle(second) - 1)
        if not item.awake or len(runs) != 1 or runs[0][1] is None or last_stop[k] is None:
            continue
        end = runs[0][1]
        if any(cycle == end and mask >> k & 1 for cycle, mask, _ in abandons):
            continue
        bound = max(last_stop[k] + 1, last_slot + 1) + 8 + due[k] + HANDOVER_LATENCY
        tb.check(end <= bound, f"tx 0 slice {k}: compute clock on until cycle {end}, bound {bound}")

    checked = run.check_records(windows=[second, third])
    tb.check(checked == len(second.records) + len(third.records), f"{checked} records of tx 1 and 2 compared")
    issued = await tb.read_issued()
    tb.check(issued - issued_first == second.issued + third.issued,
             f"ISSUED grew by {issued - issued_first} over tx 1 and 2, model {second.issued + third.issued}")
    tb.check(issued_first <= first.issued, f"ISSUED {issued_first} after tx 0, model without loss {first.issued}")
    run.block.counters["issued"] = issued
    await run.check_counters(extra={regs.CNT_WIN_FAULT: faults})
    check_power(tb, run, monitor, windows=[second, third])
    tb.finish()


@cocotb.test()
async def stop_over_windows(dut):
    """Five windows of W = 256, each triggered 64 cycles after the earliest
    acceptance. The handover stop of slice 3 is held from the slots of sample
    0 of the first window to the cycle after the last slot of the second,
    about 7,100 cycles. Both windows lose transfers in every woken slice and
    carry WINDOW_FAULT, and each slice that still holds one of them at the
    next publish abandons it there, so no slice ever holds two windows and
    every compute run ends with a last handover or an abandonment. The first
    windows after the stop can still fault while the chain carries the older
    tokens, so each of the last three is either bit-exact with the model's
    status or carries WINDOW_FAULT on every record, and the last one is
    bit-exact. No tag mismatch is flagged, and every record of every window
    is written."""
    length = 256
    count = 5
    bank = make_bank(64, length, tx_per_frame=count, pitch=64)
    records = [gated_record(index, 16, degrees=(10, -15, 5, 20, -5)[index]) for index in range(count)]
    tb, run, monitor = await start_gated(dut, bank, records)
    timeline = tb.timeline
    slices = run.build.slices

    windows = [transmit(run, 0, True, records[0], lanes_for(run, bank, records[0], 71))]
    for index in range(1, count):
        windows.append(transmit(run, index, False, records[index], lanes_for(run, bank, records[index], 71 + index),
                                cycle=run.trigger_cycle(run.window_end_cycle(windows[-1]) + 64)))
    hold_start = slice_slot_cycle(tb, windows[0], 0, 0)
    hold_end = slice_slot_cycle(tb, windows[1], length - 1, 7) + 1
    origin = windows[0].origin
    timeline.actions[hold_start - origin] = lambda: setattr(dut.hold_handover_stop, "value", 1 << HELD_SLICE)
    timeline.actions[hold_end - origin] = lambda: setattr(dut.hold_handover_stop, "value", 0)
    schedules = [schedule_of(window, run.build) for window in windows]
    tb.check(schedules[0].wake[HELD_SLICE] == FLOOR_WAKE, f"model: slice {HELD_SLICE} wakes at {schedules[0].wake}")

    log = {"wake_valid": [], "abandon": []}
    watcher = cocotb.start_soon(watch_publish(tb, slices, log))
    issued_before = await run_windows(tb, run, windows, windows[-1])
    issued = await tb.read_issued()
    watcher.cancel()

    abandons = log["abandon"]
    for cycle, mask, window_id in abandons:
        tb.check(cycle + 1 in log["wake_valid"], f"abandonment of slices 0x{mask:x} in cycle {cycle}, "
                                                 f"not before a wake_valid")
    held = [window_id for _, mask, window_id in abandons if mask >> HELD_SLICE & 1]
    tb.check(windows[0].number % 4 in held, f"slice {HELD_SLICE} abandoned windows {held}, not tx 0")

    sticky = await tb.read(regs.STICKY_ERR)
    tb.check(sticky == regs.STICKY_WINDOW_FAULT, f"STICKY_ERR 0x{sticky:x}, window fault alone expected")
    for window in windows[:2]:
        check_faulted(tb, run, window)
    clean = []
    for window in windows[2:]:
        statuses = [run.ring.read_slot(expected.slot).status for expected in window.records]
        if any(status & regs.ST_WINDOW_FAULT for status in statuses):
            check_faulted(tb, run, window)
        else:
            clean.append(window)
            checked = run.check_records(windows=[window])
            tb.check(checked == len(window.records), f"{checked} records of tx {window.tx_index} compared")
    tb.check(windows[-1] in clean, "the last window carries WINDOW_FAULT")
    tb.dut._log.info("windows clean after the stop: %s, abandonments %s",
                     [window.tx_index for window in clean], abandons)
    last = windows[-1]
    tb.check(issued - issued_before == last.issued,
             f"ISSUED grew by {issued - issued_before} over the last window, model {last.issued}")

    ends = check_compute_ends(tb, monitor, slices, accept_cycle(windows[0]), timeline.cycle, length, abandons)
    woken = sum(item.awake for power in schedules for item in power.slices)
    tb.check(ends == woken, f"{ends} compute runs, {woken} wakes in the model")
    check_power(tb, run, monitor, windows=[last])
    tb.finish()


# ============================================================================
# 7 Short stops
# ============================================================================

SHORT_STOP_WINDOW = 512
SHORT_STOP_CYCLES = 18

# Period of each window's handover stop, counted from its period 0: one
# that ends long before the last slot, none, one that ends two periods
# before it, and one over the last handover.
SHORT_STOP_PERIODS = (772, None, 780, SHORT_STOP_WINDOW + model.READ_LAG)

# A stop of the line engines of at most nine cycles puts at most eight
# transfers into the backlog and loses none (design specification, section
# Internal interfaces).
BACKLOG_STOP = 9


def engine_held(stops, slices):
    """Cycles so far in which each slice's line engines held a transfer of its read scheduler."""
    return list(stops.runs["engine"].held[:slices])


async def run_held_window(tb, run, window, hold_start, slices):
    """Run one window, with the handover stop of the held slice high for
    SHORT_STOP_CYCLES cycles from hold_start unless it is None. Returns the
    last held handover cycle of every slice, None where none was held."""
    if hold_start is not None:
        actions = tb.timeline.actions
        actions[hold_start - window.origin] = lambda: setattr(tb.dut.hold_handover_stop, "value",
                                                              1 << HELD_SLICE)
        actions[hold_start + SHORT_STOP_CYCLES - window.origin] = lambda: setattr(tb.dut.hold_handover_stop,
                                                                                  "value", 0)
    last_stop = [None] * slices
    watcher = cocotb.start_soon(watch_stops(tb, slices, last_stop))
    await publish(tb, run, window)
    watcher.cancel()
    return last_stop


def backlog_bound(tb, window, power, k, held, hold_start):
    """Most channel samples of slice k that can wait in its backlog or be lost.

    Each cycle in which the line engines hold a transfer puts at most one
    into the backlog, so a slice held for at most BACKLOG_STOP cycles keeps
    at most that many, and eight at most. A longer stop can lose every later
    channel sample, counted from a period before the hold.
    """
    if held <= BACKLOG_STOP:
        return min(held, 8)
    return 8 + sum(1 for n in range(power.wake[k], power.length) for c in range(8)
                   if slice_slot_cycle(tb, window, n, c) >= hold_start - 9)


def fault_bound(tb, window, power, held, hold_start):
    """Most window faults of a stop that loses nothing. A channel sample
    faults only when it leaves the backlog after its slot. The backlog holds
    at most held[k] transfers and drains one per period once the stop ends,
    so only channel samples with a nonzero weight due from the hold to
    held[k] + 2 periods after its end can fault."""
    if hold_start is None:
        return 0
    tick0 = tick0_cycle(tb, window)
    first = (hold_start - tick0) // regs.CYCLES_PER_PERIOD
    hold_periods = -(-SHORT_STOP_CYCLES // regs.CYCLES_PER_PERIOD)
    weights = window.result.weights
    total = 0
    for k, cycles in enumerate(held):
        if not cycles or not power.slices[k].awake:
            continue
        last = first + hold_periods + cycles + 2
        for n in range(max(power.wake[k], first - model.READ_LAG), min(power.length, last - model.READ_LAG + 1)):
            total += int(np.count_nonzero(weights[8 * k:8 * k + 8, n]))
    return total


def check_stop_bound(tb, monitor, window, power, last_stop, held, hold_start):
    """Compute-clock end of every woken slice against the stop bound: r is the
    later of the cycle after the slice's last held handover and slot 8 of
    period W + 271, and the clock is low from cycle r + N + 9. Returns the
    end, last hold, N and the cycle after the last slot of each woken slice."""
    after_slot = slice_slot_cycle(tb, window, power.length - 1, 7) + 1
    ends = {}
    for k, item in enumerate(power.slices):
        if not item.awake:
            continue
        where = f"tx {window.tx_index} slice {k}"
        runs = monitor.runs_from("compute", k, accept_cycle(window), window.published)
        if not tb.check(len(runs) == 1 and runs[0][1] is not None,
                        f"{where}: compute clock runs {runs_text(runs)}, one closed run expected"):
            continue
        end = runs[0][1]
        waiting = backlog_bound(tb, window, power, k, held[k], hold_start)
        h = last_stop[k]
        r = after_slot if h is None else max(h + 1, after_slot)
        bound = r + waiting + HANDOVER_LATENCY
        tb.check(end <= bound, f"{where}: compute clock on until cycle {end}, bound {bound} from r = {r} "
                               f"(last hold {h}, last slot {after_slot - 1}) and N = {waiting}")
        tb.dut._log.info("%s: last hold in cycle %s, last slot %d, line engines held %d cycles, compute clock on "
                         "until %d, bound %d", where, h, after_slot - 1, held[k], end, bound)
        ends[k] = (end, h, waiting, after_slot)
    return ends


@cocotb.test()
async def short_stop_before_last_slot(dut):
    """Four windows of W = 512, each triggered 64 cycles after the last
    record of the one before. The handover stop of slice 3 is held for 18
    cycles from slot 0 of period 772 of the first window, not at all in the
    second, from slot 0 of period 780 of the third, and from slot 0 of
    period W + 272 of the fourth, over its last handover. Of the four
    samples that the node and accumulator queues of a slice hold, two lie
    behind the handover, so each hold that ends before the last slot stops
    slice 3's line engines for one to nine cycles. Transfers then wait in
    the backlog and none is lost. Those that leave it after their slot are
    window faults, so CNT_WIN_FAULT grows by at least one and at most the
    channel samples with a nonzero weight due while the backlog can hold
    them, every line carries WINDOW_FAULT, and ISSUED grows by at most the
    model's count. The second and fourth windows stop no line engine and
    are bit-exact, with no fault and ISSUED equal to the model's count.
    Every woken slice's compute clock stops in the cycle of its last
    handover, no later than r + N + 8, with r the later of the cycle after
    its last held handover and slot 8 of period W + 271 and N at most the
    cycles its line engines held. In the second window it stops after slot
    5 of period W + 272. Slice 3 runs past a bound taken from its last hold
    alone in the first and third windows, past slot 5 of period W + 272 in
    the third, whose backlog still holds transfers at the last slot, and
    past a bound taken from the last slot alone in the fourth."""
    length = SHORT_STOP_WINDOW
    bank = make_bank(64, length, tx_per_frame=4, pitch=64)
    records = [gated_record(0, 16), gated_record(1, 24, degrees=-15), gated_record(2, 16, degrees=5),
               gated_record(3, 16, degrees=-5)]
    tb, run, monitor = await start_gated(dut, bank, records)
    stops = StopMonitor.attach(tb)
    if stops is None:
        tb.finish()
    timeline = tb.timeline
    slices = run.build.slices

    # Windows, each with its own stop
    windows, powers, holds, last_stops, held, faults, issued = [], [], [], [], [], [], []
    before = engine_held(stops, slices)
    issued_before = await tb.read_issued()
    faults_before = await tb.read(regs.CNT_WIN_FAULT)
    for index, (record, period) in enumerate(zip(records, SHORT_STOP_PERIODS)):
        cycle = None if index == 0 else run.trigger_cycle(timeline.stream_cycle() + 64)
        window = transmit(run, index, index == 0, record, lanes_for(run, bank, record, 81 + index), cycle=cycle)
        power = schedule_of(window, run.build)
        tb.check(power.slices[HELD_SLICE].awake,
                 f"model: slice {HELD_SLICE} wakes at {power.wake[HELD_SLICE]} in tx {index}")
        hold_start = None if period is None else tick0_cycle(tb, window) + regs.CYCLES_PER_PERIOD * period
        last_stops.append(await run_held_window(tb, run, window, hold_start, slices))
        after = engine_held(stops, slices)
        held.append([late - early for early, late in zip(before, after)])
        before = after
        count = await tb.read(regs.CNT_WIN_FAULT)
        faults.append(count - faults_before)
        faults_before = count
        count = await tb.read_issued()
        issued.append(count - issued_before)
        issued_before = count
        windows.append(window)
        powers.append(power)
        holds.append(hold_start)

    # Faults, records and ISSUED of each window
    for window, power, hold_start, cycles, count, grown in zip(windows, powers, holds, held, faults, issued):
        where = f"tx {window.tx_index}"
        stopped = hold_start is not None and hold_start + SHORT_STOP_CYCLES <= slice_slot_cycle(
            tb, window, length - 1, 7)
        if stopped:
            others = [value for k, value in enumerate(cycles) if k != HELD_SLICE]
            tb.check(0 < cycles[HELD_SLICE] <= BACKLOG_STOP and not any(others),
                     f"{where}: line engines held {cycles} cycles per slice, 1 to {BACKLOG_STOP} expected on "
                     f"slice {HELD_SLICE} alone")
            most = fault_bound(tb, window, power, cycles, hold_start)
            tb.check(1 <= count <= most, f"{where}: CNT_WIN_FAULT {count}, expected 1 to {most}")
            check_faulted(tb, run, window)
            tb.check(grown <= window.issued, f"{where}: ISSUED grew by {grown}, model without fault {window.issued}")
        else:
            tb.check(not any(cycles), f"{where}: line engines held {cycles} cycles per slice, none expected")
            tb.check(count == 0, f"{where}: CNT_WIN_FAULT {count}, none expected")
            checked = run.check_records(windows=[window])
            tb.check(checked == len(window.records), f"{checked} records of {where} compared")
            tb.check(grown == window.issued, f"{where}: ISSUED grew by {grown}, model {window.issued}")
        tb.dut._log.info("%s: line engines held %s cycles per slice, %d window faults, ISSUED grew by %d of %d",
                         where, cycles, count, grown, window.issued)
    sticky = await tb.read(regs.STICKY_ERR)
    tb.check(sticky == regs.STICKY_WINDOW_FAULT, f"STICKY_ERR 0x{sticky:x}, window fault alone expected")
    status = await tb.check_irq_level()
    want = regs.IRQ_RECORD_DONE | regs.IRQ_FAULT
    tb.check(status & regs.IRQ_ALL == want, f"IRQ_STATUS 0x{status:x}, expected 0x{want:x}")
    run.block.counters["issued"] = issued_before
    await run.check_counters(extra={regs.CNT_WIN_FAULT: faults_before})

    # Compute clocks against the stop bound
    ends = [check_stop_bound(tb, monitor, window, power, last_stop, cycles, hold_start)
            for window, power, last_stop, cycles, hold_start in zip(windows, powers, last_stops, held, holds)]
    for index in (0, 2):
        if HELD_SLICE not in ends[index]:
            continue
        end, h, waiting, after_slot = ends[index][HELD_SLICE]
        where = f"tx {index} slice {HELD_SLICE}"
        hold_end = holds[index] + SHORT_STOP_CYCLES
        if not tb.check(h is not None and holds[index] <= h < hold_end < after_slot - 1,
                        f"{where}: last hold in cycle {h}, stop from {holds[index]} to {hold_end - 1}, last "
                        f"slot {after_slot - 1}"):
            continue
        hold_only = h + 1 + waiting + HANDOVER_LATENCY
        tb.check(end > hold_only, f"{where}: compute clock on until cycle {end}, within {hold_only} from the "
                                  f"last hold alone")
    unstopped = [tick0_cycle(tb, window) + regs.CYCLES_PER_PERIOD * (length + model.READ_LAG) + 5
                 for window in windows]
    for k, (end, _, _, _) in ends[1].items():
        tb.check(end == unstopped[1], f"tx 1 slice {k}: compute clock on until cycle {end}, slot 5 of period "
                                      f"W + 272 is {unstopped[1]}")
    if HELD_SLICE in ends[2]:
        end = ends[2][HELD_SLICE][0]
        tb.check(end > unstopped[2], f"tx 2 slice {HELD_SLICE}: compute clock on until cycle {end}, not past "
                                     f"slot 5 of period W + 272 ({unstopped[2]})")
    if HELD_SLICE in ends[3]:
        end, h, waiting, after_slot = ends[3][HELD_SLICE]
        tb.check(h is not None and h >= after_slot,
                 f"tx 3 slice {HELD_SLICE}: last hold in cycle {h}, not after the last slot {after_slot - 1}")
        slot_only = after_slot + waiting + HANDOVER_LATENCY
        tb.check(end > slot_only, f"tx 3 slice {HELD_SLICE}: compute clock on until cycle {end}, within "
                                  f"{slot_only} from the last slot alone")

    check_power(tb, run, monitor)
    tb.finish()


# ============================================================================
# 8 Figures
# ============================================================================


@cocotb.test()
async def power_figures(dut):
    """A representative transmit of W = 2,048 at F-number 1 with half-wavelength
    pitch (PITCH 256): bit-exact, gated as the model schedules it, the shares
    of slice-cycles with the compute and recording clocks on printed, and
    SRAM accesses per channel and input sample at most 0.3 with gating on."""
    bank = make_bank(64, 2048, pitch=256)
    record = gated_record(0, 16)
    tb, run, monitor = await start_gated(dut, bank, [record])
    before = int(dut.ram_accesses.value)
    window = transmit(run, 0, True, record, lanes_for(run, bank, record, 41))
    await publish(tb, run, window)
    accesses = int(dut.ram_accesses.value) - before
    await finish_run(tb, run)
    (power,) = check_power(tb, run, monitor)
    report_figures(tb, run, monitor, window, power, accesses)
    tb.finish()


# ============================================================================
# Model checks
# ============================================================================


def bank_with(build, window, pitch):
    bank = model.reset_bank(build)
    bank.window_len = window
    bank.pitch = pitch
    return bank


@pytest.mark.parametrize("build", [model.BF64, model.BF128], ids=lambda b: b.name)
@pytest.mark.parametrize("fnumber", [8, 16, 48, 96])
def test_power_model_wake(build, fnumber):
    """w_k against the first nonzero weight of each slice, and NEVER_WAKE cases."""
    bank = bank_with(build, 1024, 64)
    bank.dead[8:16] = True
    record = gated_record(0, fnumber)
    wake = model.wake_schedule(record, bank, build)
    weight = model.weights(record, bank, np.arange(bank.window)) != 0
    for k, sample in enumerate(wake):
        members = weight[8 * k:8 * k + 8].any(axis=0)
        if not members.any():
            assert sample == model.NEVER_WAKE
        else:
            assert sample == max(int(np.argmax(members)) - 16, 0)
    assert model.issued_before_wake(record, bank, build, wake) == 0
    assert model.wake_schedule(record, bank, build, skip=True) == [model.NEVER_WAKE] * build.slices


def test_power_model_spans():
    bank = bank_with(model.BF64, 512, 64)
    record = gated_record(0, 48)
    lanes = np.zeros((4, 512 + model.READ_LAG, 16), dtype=np.int64)
    result = model.beamform(model.corrected_samples(lanes, bank), record, bank, model.BF64)
    power = model.window_power(record, bank, model.BF64, result)
    skipped = model.window_power(record, bank, model.BF64, skip=True)
    assert power.wake == [model.NEVER_WAKE, 381, 189, 16, 16, 189, 381, model.NEVER_WAKE]
    assert power.record_last == 9 * (512 + 272) + 1
    assert power.record_runs(3, -7) == [(-6, 9 * (512 + 272) + 1)]
    assert power.record_runs(0, -7) == [(-6, 9 * 242 - 1), (9 * (512 + 272), 9 * (512 + 272) + 1)]
    assert power.record_runs(7, -7) == power.record_runs(0, -7)
    assert power.record_cycles(-7) == 8 * (9 * 784 + 8) - 2 * 9 * (784 - 242)
    assert all(skipped.record_runs(k, -7) == power.record_runs(0, -7) for k in range(8))
    assert power.slices[3].compute_first == 9 * (16 + 242)
    assert power.slices[1].compute_first == 9 * (381 + 242)
    assert power.slices[1].compute_last_min == 9 * (511 + 272) + 7
    assert power.slices[0].compute_first is None and power.slices[0].reads == 0
    assert [item.writes for item in power.slices] == [242] + [784] * 6 + [242]
    assert sum(item.writes for item in power.slices) == result.sram["writes"]
    assert skipped.slices[3].writes == 242 and skipped.slices[3].reads == 0
    reads = result.sram["fill_reads"] + result.sram["advance_reads"]
    assert sum(item.reads for item in power.slices) == reads


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_power_wake": ["deep_wake"],
    "test_power_dead_slice": ["dead_slice"],
    "test_power_drain": ["trigger_after_gated_window"],
    "test_power_reset": ["reset_with_gated_slices"],
    "test_power_figures": ["power_figures"],
    "test_power_lost_transfer": ["lost_transfer_recovery"],
    "test_power_abandon": ["abandon_after_stop"],
    "test_power_stop_over_windows": ["stop_over_windows"],
    "test_power_short_stop": ["short_stop_before_last_slot"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
