# ============================================================================
# test_top.py  Top-level tests of the small build
# ============================================================================

import os

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

import model
from tb import regs, top_build
from tb.env import Testbench
from tb.last_output import TRIGGER_GAP, LastOutputMonitor
from tb.monitors import DelayMonitor
from tb.scenario import FRAME_TABLE_BASE, TopRun, sector_scatterers

BUILD = "gmb_bf64"
DELAY_TOLERANCE = 1 / 32
ESR_LIMIT_DB = -45.0
SRAM_LIMIT = 0.3

# ============================================================================
# Helpers
# ============================================================================


def default_remap(channels):
    """Lane of each channel: a permutation of the 16 lanes inside every stream."""
    return np.array([(7 * (c % 16) + 5 * (c // 16) + 3) % 16 for c in range(channels)])


def default_offsets(channels):
    """Nonzero offsets of both signs, at most 60 codes."""
    return np.array([(37 * c + 11) % 121 - 60 or 17 for c in range(channels)])


def make_bank(channels, window, tx_per_frame=1, pitch=256, format16=False, gain=None, dead=None,
              lane=None, offset=None):
    """Bank of the top-level tests. Lanes are remapped and offsets set unless given."""
    return model.Bank(channels=channels, window_len=window, tx_per_frame=tx_per_frame,
                      frame_table=FRAME_TABLE_BASE, pitch=pitch, format16=format16,
                      gain=gain, dead=dead,
                      lane=default_remap(channels) if lane is None else lane,
                      offset=default_offsets(channels) if offset is None else offset)


# Sector transmits used by frames of a few transmits, by axis angle
DEFAULT_ANGLES = (10, -20, 30, -5)


def sector_records(count, angles=DEFAULT_ANGLES, fnumber=16, shape=1, overlap=False):
    """Records of the sector transmits nearest ``angles``, transmit indices 0 on.

    Every record has four distinct line directions at the sector's line pitch,
    centred on its transmit axis.
    """
    records = []
    for t in range(count):
        transmit = model.nearest_transmit(angles[t % len(angles)], overlap)
        records.append(model.sector_record(transmit, overlap=overlap, tx_index=t,
                                           fnumber=fnumber, shape=shape))
    return records


async def start(dut, bank, records, phases=None, seed=11, ring_slots=32, read_latency=8,
                streams_from_reset=False):
    """Reset, configure and enable. The streams start after ENABLE unless they
    run from reset, in which case every stream has phase 0."""
    if streams_from_reset:
        phases = [0] * (8 if dut_is_large() else 4)
    tb = Testbench(dut, phases=phases, seed=seed, read_latency=read_latency)
    await tb.start()
    if streams_from_reset:
        tb.timeline.start_streams()
    run = TopRun(tb)
    await run.configure(bank, records, ring_slots=ring_slots)
    await run.enable(restart_streams=not streams_from_reset)
    return tb, run


def dut_is_large():
    return os.environ.get("GMB_TB_BUILD", BUILD) == "gmb_bf128"


def lanes_for(run, bank, record, seed):
    scatterers = sector_scatterers(record.sine_tx, bank.window, seed=seed)
    return run.window_lanes(bank, scatterers, seed=seed)


async def finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE, irq_forbidden=None):
    """Records bit-exact, counters against the model, interrupt level and causes."""
    checked = run.check_records()
    tb.check(checked == sum(len(window.records) for window in run.windows),
             f"{checked} records compared")
    await run.check_counters()
    status = await tb.check_irq_level()
    tb.check(status & irq_expected == irq_expected,
             f"IRQ_STATUS 0x{status:x} lacks 0x{irq_expected:x}")
    if irq_forbidden is None:
        irq_forbidden = regs.IRQ_ALL & ~irq_expected
    tb.check(status & irq_forbidden == 0, f"IRQ_STATUS 0x{status:x} has unexpected causes")
    sticky = await tb.read(regs.STICKY_ERR)
    tb.check(sticky == 0, f"STICKY_ERR 0x{sticky:x}")
    dut_status = await tb.read(regs.STATUS)
    tb.check(dut_status & regs.STATUS_DMA_IDLE, f"STATUS 0x{dut_status:x} shows the DMA busy at the end")


async def run_transmits(tb, run, bank, records, count, frame_starts=None, gap=64, seed=100):
    """Transmits with each trigger ``gap`` cycles after the last record of the one before."""
    for t in range(count):
        record = records[t % len(records)]
        lanes = lanes_for(run, bank, record, seed + t)
        cycle = None
        if t and gap is not None:
            cycle = run.trigger_cycle(tb.timeline.stream_cycle() + gap)
        frame_start = (t % bank.tx_per_frame == 0) if frame_starts is None else frame_starts[t]
        window = run.transmit(record.tx_index, frame_start, record, lanes, cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
    return run.windows


def trigger_phase(cycle):
    """Cycles from the last tick to a trigger, 0 in the cycle of the tick."""
    return (cycle - regs.TICK_LEAD) % regs.CYCLES_PER_PERIOD


async def run_after_last_output(tb, run, banks, records, count, frame_starts=None, seed=100, aim=None,
                                between=None):
    """Transmits with each trigger exactly 64 cycles after the last output of the window before.

    The monitor finds each last output on the write channels, and the next
    trigger is scheduled from its cycle, with no register read and no margin
    from the tick. ``banks`` gives the bank of each transmit's stimulus,
    ``aim(t)`` the phase in which the trigger after transmit ``t`` must fall
    (or None), and ``between(t)`` runs once the trigger of transmit ``t`` is
    scheduled. Returns the monitor once the last window is published.
    """
    monitor = LastOutputMonitor(tb, run)
    previous = None
    for t in range(count):
        bank = banks[t]
        record = records[t % len(records)]
        cycle = None
        if previous is not None:
            last = await monitor.last_output(previous)
            if last is None:
                tb.finish()
            cycle = last + TRIGGER_GAP
        frame_start = (t % bank.tx_per_frame == 0) if frame_starts is None else frame_starts[t]
        window = run.transmit(record.tx_index, frame_start, record, lanes_for(run, bank, record, seed + t),
                              cycle=cycle)
        previous = monitor.expect(window, aim=None if aim is None else aim(t))
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        if between is not None:
            await between(t)
    await monitor.last_output(previous)
    await run.wait_published(run.wait_budget(previous.window))
    return monitor


async def finish_after_last_output(tb, run, monitor, finish=None):
    """Gaps of 64 cycles, beats of every record, ring, STATUS.IDLE, then ``finish``.

    Returns the phase of every measured trigger.
    """
    phases = monitor.check()
    producer = await tb.read(regs.RING_PRODUCER) & 0xFFFF
    tb.check(producer == run.expected_producer, f"RING_PRODUCER {producer}, model {run.expected_producer}")
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_IDLE, f"STATUS 0x{status:x} not idle at the end")
    await (finish_run if finish is None else finish)(tb, run)
    return phases


# ============================================================================
# Monitors of internal interfaces
# ============================================================================


def delay_probe(tb):
    """Delay generator outputs of every slice, or None when the path is missing."""
    return DelayMonitor.attach(tb)


def measure_window(tb, run, window, monitor, label):
    """Error-to-signal and worst applied delay error of one window, logged and checked.

    The monitor's transfers must hold this window's delays only.
    """
    esr = run.error_to_signal(window)
    tb.check(esr <= ESR_LIMIT_DB, f"{label}: error-to-signal {esr:.2f} dB above {ESR_LIMIT_DB} dB")
    worst = float("nan")
    if monitor is not None:
        worst, count, mismatches = monitor.check(window)
        tb.check(count == window.issued, f"{label}: {count} delays probed, {window.issued} issued")
        tb.check(worst <= DELAY_TOLERANCE, f"{label}: applied delay {worst:.4f} sample from the exact geometry")
        tb.check(mismatches == 0, f"{label}: {mismatches} probed delays differ from the model")
        monitor.cover_points(tb.cover, window)
    else:
        tb.check(False, "delay interface of the slices not found, applied delays not measured")
    modelled = run.model_delay_error(window)
    tb.check(modelled <= DELAY_TOLERANCE, f"{label}: model delay {modelled:.4f} sample from the exact geometry")
    tb.dut._log.info("%s: error-to-signal %.2f dB, worst applied delay error %.4f sample "
                     "(model %.4f) over %d channel-line samples", label, esr, worst, modelled, window.issued)
    return esr, worst


# ============================================================================
# 1 One transmit
# ============================================================================


@cocotb.test()
async def single_transmit(dut):
    """One transmit of W = 1,024: every line record bit-exact with the fixed-point
    model, error-to-signal against the double model at most -45 dB, every applied
    delay within 1/32 sample of the exact geometry, ISSUED equal to the model's
    count of nonzero-weight channel-line samples, RECORD_DONE and o_irq."""
    bank = make_bank(64, 1024)
    records = sector_records(1)
    tb, run = await start(dut, bank, records)
    monitor = delay_probe(tb)

    await run_transmits(tb, run, bank, records, 1)
    await finish_run(tb, run)

    measure_window(tb, run, run.windows[0], monitor, "single transmit")
    tb.finish()


STEERING_ANGLES = (0, 30, -30, 45, -45)


@cocotb.test()
async def steering_sweep(dut):
    """A frame of five transmits of W = 1,024, taken from the sector frame, with
    window shapes 0 to 3 and 0: the
    transmits whose axes lie nearest 0, +30 and -30 degrees, and the two edge
    transmits, whose outer lines are the sector's +-45 degree lines. Each
    transmit's four lines are distinct. For each: records bit-exact,
    error-to-signal at most -45 dB against the double model, and every applied
    delay of every issued channel-line sample of all four lines within 1/32
    sample of the exact geometry and equal to the model's. The worst figures
    over the frame are logged."""
    bank = make_bank(64, 1024, tx_per_frame=len(STEERING_ANGLES))
    records = [model.sector_record(model.nearest_transmit(angle), tx_index=t, fnumber=16, shape=t % 4)
               for t, angle in enumerate(STEERING_ANGLES)]
    tb, run = await start(dut, bank, records)
    monitor = delay_probe(tb)

    figures = []
    for t, record in enumerate(records):
        if monitor is not None:
            monitor.transfers.clear()
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, record, lanes_for(run, bank, record, 200 + t), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        axis = model.transmit_degrees(model.nearest_transmit(STEERING_ANGLES[t]))
        figures.append(measure_window(tb, run, window, monitor, f"steering {axis:+.2f} degrees"))
    await finish_run(tb, run)

    dut._log.info("steering 0, +-30, +-45 degrees: worst error-to-signal %.2f dB, worst applied delay "
                  "error %.4f sample", max(f[0] for f in figures), max(f[1] for f in figures))
    tb.require_cover(["C4 window fill", "C4 window advance", "C4 zero-weight channel sample",
                      "C5 every window shape issued", "C5 every filter phase issued"])
    tb.finish()


# ============================================================================
# 2 Back-to-back transmits
# ============================================================================


@cocotb.test()
async def back_to_back_256(dut):
    """Three transmits of W = 256 with every channel active, each trigger exactly 64
    cycles after the last output of the window before (the last W handshake of
    its records, found on the write channels): every record bit-exact (no
    dropped or repeated sample), every beat of every record written once, no
    overrun, ISSUED equal to the model, STATUS.IDLE at the end. The streams run
    from reset, in phase, so ENABLE rises while beats arrive."""
    bank = make_bank(64, 256, tx_per_frame=3, pitch=32)
    records = sector_records(3, fnumber=8)
    tb, run = await start(dut, bank, records, streams_from_reset=True)
    monitor = await run_after_last_output(tb, run, [bank] * 3, records, 3)
    await finish_after_last_output(tb, run, monitor)
    tb.finish()


@cocotb.test()
async def back_to_back_16384(dut):
    """Two transmits of W = 16,384 with every channel active, the second triggered
    exactly 64 cycles after the first window's last output: every record
    bit-exact (no dropped or repeated sample), every beat written once, no
    overrun, STATUS.IDLE at the end. The gain table changes over its last three
    points, so samples 16,128 to 16,383 go through the interpolated gain, and
    they are also compared on their own (deepest samples of a 16,384-sample
    window)."""
    gain = np.full((4, 65), 16384, dtype=np.int64)
    gain[:, 62] = [16384, 15000, 17000, 16384]
    gain[:, 63] = [12000, 14000, 18000, 20000]
    gain[:, 64] = [20000, 9000, 16384, 11000]
    bank = make_bank(64, 16384, tx_per_frame=2, pitch=64, gain=gain)
    records = sector_records(2, fnumber=8)
    tb, run = await start(dut, bank, records, ring_slots=16)
    monitor = await run_after_last_output(tb, run, [bank] * 2, records, 2)
    await finish_after_last_output(tb, run, monitor)

    deep = slice(16128, 16384)
    for window in run.windows:
        for expected in window.records:
            got = run.ring.read_slot(expected.slot)
            if got.data.shape[0] == 16384:
                tb.check(np.array_equal(got.data[deep], expected.sample_words()[deep]),
                         f"tx {expected.tx_index} line {expected.line}: deepest samples differ")
    tb.finish()


# Nine aimed gaps and one spare for an aim that misses
PHASE_TRANSMITS = 11


@cocotb.test()
async def back_to_back_phases(dut):
    """Eleven transmits of W = 256 with every channel active, each trigger exactly 64
    cycles after the last output of the window before. Until every cycle of the
    sample period has a trigger, the memory holds wready on the last header of
    each window for one to nine cycles, so that its last output, and the
    trigger after it, falls in the first cycle not yet taken, from the tick
    cycle (0) to 8. Every record bit-exact, every beat written once, no
    overrun, STATUS.IDLE at the end, and every one of the nine cycles taken."""
    bank = make_bank(64, 256, tx_per_frame=3, pitch=32)
    records = sector_records(3, fnumber=8)
    tb, run = await start(dut, bank, records, ring_slots=4 * PHASE_TRANSMITS + 1)

    def next_phase(t):
        taken = {trigger_phase(window.trigger_cycle) for window in run.windows[1:]}
        left = [phase for phase in range(regs.CYCLES_PER_PERIOD) if phase not in taken]
        return left[0] if left else None

    monitor = await run_after_last_output(tb, run, [bank] * PHASE_TRANSMITS, records, PHASE_TRANSMITS,
                                          aim=next_phase)
    phases = await finish_after_last_output(tb, run, monitor)
    dut._log.info("trigger phases after the tick, in transmit order: %s", phases)
    missed = sorted(set(range(regs.CYCLES_PER_PERIOD)) - set(phases))
    tb.check(not missed, f"no trigger fell {missed} cycles after a tick")
    tb.finish()


# ============================================================================
# 3 Trigger timing
# ============================================================================


@cocotb.test()
async def trigger_during_tail(dut):
    """The second trigger arrives in the cycle of the tick of period W + 272 of the
    first window, the earliest accepted cycle, while the first window's tail is
    still in the engines and the cascade: both windows bit-exact, no overrun."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=128)
    records = sector_records(2, fnumber=12)
    tb, run = await start(dut, bank, records)

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 1))
    end = run.window_end_cycle(first)
    second = run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 2), cycle=end)
    tb.cover["C11 trigger in the cycle recording ends"] += 1
    tb.timeline.set_watchdog(3 * run.wait_budget(first), "two windows")
    await run.wait_published(2 * run.wait_budget(first))
    await finish_run(tb, run)
    tb.check(second.first_beat == first.first_beat + 512 + 272 + 1,
             "testbench placed the second window wrongly")
    tb.finish()


@cocotb.test()
async def trigger_overrun_held_frame_start(dut):
    """A commit of a new bank, then a frame-start trigger while the window records:
    the trigger is counted as an overrun and ignored (no swap, COMMIT_PENDING stays),
    its frame-start flag is held and applied by the next accepted trigger, which
    swaps the banks and starts a new frame. Both windows bit-exact."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=128)
    records = sector_records(2, fnumber=12)
    tb, run = await start(dut, bank, records)

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 1))
    await tb.cycles(9 * 40)

    # New bank in the shadow: other gains and a new pitch
    second_bank = bank.copy()
    second_bank.pitch = 160
    second_bank.gain[:, :] = 12000
    await run.write_shadow(second_bank)
    await run.commit()
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_COMMIT_PENDING, f"STATUS 0x{status:x} after COMMIT")
    tb.check(status & regs.STATUS_SHADOW_LOCKED, f"STATUS 0x{status:x}: shadow not locked while pending")
    await tb.write(regs.PITCH, 200, expect=AxiResp.SLVERR)

    overrun = run.trigger_cycle(tb.timeline.stream_cycle() + 9 * 100)
    run.overrun_trigger(overrun, 0, True)
    await tb.cycles(9 * 110)
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_COMMIT_PENDING, f"STATUS 0x{status:x}: overrun trigger applied the commit")
    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 1, f"BANK_GEN {generation} after the overrun trigger")

    await run.wait_published(run.wait_budget(first))
    late = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    run.transmit(1, False, records[1], lanes_for(run, second_bank, records[1], 2), cycle=late)
    tb.timeline.set_watchdog(run.wait_budget(first) + 4000, "second window")
    await run.wait_published(run.wait_budget(first))

    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 2, f"BANK_GEN {generation} after the held frame start")
    frame = await tb.read(regs.FRAME)
    tb.check(frame == 1, f"FRAME {frame} after the held frame start")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_TRIG_OVERRUN)
    tb.finish()


# ============================================================================
# 4 Reset in mid-traffic
# ============================================================================


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset asserted while a window records and lines are written, then in the
    first cycle after reset an AFE beat, a trigger and a register write and read
    are presented: awready, wready, arready, tready, bready and rready are high in
    that cycle, registers read their reset values, a trigger is ignored, and a new
    transmit after reconfiguration is bit-exact."""
    bank = make_bank(64, 512, pitch=128)
    records = sector_records(1, fnumber=12)
    tb, run = await start(dut, bank, records)

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 1))
    await tb.cycles(9 * (512 + 272 - 40))

    # Reset with the streams and the register port busy
    tb.cover["C13 reset in mid-window"] += 1
    pending = cocotb.start_soon(tb.read(regs.STATUS, expect=None))
    await tb.cycles(2)
    dut.rst_n.value = 0
    await tb.cycles(10)
    await tb.first_cycle_access(regs.IRQ_ENABLE, 0x55, regs.ID, regs.ID_VALUE, tx_index=5, pending=pending)

    # Reset values
    resets = {
        regs.CTRL: 0, regs.STATUS: None, regs.BANK_GEN: 0, regs.LAST_TX: 0, regs.FRAME: 0xFFFF,
        regs.IRQ_STATUS: 0, regs.IRQ_ENABLE: 0x55, regs.IRQ_MOD_COUNT: 1, regs.IRQ_MOD_HOLDOFF: 0,
        regs.RING_BASE_LO: 0, regs.RING_SLOTS: 0, regs.RING_SLOT_SHIFT: 16, regs.RING_PRODUCER: 0,
        regs.RING_CONSUMER: 0, regs.CNT_TRANSMITS: 0, regs.CNT_RECORDS: 0, regs.CNT_TRIG_OVERRUN: 0,
        regs.ISSUED_LO: 0, regs.WINDOW_LEN: 256, regs.TX_PER_FRAME: 1, regs.PITCH: 16,
        regs.FORMAT: 0, regs.channel_address(17): 1, regs.gain_address(2, 64): 16384,
    }
    for address, want in resets.items():
        value = await tb.read(address)
        if want is not None:
            tb.check(value == want, f"register 0x{address:04x} reads 0x{value:x} after reset, reset value 0x{want:x}")
        else:
            tb.check(value & (regs.STATUS_RECORDING | regs.STATUS_COMMIT_PENDING) == 0,
                     f"STATUS 0x{value:x} after reset")

    # A fresh run after reset
    run = TopRun(tb)
    await run.configure(bank, records)
    await run.enable()
    await run_transmits(tb, run, bank, records, 1)
    await finish_run(tb, run)
    tb.check(first.records, "first window had no records")
    tb.finish()


# ============================================================================
# 5 SRAM accesses
# ============================================================================


@cocotb.test()
async def sram_accesses(dut):
    """SRAM accesses (every gmb_ram_1rw enable) per channel per input sample over one
    transmit of W = 1,024 with four lines active, at most 0.3."""
    bank = make_bank(64, 1024, pitch=64)
    records = sector_records(1, fnumber=8)
    tb, run = await start(dut, bank, records)
    before = int(dut.ram_accesses.value)
    await run_transmits(tb, run, bank, records, 1)
    await tb.cycles(20)
    accesses = int(dut.ram_accesses.value) - before
    window = run.windows[0]
    inputs = 64 * (bank.window + model.READ_LAG)
    rate = accesses / inputs
    modelled = window.result.sram["per_channel_sample"]
    dut._log.info("SRAM accesses %d over %d channel samples: %.4f per channel per input sample "
                  "(buffer alone in the model %.4f, limit %.1f)", accesses, inputs, rate, modelled, SRAM_LIMIT)
    tb.check(accesses > 0, "no SRAM access counted")
    tb.check(rate <= SRAM_LIMIT, f"{rate:.4f} SRAM accesses per channel per input sample")
    await finish_run(tb, run)
    tb.finish()


# ============================================================================
# 7 Review findings
# ============================================================================


@cocotb.test()
async def delay_bounds(dut):
    """Records steered as far as the delay-range rule accepts, with four equal line
    sines instead of sector transmits, and channels at the
    +248 sample relative-delay bound on both array edges (W = 1,024): bit-exact,
    no window fault. The -248 side is approached as far as a 1,024-sample window
    allows and the reached values are logged."""
    bank = make_bank(64, 1024, tx_per_frame=2, pitch=320)
    positive = model.delay_bound_record(bank, fnumber=8, tx_index=0)
    negative = model.make_record(tx_index=1, sine_tx=-positive.sine_tx, fnumber=8)
    records = [positive, negative]
    for record in records:
        failed = model.validate(record, bank, record.tx_index)
        assert not failed, f"bound record rejected by the model: {failed}"
    tb, run = await start(dut, bank, records)
    await run_transmits(tb, run, bank, records, 2)
    await finish_run(tb, run)

    n = np.arange(bank.window)
    for window in run.windows:
        relative = np.where(window.result.weights != 0,
                            window.result.delays[:, 0, :] / 64 - n[None, :], np.nan)
        low, high = float(np.nanmin(relative)), float(np.nanmax(relative))
        dut._log.info("tx %d relative delays %.3f to %.3f samples", window.tx_index, low, high)
        tb.check(high >= 247.5, f"tx {window.tx_index} reached only {high:.3f} samples")
    faults = await tb.read(regs.CNT_WIN_FAULT)
    tb.check(faults == 0, f"CNT_WIN_FAULT {faults}")
    tb.finish()


@cocotb.test()
async def last_window_complete(dut):
    """A frame of three transmits ends with no further trigger: every header of the
    last window is written, RING_PRODUCER is final and stays there, CNT_RECORDS is
    12, STATUS.DMA_IDLE is set and RECORDING clear."""
    bank = make_bank(64, 256, tx_per_frame=3, pitch=64)
    records = sector_records(3, fnumber=8)
    tb, run = await start(dut, bank, records)
    await run_transmits(tb, run, bank, records, 3)
    await tb.cycles(2000)
    producer = await tb.read(regs.RING_PRODUCER)
    tb.check(producer == run.expected_producer == 12, f"RING_PRODUCER {producer}, model {run.expected_producer}")
    for slot in range(12):
        tb.check(run.ring.header_written(slot), f"slot {slot} has no header")
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_RECORDING == 0, f"STATUS 0x{status:x} still recording")
    await finish_run(tb, run)
    tb.finish()


@cocotb.test()
async def bus_errors(dut):
    """SLVERR on one data burst of one record and on the header write of another:
    the first header carries BUS_ERROR, RING_ERR_SLOT names the second, CNT_BUS_ERR
    is 2, BUS_ERROR is raised, and the ring keeps advancing through a further
    transmit whose records are bit-exact."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=128)
    records = sector_records(2, fnumber=12)
    tb, run = await start(dut, bank, records)
    ring = run.ring
    data_slot, header_slot = 1, 2
    data_fault = ring.slot_address(data_slot) + regs.HEADER_BYTES + 16 * 40
    header_fault = ring.slot_address(header_slot)

    def fault(address):
        return address == data_fault or header_fault <= address < header_fault + regs.HEADER_BYTES

    tb.memory.write_fault = fault
    await run_transmits(tb, run, bank, records, 2)

    tb.check(data_fault in tb.memory.faulted_writes, "no data burst met the injected error")
    header_faults = [a for a in tb.memory.faulted_writes if header_fault <= a < header_fault + regs.HEADER_BYTES]
    tb.check(header_faults, "no header write met the injected error")
    tb.cover["C7 data-write error"] += int(data_fault in tb.memory.faulted_writes)
    tb.cover["C7 header-write error"] += int(bool(header_faults))
    for window in run.windows:
        for expected in window.records:
            if expected.slot == data_slot:
                expected.status |= model.BUS_ERROR
    error_slot = await tb.read(regs.RING_ERR_SLOT)
    tb.check(error_slot == (1 << 31 | header_slot), f"RING_ERR_SLOT 0x{error_slot:x}")
    bus_errors_count = await tb.read(regs.CNT_BUS_ERR)
    tb.check(bus_errors_count == 2, f"CNT_BUS_ERR {bus_errors_count}")

    # Data of the failed burst and the header of the failed write are not compared
    for window in run.windows:
        window.records = [r for r in window.records if r.slot != header_slot]
    for window in run.windows:
        for expected in window.records:
            if expected.slot == data_slot:
                got = ring.read_slot(data_slot)
                tb.check(got.status == expected.status, f"slot {data_slot} status 0x{got.status:x}")
        window.records = [r for r in window.records if r.slot != data_slot]
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_BUS_ERROR)
    tb.finish()


# ============================================================================
# 8 Dead-element mask
# ============================================================================


@cocotb.test()
async def dead_mask_commit(dut):
    """The dead-element mask is changed in the shadow bank during the first transmit
    of a three-transmit frame and committed: the rest of that frame still uses the
    old mask, and the next frame start swaps it in. Every record bit-exact, ISSUED
    equal to the model, BANK_GEN counts the swap."""
    bank = make_bank(64, 256, tx_per_frame=3, pitch=64)
    records = sector_records(3, fnumber=8)
    tb, run = await start(dut, bank, records)

    masked = bank.copy()
    masked.dead[[3, 17, 18, 40, 63]] = True
    for t in range(4):
        record = records[t % 3]
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(record.tx_index, t % 3 == 0, record, lanes_for(run, bank, record, 40 + t),
                              cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        if t == 0:
            await tb.cycles(9 * 150)
            await run.write_shadow(masked)
            await run.commit()
        await run.wait_published(run.wait_budget(window))
        generation = await tb.read(regs.BANK_GEN)
        tb.check(generation == (1 if t < 3 else 2), f"BANK_GEN {generation} after transmit {t}")

    tb.check(all(not w.bank.dead.any() for w in run.windows[:3]), "model applied the mask early")
    tb.check(run.windows[3].bank.dead.sum() == 5, "model did not apply the mask")
    await finish_run(tb, run)
    tb.finish()


# ============================================================================
# 9 Stream and DMA faults
# ============================================================================


@cocotb.test()
async def missing_beat(dut):
    """Stream 1 misses one beat at sample 300 and stream 2 carries one extra beat at
    sample 200: the missing sample reads as zero for stream 1's channels, every line
    has MISSING_SAMPLE and is otherwise bit-exact, CNT_MISSING[1] and CNT_EXTRA[2]
    are 1, STREAM_ERROR is raised."""
    bank = make_bank(64, 512, pitch=128)
    records = sector_records(1, fnumber=12)
    tb, run = await start(dut, bank, records)
    record = records[0]
    window = run.transmit(0, True, record, lanes_for(run, bank, record, 5),
                          missing=[(1, 300)], extra=[(2, 200)])
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_published(run.wait_budget(window))
    tb.check(all(r.status & model.MISSING_SAMPLE for r in window.records), "model lines lack MISSING_SAMPLE")
    extra = await tb.read(regs.extra_address(2))
    tb.check(extra == 1, f"CNT_EXTRA[2] {extra}")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_STREAM_ERROR)
    tb.finish()


@cocotb.test()
async def dma_stall_overflow(dut):
    """The memory holds awready and wready low from the trigger until 4,000 cycles
    after the first output sample, longer than a line's FIFO region lasts: every
    line is dropped whole (DROPPED, samples 0), CNT_LINE_DROP counts them, LINE_DROP
    is raised, and the next transmit is bit-exact."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=128)
    records = sector_records(2, fnumber=12)
    tb, run = await start(dut, bank, records)

    stall = 9 * (model.READ_LAG + 8) + 4000
    tb.memory.stall_writes(stall)
    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 1))
    tb.timeline.set_watchdog(run.wait_budget(first) + stall + 4000, "stalled window")
    await run.wait_published(run.wait_budget(first) + stall)
    tb.memory.clear_stalls()
    for expected in first.records:
        expected.status |= model.DROPPED
        run.block.counters["line_drop"] += 1

    for expected in first.records:
        got = run.ring.read_slot(expected.slot)
        tb.check(got.status & regs.ST_DROPPED and got.samples == 0,
                 f"line {expected.line}: status 0x{got.status:x}, {got.samples} samples")

    later = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    second = run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 2), cycle=later)
    tb.timeline.set_watchdog(run.wait_budget(second) + 4000, "second window")
    await run.wait_published(run.wait_budget(second))
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_LINE_DROP)
    tb.finish()


# ============================================================================
# 10 Stream skew
# ============================================================================


async def late_stream(dut, lateness, format16=False):
    bank = make_bank(64, 512, pitch=128, format16=format16)
    records = sector_records(1, fnumber=12)
    phases = [0, 0, lateness, 0] if lateness >= 0 else [-lateness, -lateness, 0, -lateness]
    tb, run = await start(dut, bank, records, phases=phases)
    await run_transmits(tb, run, bank, records, 1)
    for stream in range(4):
        extra = await tb.read(regs.extra_address(stream))
        tb.check(extra == 0, f"CNT_EXTRA[{stream}] {extra}")
    await finish_run(tb, run)
    tb.finish()


@cocotb.test()
async def stream_late_1(dut):
    """Stream 2 arrives one cycle after the others for the whole run: no missing or
    extra beat, no stream error, every record bit-exact in the rounded 16-bit
    format."""
    await late_stream(dut, 1, format16=True)


@cocotb.test()
async def stream_late_4(dut):
    """Stream 2 arrives four cycles after the others for the whole run: no missing or
    extra beat, no stream error, every record bit-exact."""
    await late_stream(dut, 4)


@cocotb.test()
async def stream_early_4(dut):
    """Stream 2 arrives four cycles before the others for the whole run: no
    missing or extra beat, no stream error, every record bit-exact."""
    await late_stream(dut, -4)


# ============================================================================
# 11 Producer index
# ============================================================================


@cocotb.test()
async def producer_never_ahead(dut):
    """RING_PRODUCER is read continuously over two transmits, the first with a write
    stall that starts mid-line so that lines are dropped while others are written,
    the second with random backpressure on every write channel: every slot that the
    producer index covers has its whole header in memory before the read returns,
    dropped lines are whole (samples 0), and the rest is bit-exact."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=128)
    records = sector_records(2, fnumber=12)
    tb, run = await start(dut, bank, records)
    header_cycle = {}

    def on_write(address, length):
        offset = address - run.ring.base
        if 0 <= offset < run.ring.slots * run.ring.slot_bytes:
            slot, within = divmod(offset, run.ring.slot_bytes)
            if within < regs.HEADER_BYTES:
                header_cycle.setdefault(slot, []).append(tb.timeline.cycle)

    tb.memory.write_listeners.append(on_write)
    published = 0
    violations = []

    async def watch(limit):
        nonlocal published
        while published < limit:
            value = await tb.read(regs.RING_PRODUCER) & 0xFFFF
            now = tb.timeline.cycle
            for slot in range(published, value):
                if len(header_cycle.get(slot, [])) < 2 or max(header_cycle[slot][:2]) > now:
                    violations.append((slot, value, now))
            published = max(published, value)
            await ClockCycles(dut.clk, 3)

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 1))
    tb.timeline.set_watchdog(3 * run.wait_budget(first) + 12000, "two windows")
    watcher = cocotb.start_soon(watch(4))
    await tb.cycles(9 * (model.READ_LAG + 120))
    tb.memory.stall_writes(3000)
    await watcher
    tb.memory.clear_stalls()

    dropped = 0
    for expected in first.records:
        got = run.ring.read_slot(expected.slot)
        tb.check(got.samples in (0, bank.window), f"line {expected.line} has {got.samples} samples")
        if got.status & regs.ST_DROPPED:
            dropped += 1
            expected.status |= model.DROPPED
            run.block.counters["line_drop"] += 1
    dut._log.info("%d lines dropped by the stall", dropped)
    tb.check(dropped > 0, "the stall dropped no line")

    tb.memory.set_stalls(seed=3, ready_fraction=0.5, channels=("aw", "w", "b"))
    later = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 2), cycle=later)
    await watch(8)
    tb.memory.clear_stalls()
    tb.check(not violations, f"producer passed unwritten headers: {violations[:4]}")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_LINE_DROP)
    tb.finish()


# ============================================================================
# Ring and record errors
# ============================================================================


@cocotb.test()
async def ring_full(dut):
    """A ring of six slots that the host does not release: the first transmit
    takes four slots, the second finds one free slot for its line 0 and drops
    lines 1 to 3 whole (nothing written, CNT_LINE_DROP 3, LINE_DROP raised).
    After the host releases the ring a third transmit wraps over slots 5 and 0
    to 2 and is bit-exact."""
    bank = make_bank(64, 256, tx_per_frame=3, pitch=64)
    records = sector_records(3, fnumber=8)
    tb, run = await start(dut, bank, records, ring_slots=6)
    await run_transmits(tb, run, bank, records[:2], 2)
    tb.check(len(run.windows[1].records) == 1 and len(run.windows[1].unplaced) == 3,
             "model did not drop three lines of the second transmit")
    tb.check(not run.ring.header_written(5), "slot 5 written while it could not be free")

    # The third transmit wraps over slots 0 to 2, so the first two are checked now
    run.check_records()
    run.windows.clear()
    await run.release()
    window = run.transmit(2, False, records[2], lanes_for(run, bank, records[2], 7),
                          cycle=run.trigger_cycle(tb.timeline.stream_cycle() + 64))
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "third transmit")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_LINE_DROP)
    tb.finish()


@cocotb.test()
async def record_errors(dut):
    """A frame of four transmits whose first record arrives 2,600 cycles after its
    read (past the deadline of period 240), whose second record steers the
    transmit axis beyond 45 degrees (rule V2), whose third record is read with
    SLVERR and whose fourth is valid: the first three windows run their timeline
    and write nothing, CNT_REC_LATE, CNT_REC_REJECT and CNT_REC_BUS_ERR are 1,
    RECORD_ERROR is raised and the fourth window is bit-exact."""
    bank = make_bank(64, 256, tx_per_frame=4, pitch=64)
    records = sector_records(4, fnumber=8)
    records[1] = model.make_record(tx_index=1, sine_tx=24000, fnumber=8, shape=1)
    tb, run = await start(dut, bank, records)
    tb.memory.read_delay[FRAME_TABLE_BASE] = 2600
    bad_read = FRAME_TABLE_BASE + 2 * regs.RECORD_BYTES
    tb.memory.read_fault = lambda address: bad_read <= address < bad_read + regs.RECORD_BYTES

    fetches = ["late", "ok", "bus_error", "ok"]
    for t in range(4):
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, records[t], lanes_for(run, bank, records[t], 60 + t),
                              cycle=cycle, fetch=fetches[t])
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await tb.cycles(400)
    tb.check([w.skip for w in run.windows] == ["late", "reject", "bus_error", None],
             f"model skips {[w.skip for w in run.windows]}")
    await run.wait_published(run.wait_budget(run.windows[-1]))
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)
    tb.finish()


@cocotb.test()
async def spread_limit(dut):
    """A frame of four transmits of W = 1,024, the first two steered at +45 degrees
    and the last two at -45 degrees. At each steering the first record's four line
    sines sit at the largest spread that rule V10 accepts (13 samples) and the
    second's one sample beyond it, so these records are not sector transmits.
    The accepted windows' records are bit-exact, their probed delays equal the
    model's and no window fault is counted. Each rejected record writes nothing to
    the ring from its trigger on, RING_PRODUCER ends at 8, CNT_REC_REJECT is 2 and
    RECORD_ERROR is raised."""
    bank = make_bank(64, 1024, tx_per_frame=4, pitch=256)
    limit = model.build.SINE_LIMIT_45
    records = []
    for centre in (limit, -limit):
        for spread in (13, 14):
            records.append(model.spread_record(bank, centre, fnumber=16, spread=spread,
                                               tx_index=len(records)))

    # Model preconditions
    n = np.arange(bank.window)
    for record in records:
        failed = model.validate(record, bank, record.tx_index)
        want = [] if record.tx_index % 2 == 0 else ["V10"]
        assert failed == want, f"tx {record.tx_index} fails {failed}, wanted {want}"
        integer = model.line_delays(record, bank.positions(), n) >> 6
        issued = model.weights(record, bank, n) != 0
        spread = np.where(issued, integer.max(axis=1) - integer.min(axis=1), 0)
        dut._log.info("tx %d sines %s: rule spread %.4f samples, largest integer spread %d",
                      record.tx_index, record.sine, model.spread_samples(record, bank), spread.max())
        if not failed:
            assert spread.max() == 13, f"limit record reaches an integer spread of {spread.max()}"

    tb, run = await start(dut, bank, records)
    monitor = delay_probe(tb)
    late_writes = []

    def on_write(address, length):
        offset = address - run.ring.base
        if run.windows and run.windows[-1].skip and 0 <= offset < run.ring.slots * run.ring.slot_bytes:
            if tb.timeline.stream_cycle() >= run.windows[-1].trigger_cycle:
                late_writes.append((run.windows[-1].tx_index, address))

    tb.memory.write_listeners.append(on_write)
    for t, record in enumerate(records):
        if monitor is not None:
            monitor.transfers.clear()
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, record, lanes_for(run, bank, record, 300 + t), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        await tb.cycles(1000)
        if window.skip is None:
            tb.check(len(window.records) == 4 and not window.result.window_fault,
                     f"model: tx {t} has {len(window.records)} records, window fault {window.result.window_fault}")
            if monitor is not None:
                worst, count, mismatches = monitor.check(window)
                dut._log.info("tx %d probed delays: %d channel-line samples, worst error %.4f sample",
                              t, count, worst)
                tb.check(count == window.issued, f"tx {t}: {count} delays probed, {window.issued} issued")
                tb.check(mismatches == 0, f"tx {t}: {mismatches} probed delays differ from the model")
            else:
                tb.check(False, "delay interface of the slices not found, applied delays not compared")
        else:
            tb.check(window.skip == "reject" and window.failed_rules == ["V10"] and not window.records,
                     f"model: tx {t} skip {window.skip}, rules {window.failed_rules}")

    tb.check(not late_writes, f"{len(late_writes)} ring writes after a rejected trigger, first {late_writes[:1]}")
    producer = await tb.read(regs.RING_PRODUCER) & 0xFFFF
    tb.check(producer == run.expected_producer == 8, f"RING_PRODUCER {producer}, model {run.expected_producer}")
    tb.check(run.block.counters["rec_reject"] == 2, f"model: {run.block.counters['rec_reject']} rejected records")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)
    tb.finish()


# ============================================================================
# Registers and banks at the top level
# ============================================================================


@cocotb.test()
async def commit_after_prefetch(dut):
    """Design-review finding R2 at the top level. In a frame of two transmits of
    W = 512, once the second trigger has prefetched the next frame's first record
    with the active bank, a new bank is committed whose frame-table base and PITCH
    differ, and whose table holds another record 0. The next frame start swaps
    the banks: its window is bit-exact with the model for the new bank and the
    new table's record, and the new base is read."""
    bank = make_bank(64, 512, tx_per_frame=2, pitch=256)
    records = sector_records(2, fnumber=12)
    tb, run = await start(dut, bank, records)
    new_bank = bank.copy()
    new_bank.pitch = 192
    new_bank.frame_table = FRAME_TABLE_BASE + 0x10000
    new_records = sector_records(2, angles=(-35, 25), fnumber=12)
    run.load_frame_table(new_records, new_bank.frame_table)

    first = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 1))
    tb.timeline.set_watchdog(3 * run.wait_budget(first) + 8000, "three windows")
    await run.wait_recorded(first)
    await run.wait_published(run.wait_budget(first))
    second = run.transmit(1, False, records[1], lanes_for(run, bank, records[1], 2),
                          cycle=run.trigger_cycle(tb.timeline.stream_cycle() + 64))
    await tb.cycles(9 * 60)
    old_reads = [address for address, _ in tb.memory.read_bursts if address == FRAME_TABLE_BASE]
    dut._log.info("record 0 of the old table read %d times before the commit", len(old_reads))
    tb.check(len(old_reads) >= 2, "the next frame's first record was not prefetched before the commit")
    await run.write_shadow(new_bank)
    await run.commit()
    await run.wait_recorded(second)
    await run.wait_published(run.wait_budget(second))

    third = run.transmit(0, True, new_records[0], lanes_for(run, new_bank, new_records[0], 3),
                         cycle=run.trigger_cycle(tb.timeline.stream_cycle() + 64))
    tb.check(third.bank.pitch == 192 and third.record is new_records[0], "model: new bank not in force")
    await run.wait_recorded(third)
    await run.wait_published(run.wait_budget(third))
    new_reads = [address for address, _ in tb.memory.read_bursts if address == new_bank.frame_table]
    tb.check(new_reads, "the new frame table was never read")
    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 2, f"BANK_GEN {generation}")
    await finish_run(tb, run)
    tb.finish()


@cocotb.test()
async def interrupt_moderation(dut):
    """IRQ_MOD_COUNT 3 and IRQ_MOD_HOLDOFF 3,000 with only RECORD_DONE enabled. One
    transmit publishes four records: RECORD_DONE is set by the count when the
    producer index reads 4. After the host clears it, the fourth record's timer
    sets it again no earlier than 3,000 cycles after that record's header write
    and no later than 3,000 cycles after the producer index was seen at 4, plus
    the polling gap. o_irq follows the cause."""
    holdoff = 3000
    bank = make_bank(64, 512, pitch=128)
    records = sector_records(1, fnumber=12)
    tb, run = await start(dut, bank, records)
    await run.setup_interrupts(enable=regs.IRQ_RECORD_DONE, count=3, holdoff=holdoff)
    header_cycles = []

    def on_write(address, length):
        offset = address - run.ring.base
        if 0 <= offset < run.ring.slots * run.ring.slot_bytes and offset % run.ring.slot_bytes < regs.HEADER_BYTES:
            header_cycles.append(tb.timeline.cycle)

    tb.memory.write_listeners.append(on_write)
    window = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 4))
    tb.timeline.set_watchdog(run.wait_budget(window) + holdoff + 8000, "window and hold-off")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    seen = tb.timeline.cycle
    status = await tb.read(regs.IRQ_STATUS)
    tb.check(status & regs.IRQ_RECORD_DONE, f"IRQ_STATUS 0x{status:x}: count of 3 did not set RECORD_DONE")
    tb.check(dut.irq.value == 1, "o_irq low with RECORD_DONE set and enabled")
    await tb.write(regs.IRQ_STATUS, regs.IRQ_RECORD_DONE)
    last_header = max(header_cycles)

    set_at = None
    while tb.timeline.cycle < seen + holdoff + 400:
        value = await tb.read(regs.IRQ_STATUS)
        if value & regs.IRQ_RECORD_DONE:
            set_at = tb.timeline.cycle
            break
        await tb.cycles(8)
    dut._log.info("last header write at cycle %d, producer seen at %d, RECORD_DONE set again by %s",
                  last_header, seen, set_at)
    tb.check(set_at is not None, "the hold-off timer never set RECORD_DONE")
    if set_at is not None:
        tb.check(set_at >= last_header + holdoff, f"RECORD_DONE set {last_header + holdoff - set_at} cycles early")
        tb.check(set_at <= seen + holdoff + 40, f"RECORD_DONE set {set_at - seen - holdoff} cycles late")
        tb.check(dut.irq.value == 1, "o_irq low after the hold-off")
    await run.setup_interrupts()
    await finish_run(tb, run)
    tb.finish()


@cocotb.test()
async def commit_in_trigger_cycle(dut):
    """A COMMIT write performed in the cycle of an accepted frame-start trigger
    (cover point C9), and so accepted one cycle before the trigger, is not
    applied by that trigger: BANK_GEN stays at 1,
    COMMIT_PENDING stays set and the window uses the old bank. The next frame
    start applies it. Five transmits of W = 256 in frames of two, the new bank
    having other gains, every record bit-exact."""
    bank = make_bank(64, 256, tx_per_frame=2, pitch=64)
    records = sector_records(2, fnumber=8)
    tb, run = await start(dut, bank, records)
    new_bank = bank.copy()
    new_bank.gain[:, :] = 11000

    for t in range(5):
        record = records[t % 2]
        if t == 2:
            await run.write_shadow(new_bank)
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        if t == 2:
            accepted = []
            tb.timed_write(cycle - 1, regs.COMMIT, 1, accepted)
        window = run.transmit(t % 2, t % 2 == 0, record, lanes_for(run, run.block.active, record, 80 + t),
                              cycle=cycle)
        if t == 2:
            response = await tb.take_response()
            tb.check(accepted == [True], f"COMMIT not accepted in the cycle before the trigger ({accepted})")
            tb.check(response == 0, f"COMMIT answered {response}")
            tb.cover["C9 commit performed in the cycle of an accepted frame-start trigger"] += int(accepted == [True])
            run.block.commit(run.shadow)
            run.commit_pending = True
            status = await tb.read(regs.STATUS)
            tb.check(status & regs.STATUS_COMMIT_PENDING, f"STATUS 0x{status:x}: commit applied by its own trigger")
            generation = await tb.read(regs.BANK_GEN)
            tb.check(generation == 1, f"BANK_GEN {generation} after the trigger of the commit cycle")
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
    tb.check([w.generation for w in run.windows] == [1, 1, 1, 1, 2],
             f"model generations {[w.generation for w in run.windows]}")
    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 2, f"BANK_GEN {generation} at the end")
    tb.require_cover(["C9 commit performed in the cycle of an accepted frame-start trigger"])
    await finish_run(tb, run)
    tb.finish()


CLEAR_OFFSETS = range(-2, 9)

# The overrun counts in t + 1, where the clear accepted in t is performed
CLEAR_LAST_KEEPING = 0
CLEAR_POINTS = {
    "counter": "C10 counter clear in the cycle it counts",
    "cause": "C10 W1C in the cycle its cause sets",
}


@cocotb.test()
async def clear_in_event_cycle(dut):
    """Overrun triggers during one window of W = 2,048, each met by a counter clear
    of CNT_TRIG_OVERRUN, or a W1C of TRIG_OVERRUN, accepted on the trigger's edge
    plus -2 to 8 cycles. An overrun in cycle t counts and sets its cause in t + 1,
    and a write accepted in a is performed in a + 1, so the clear accepted in t is
    performed in the cycle of the event and keeps it (cover point C10). The value
    read afterwards must be 1 (or set) for offsets up to 0 and 0 (or clear) from
    offset 1 on."""
    bank = make_bank(64, 2048, pitch=256)
    records = sector_records(1, fnumber=16)
    tb, run = await start(dut, bank, records)
    await run.setup_interrupts(enable=regs.IRQ_RECORD_DONE)
    window = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 9))
    tb.timeline.set_watchdog(run.wait_budget(window) + 8000, "window")
    await tb.cycles(9 * 20)

    for kind, address, value in (("counter", regs.CNT_TRIG_OVERRUN, 0), ("cause", regs.IRQ_STATUS,
                                                                          regs.IRQ_TRIG_OVERRUN)):
        results = []
        for offset in CLEAR_OFFSETS:
            await tb.write(address, value if kind == "cause" else 0)
            cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 12)
            accepted = []
            tb.timed_write(cycle + offset, address, value, accepted)
            run.overrun_trigger(cycle, 0, False)
            await tb.cycles(max(cycle + offset - tb.timeline.stream_cycle(), 0) + 4)
            response = await tb.take_response()
            tb.check(accepted == [True] and response == 0, f"{kind} clear at offset {offset}: "
                                                            f"accepted {accepted}, response {response}")
            await tb.cycles(20)
            read = await tb.read(address)
            results.append(int(read & regs.IRQ_TRIG_OVERRUN != 0) if kind == "cause" else read)
        expected = [int(offset <= CLEAR_LAST_KEEPING) for offset in CLEAR_OFFSETS]
        dut._log.info("%s after a clear at trigger offsets %s: %s, expected %s", kind, list(CLEAR_OFFSETS),
                      results, expected)
        tb.check(results == expected, f"{kind}: values {results} after clears at offsets {list(CLEAR_OFFSETS)}, "
                                      f"expected {expected}")
        kept = results[CLEAR_OFFSETS.index(CLEAR_LAST_KEEPING)]
        tb.cover[CLEAR_POINTS[kind]] += int(kept == 1)
    tb.require_cover(list(CLEAR_POINTS.values()))

    # The model counts every overrun, the block only those after the last clear
    await tb.write(regs.CNT_TRIG_OVERRUN, 0)
    await tb.write(regs.IRQ_STATUS, regs.IRQ_TRIG_OVERRUN)
    run.block.counters["trig_overrun"] = 0
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    await run.setup_interrupts()
    await finish_run(tb, run)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

# Plan test name and the testbench cases that make it up
PLAN = {
    "test_one_transmit": ["single_transmit"],
    "test_back_to_back": ["back_to_back_256", "back_to_back_16384", "back_to_back_phases"],
    "test_trigger_cases": ["trigger_during_tail", "trigger_overrun_held_frame_start"],
    "test_reset": ["reset_mid_traffic"],
    "test_sram_accesses": ["sram_accesses"],
    "test_delay_bounds": ["delay_bounds"],
    "test_bus_errors": ["bus_errors"],
    "test_last_window": ["last_window_complete"],
    "test_mask_commit": ["dead_mask_commit"],
    "test_missing_beat": ["missing_beat"],
    "test_fifo_overflow": ["dma_stall_overflow"],
    "test_stream_skew": ["stream_late_1", "stream_late_4", "stream_early_4"],
    "test_producer_order": ["producer_never_ahead"],
    "test_ring_full": ["ring_full"],
    "test_record_errors": ["record_errors"],
    "test_spread_limit": ["spread_limit"],
    "test_steering": ["steering_sweep"],
    "test_commit_after_prefetch": ["commit_after_prefetch"],
    "test_register_races": ["interrupt_moderation", "commit_in_trigger_cycle", "clear_in_event_cycle"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
