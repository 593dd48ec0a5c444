# ============================================================================
# test_top_multiline.py  Eight- and sixteen-line transmits on the small build
# ============================================================================

import copy

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles

import model
from model.records import group_spread_samples, line_aims, rule_v19, rule_v20, validate_wide
from tb import regs, top_build
from tb.clock_monitor import LANE_NETS, GatedClockMonitor
from tb.last_output import data_beats
from tb.monitors import DelayMonitor
from tb.scenario import FRAME_TABLE_BASE, TopRun, sector_scatterers, with_iq
from test_top import (finish_after_last_output, make_bank, measure_window, run_after_last_output, run_transmits,
                      sector_records, start)
from test_top_iq import PHASE_INC, check_iq_window, lowpass

BUILD = "gmb_bf64"
CHANNELS = 64

# Frame tables: 128-byte records from the usual base, four-line records of
# mixed runs far enough above it that no wide transmit index reaches them
WIDE_TABLE_SPAN = regs.WIDE_RECORD_BYTES * 4096
FOUR_LINE_TABLE = FRAME_TABLE_BASE + WIDE_TABLE_SPAN

GAIN_SEED = 20261221
POSITIVE_BOUND = {4: 248, 8: 247, 16: 245}
NEGATIVE_BOUND = -248

# ============================================================================
# Banks and records
# ============================================================================


def wide_bank(lines, window, tx_per_frame=1, pitch=256, channels=CHANNELS, seed=GAIN_SEED, **fields):
    """Bank of L lines with remapped lanes, offsets and a gain table of its own for every line."""
    bank = make_bank(channels, window, tx_per_frame=tx_per_frame, pitch=pitch, **fields)
    bank.line_mode = model.frames.LINE_MODES[lines]
    rng = np.random.default_rng(seed + lines)
    bank.gain = rng.integers(12000, 24000, (4, model.build.TABLE_POINTS))
    bank.upper_gain = rng.integers(12000, 24000, (12, model.build.TABLE_POINTS))
    assert bank.lines == lines
    return bank


def four_line_bank(window, tx_per_frame=1, pitch=256, **fields):
    bank = make_bank(CHANNELS, window, tx_per_frame=tx_per_frame, pitch=pitch, **fields)
    bank.frame_table = FOUR_LINE_TABLE
    return bank


# Rule V17 as the Design Specification (Validation of wide records) gives it,
# 125 Dtx <= 512 F^2 focused and 625 Dtx <= 768 F^2 diverging, computed here
# apart from the model
DIRECTION_LIMIT = {False: (125, 512), True: (625, 768)}


def direction_deviation(record):
    return max(abs(sine - record.sine_tx) for sine in record.sine)


def direction_rule(record):
    scale, factor = DIRECTION_LIMIT[bool(record.diverging)]
    return (all(abs(sine) <= 23170 for sine in record.sine)
            and scale * direction_deviation(record) <= factor * record.fnumber ** 2)


def direction_fnumber(records):
    """Smallest F-number code, at least 16, at which V17 admits every record."""
    code = 16
    for record in records:
        scale, factor = DIRECTION_LIMIT[bool(record.diverging)]
        while scale * direction_deviation(record) > factor * code * code:
            code += 1
    assert code <= 0xFF, "no F-number of one byte admits these lines"
    return code


def require_accepted(records, bank):
    for record in records:
        failed = validate_wide(record, bank, record.tx_index)
        assert not failed, f"tx {record.tx_index} rejected by the model: {failed}"
        assert direction_rule(record), f"tx {record.tx_index} breaks V17 of the specification"
    return records


def wide_frame(lines, bank, count=1, first_group=None, diverging=True, **options):
    """Transmits of L distinct sector lines each, transmit indices 0 on, accepted by the model.

    A 16-line diverging record takes its lines at half the sector's pitch,
    the widest that rule V17 admits.
    """
    if lines == 16 and diverging:
        options.setdefault("line_pitch", 0.5)
    if first_group is None:
        first_group = 2 if lines == 16 else 5
    records = model.multiline_frame(lines, count, diverging=diverging, first_group=first_group, **options)
    if "fnumber" not in options:
        options["fnumber"] = direction_fnumber(records)
        records = model.multiline_frame(lines, count, diverging=diverging, first_group=first_group, **options)
    return require_accepted(records, bank)


def with_index(record, tx_index):
    result = copy.copy(record)
    result.tx_index = tx_index
    return result


def source_of(record):
    """Virtual source (x_v, z_v) in u of a diverging record, None for a focused one."""
    if not getattr(record, "diverging", False):
        return None
    return record.source_x / 32, record.source_z / 32


def wide_lanes(run, bank, record, seed):
    scatterers = sector_scatterers(record.sine_tx, bank.window, seed=seed)
    return run.window_lanes(bank, scatterers, seed=seed, source=source_of(record))


# ============================================================================
# Runs
# ============================================================================


async def start_wide(dut, bank, records, ring_slots=64, **options):
    """Reset, configure with a wide bank and enable, every cause enabled."""
    tb, run = await start(dut, bank, records, ring_slots=ring_slots, **options)
    tb.memory.wide_tables.append((bank.frame_table, WIDE_TABLE_SPAN))
    tb.memory.protocol.log = tb.dut._log.error
    await run.setup_interrupts(enable=regs.IRQ_ALL_WIDE)
    return tb, run


def load_table(tb, run, bank, records):
    """Frame table of a later bank, marked for eight-beat reads when it is wide."""
    run.load_frame_table(records, bank.frame_table)
    if bank.line_mode:
        tb.memory.wide_tables.append((bank.frame_table, WIDE_TABLE_SPAN))


async def run_wide(tb, run, banks, records, seed, fetches=None, frame_starts=None, before=None, after=None):
    """Every record in turn, each trigger 64 cycles after the records before are published.

    ``banks`` is the bank of every transmit's stimulus, or one bank for all.
    ``before(t)`` runs ahead of trigger t and ``after(t, window)`` once it is published.
    """
    for t, record in enumerate(records):
        bank = banks[t] if isinstance(banks, (list, tuple)) else banks
        if before is not None:
            await before(t)
        cycle = None if not run.windows else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        frame_start = t == 0 if frame_starts is None else frame_starts[t]
        window = run.transmit(record.tx_index, frame_start, record, wide_lanes(run, bank, record, seed + t),
                              cycle=cycle, fetch=(fetches or {}).get(t, "ok"))
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        if after is not None:
            await after(t, window)
    return run.windows


def expected_causes(run):
    """Interrupt causes that the model's counters raise."""
    counters = run.block.counters
    causes = 0
    if counters["records"]:
        causes |= regs.IRQ_RECORD_DONE
    if counters["rec_reject"] or counters["rec_late"] or counters["rec_bus_err"]:
        causes |= regs.IRQ_RECORD_ERROR
    if counters["line_drop"]:
        causes |= regs.IRQ_LINE_DROP
    if counters["trig_overrun"]:
        causes |= regs.IRQ_TRIG_OVERRUN
    if any(counters[f"missing{stream}"] for stream in range(run.build.streams)):
        causes |= regs.IRQ_STREAM_ERROR
    if counters["win_fault"]:
        causes |= regs.IRQ_FAULT
    if model.expected_causes(run.block)["COMPOUND_LOSS"]:
        causes |= regs.IRQ_COMPOUND_LOSS
    return causes


async def finish_wide(tb, run, extra=None):
    """Records bit-exact, counters, CNT_LOST_COMP, interrupt causes and STICKY_ERR against the model."""
    checked = run.check_records()
    tb.check(checked == sum(len(window.records) for window in run.windows), f"{checked} records compared")
    await run.check_counters(extra)
    wanted = expected_causes(run)
    status = await tb.check_irq_level()
    tb.check(status & regs.IRQ_ALL_WIDE == wanted, f"IRQ_STATUS 0x{status:x}, model 0x{wanted:x}")
    sticky = await tb.read(regs.STICKY_ERR)
    lost = model.expected_causes(run.block)["STICKY_ERR[2]"]
    want = (regs.STICKY_COMPOUND_LOSS if lost else 0) | (regs.STICKY_WINDOW_FAULT if run.block.counters["win_fault"]
                                                          else 0)
    tb.check(sticky == want, f"STICKY_ERR 0x{sticky:x}, model 0x{want:x}")
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_DMA_IDLE, f"STATUS 0x{status:x} shows the DMA busy at the end")


def check_skips(tb, run, skips):
    got = [window.skip for window in run.windows]
    tb.check(got == skips, f"model skips {got}, test expects {skips}")


# ============================================================================
# Measurements
# ============================================================================


def ram_accesses(dut):
    return int(dut.ram_accesses.value)


def log_sram(tb, run, window, accesses, label):
    """SRAM accesses of one window per channel and input sample, logged.

    Every data beat of a record is written into the line FIFO once and read
    once, so the count must at least hold the model's buffer and compounding
    store accesses and those beats. No limit applies beyond four lines.
    """
    inputs = window.bank.channels * (window.bank.window + model.READ_LAG)
    buffer = window.result.sram["writes"] + window.result.sram["fill_reads"] + window.result.sram["advance_reads"]
    store = sum((getattr(window, "store", None) or {}).values())
    fifo = 2 * sum(data_beats(record) for record in window.records)
    tb.dut._log.info("%s: %d SRAM accesses, %.4f per channel per input sample (model: buffer %.4f, compounding "
                     "store %d accesses, line FIFO %d accesses)", label, accesses, accesses / inputs,
                     buffer / inputs, store, fifo)
    tb.check(accesses >= buffer + store + fifo,
             f"{label}: {accesses} SRAM accesses, fewer than the model's {buffer} buffer and {store} store "
             f"accesses and {fifo} line FIFO accesses")
    return accesses / inputs


async def measured_transmits(tb, run, bank, records, seed, monitor, label):
    """Transmits one by one with the error-to-signal, the applied delays and the SRAM accesses of each."""
    for t, record in enumerate(records):
        if monitor is not None:
            monitor.transfers.clear()
        before = ram_accesses(tb.dut)
        cycle = None if not run.windows else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(record.tx_index, t == 0, record, wide_lanes(run, bank, record, seed + t), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        await ClockCycles(tb.dut.clk, 20)
        kind = "diverging" if record.diverging else "focused"
        where = f"{label}, {kind}, F-number {record.fnumber / 16:.2f}"
        log_sram(tb, run, window, ram_accesses(tb.dut) - before, where)
        measure_window(tb, run, window, monitor, where)


# ============================================================================
# 1 Lines, geometry and formats
# ============================================================================


async def lines_rf(dut, lines):
    """One focused and one diverging transmit of W = 2,048 of L distinct sector lines."""
    bank = wide_bank(lines, 2048, tx_per_frame=2)
    focused = wide_frame(lines, bank, diverging=False)
    diverging = [with_index(record, 1) for record in wide_frame(lines, bank)]
    records = require_accepted(focused + diverging, bank)
    tb, run = await start_wide(dut, bank, records, ring_slots=2 * lines)
    monitor = DelayMonitor.attach(tb, lines)
    await measured_transmits(tb, run, bank, records, 10 * lines, monitor, f"{lines} lines")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def lines8_rf(dut):
    """A focused and a diverging transmit of W = 2,048, each with eight distinct sector
    lines in two line groups: every record bit-exact, error-to-signal at most -45 dB
    against the double model, every applied delay of the eight lines within 1/32
    sample of the exact geometry and equal to the model's, ISSUED equal to the
    model, header fields contrib 1, lines 8 and the mode bits, SRAM accesses logged."""
    await lines_rf(dut, 8)


@cocotb.test()
async def lines16_rf(dut):
    """lines8_rf with sixteen lines in four distinct line groups."""
    await lines_rf(dut, 16)


async def lines_iq(dut, lines, decimation, format16):
    """One diverging IQ transmit of W = 2,048 of L distinct sector lines."""
    bank = wide_bank(lines, 2048, format16=format16)
    bank = with_iq(bank, decimation, PHASE_INC, lowpass(decimation))
    records = wide_frame(lines, bank)
    tb, run = await start_wide(dut, bank, records, ring_slots=2 * lines)
    await run_wide(tb, run, bank, records, 30 * lines)
    label = f"{lines} lines, IQ{16 if format16 else 24}, D = {1 << decimation}"
    check_iq_window(tb, run, run.windows[0], label)
    for expected in run.windows[0].records:
        tb.check(expected.iq and expected.samples == bank.window >> decimation,
                 f"model: line {expected.line} is not an IQ record of {bank.window >> decimation} outputs")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def lines8_iq16_d8(dut):
    """A diverging transmit of eight lines, IQ16 at D = 8: every IQ record bit-exact,
    IQ error-to-signal at most -45 dB, IQ_OPS and CNT_IQ_SAT equal to the model's
    counts of both lanes."""
    await lines_iq(dut, 8, 3, True)


@cocotb.test()
async def lines16_iq24_d2(dut):
    """lines8_iq16_d8 with sixteen lines, IQ24 at D = 2."""
    await lines_iq(dut, 16, 1, False)


@cocotb.test()
async def zone_of_8_at_depth_0(dut):
    """A 16-line diverging transmit of W = 1,024 whose zone 0, from depth 0, has knots 8
    samples apart (review row M2): bit-exact, and every applied delay of the 16
    lines within 1/32 sample of the exact geometry and equal to the model's."""
    bank = wide_bank(16, 1024)
    records = wide_frame(16, bank)
    assert records[0].spacing[0] == 3 and records[0].zone_bound[0] > 0
    tb, run = await start_wide(dut, bank, records, ring_slots=16)
    monitor = DelayMonitor.attach(tb, 16)
    await run_wide(tb, run, bank, records, 400)
    measure_window(tb, run, run.windows[0], monitor, "16 lines, 8-sample knots from depth 0")
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# 2 Record limits
# ============================================================================

SPREAD_WINDOW = 2048
SPREAD_FNUMBER = {False: 14, True: 24}
SPREAD_DISTANCE = 2100.0
EDGE_SINE = 23170


def spread_record(sign, dsig, diverging, tx_index):
    """16-line record at sign * 45 degrees whose group 3 spans ``dsig`` from the edge line inward.

    Lines 0 to 11 lie on the middle of group 3, so only group 3 can break V20.
    A diverging record has its source behind the array opposite that middle
    direction, so that the transmit terms of the group differ little.
    """
    edge = sign * EDGE_SINE
    inner = edge - sign * dsig
    group = [inner + (edge - inner) * j // 3 for j in range(4)]
    middle = (edge + inner) // 2
    options = {}
    if diverging:
        source = model.group_sources(1, middle, SPREAD_DISTANCE)[0]
        options = dict(model.frames.DIVERGING_ZONES, source=source)
    return model.make_wide_record(lines=16, tx_index=tx_index, sine_tx=middle, sines=[middle] * 12 + group,
                                  fnumber=SPREAD_FNUMBER[diverging], shape=1, **options)


def largest(holds, low, high):
    """Largest integer in low to high for which holds() is true, given holds(low)."""
    assert holds(low)
    if holds(high):
        return high
    while high - low > 1:
        middle = (low + high) // 2
        low, high = (middle, high) if holds(middle) else (low, middle)
    return low


def spread_records(bank, diverging):
    """At +45 and -45 degrees: the group spread at 13 samples, at 14 samples, and one unit of
    sine beyond 13 at +45 degrees. Returns the records and the spreads in samples."""
    records = []
    for sign in (1, -1):
        top = largest(lambda d: rule_v20(spread_record(sign, d, diverging, 0), bank, 0), 0, 4000)
        records.append((sign, "13", top))
    for sign in (1, -1):
        top = largest(lambda d: group_spread_samples(spread_record(sign, d, diverging, 0), bank, 3) <= 14.0,
                      0, 4000)
        records.append((sign, "14", top))
    records.append((1, "13+", records[0][2] + 1))
    built = [spread_record(sign, dsig, diverging, t) for t, (sign, _, dsig) in enumerate(records)]
    spreads = [group_spread_samples(record, bank, 3) for record in built]
    return built, spreads


async def spread_limit(dut, diverging):
    bank = wide_bank(16, SPREAD_WINDOW, tx_per_frame=5)
    records, spreads = spread_records(bank, diverging)
    for record, spread in zip(records[:2], spreads[:2]):
        assert 12.9 < spread <= 13.0 and validate_wide(record, bank, record.tx_index) == []
    for record, spread in zip(records[2:4], spreads[2:4]):
        assert 13.9 < spread <= 14.0 and validate_wide(record, bank, record.tx_index) == ["V20"]
    assert validate_wide(records[4], bank, 4) == ["V20"]
    assert all(direction_rule(record) for record in records)
    if diverging:
        aims = line_aims(records[0])[12:]
        assert max(aims) > min(aims), "the diverging group has no transmit term"
        assert all(record.diverging for record in records)

    tb, run = await start_wide(dut, bank, records, ring_slots=32)
    await run_wide(tb, run, bank, records, 500 + 10 * diverging)
    check_skips(tb, run, [None, None, "reject", "reject", "reject"])
    kind = "diverging" if diverging else "focused"
    dut._log.info("%s group spreads %s samples", kind, ", ".join(f"{spread:.3f}" for spread in spreads))
    faults = await tb.read(regs.CNT_WIN_FAULT)
    tb.check(faults == 0, f"CNT_WIN_FAULT {faults} with the group spread at 13 samples")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def spread_limit_focused(dut):
    """Focused 16-line records of W = 2,048 whose group 3 reaches +45 or -45 degrees:
    the group spread at 13 samples is accepted (bit-exact, no window fault), at 14
    samples and one unit of sine beyond 13 it is rejected (CNT_REC_REJECT 3,
    RECORD_ERROR, no records), review row M1."""
    await spread_limit(dut, False)


@cocotb.test()
async def spread_limit_diverging(dut):
    """spread_limit_focused with diverging records whose group spread holds the
    transmit term of a source 2,100 u behind the array."""
    await spread_limit(dut, True)


DELAY_BOUND_PITCH = 325


def steepest_record(bank, lines, tx_index):
    """Record whose lines all take the steepest sine that V19 accepts."""
    def build(sine):
        return model.make_wide_record(lines=lines, tx_index=tx_index, sine_tx=sine, sines=[sine] * lines,
                                      fnumber=16, shape=1)

    return build(largest(lambda sine: rule_v19(build(sine), bank, 0), 0, EDGE_SINE))


def floor_record(bank, lines, tx_index):
    """Diverging record on the array axis with its source moved sideways to the V19 floor."""
    def build(offset):
        record = model.make_wide_record(lines=lines, tx_index=tx_index, sine_tx=0, sines=[0] * lines, fnumber=16,
                                        shape=1, source=(0.0, -2100.0), **model.frames.DIVERGING_ZONES)
        record.source_x = offset
        return record

    return build(largest(lambda offset: rule_v19(build(offset), bank, 0), 0, 1 << 20))


async def delay_bounds(dut, lines):
    bank = wide_bank(lines, 2048, tx_per_frame=2, pitch=DELAY_BOUND_PITCH)
    records = require_accepted([steepest_record(bank, lines, 0), floor_record(bank, lines, 1)], bank)
    tb, run = await start_wide(dut, bank, records, ring_slots=2 * lines)
    await run_wide(tb, run, bank, records, 600 + lines)

    n = np.arange(bank.window)
    reached = []
    for window in run.windows:
        relative = np.where((window.result.weights != 0)[:, None, :],
                            window.result.delays / 64 - n[None, None, :], np.nan)
        reached.append((float(np.nanmin(relative)), float(np.nanmax(relative))))
        dut._log.info("%d lines, tx %d: relative delays %.3f to %.3f samples", lines, window.tx_index,
                      *reached[-1])
    bound = POSITIVE_BOUND[lines]
    tb.check(reached[0][1] >= bound - 0.5, f"the steepest record reached only {reached[0][1]:.3f} of +{bound}")
    tb.check(reached[0][1] <= bound, f"the steepest record passes +{bound}: {reached[0][1]:.3f}")
    tb.check(reached[1][0] >= NEGATIVE_BOUND, f"the floor record passes {NEGATIVE_BOUND}: {reached[1][0]:.3f}")
    faults = await tb.read(regs.CNT_WIN_FAULT)
    tb.check(faults == 0, f"CNT_WIN_FAULT {faults}")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def delay_bounds_8(dut):
    """W = 2,048, PITCH 325, eight lines: the steepest common sine that V19 accepts takes
    a channel to within half a sample of the +247 bound of eight lines, and a
    diverging record with its source moved sideways to the V19 floor approaches
    -248 (logged). Both bit-exact, no window fault."""
    await delay_bounds(dut, 8)


@cocotb.test()
async def delay_bounds_16(dut):
    """delay_bounds_8 with sixteen lines and their +245 bound."""
    await delay_bounds(dut, 16)


ERROR_WINDOW = 512


def broken_records(bank):
    """One record per rule of 8- and 16-line banks that the record alone can break, each
    failing that rule alone in the model, then an accepted record.

    V20 is left to the spread-limit cases, because at this window and pitch every
    record whose group spread passes 13 samples also breaks V17.
    """
    lines = bank.lines
    good = wide_frame(lines, bank)[0]
    broken = {}

    record = copy.copy(good)
    record.overlap = True
    broken["V12"] = record

    broken["V14"] = model.make_wide_record(lines=lines, group_size=9, position=0, fnumber=16)

    record = model.make_wide_record(lines=lines, sine_tx=1000, sines=[1000] * lines, fnumber=16,
                                    source=(0.0, -2100.0), **model.frames.DIVERGING_ZONES)
    record.cosine = (record.cosine[0] + 1,) + record.cosine[1:]
    broken["V16"] = record

    limit = 512 * 16 * 16 // 125
    broken["V17"] = model.make_wide_record(lines=lines, sine_tx=0, sines=[0] * (lines - 1) + [limit + 1], fnumber=16)

    record = model.make_wide_record(lines=lines, fnumber=16, source=(0.0, -2100.0), **model.frames.DIVERGING_ZONES)
    record.source_x, record.source_z = 255, -65535
    broken["V18"] = record

    record = floor_record(bank, lines, 0)
    record.source_x += 1
    broken["V19"] = record

    records = []
    for t, (rule, record) in enumerate(broken.items()):
        record = with_index(record, t)
        failed = validate_wide(record, bank, t)
        assert failed == [rule], f"{rule} record fails {failed} in the model"
        records.append(record)
    records.append(with_index(good, len(records)))
    require_accepted(records[-1:], bank)
    return list(broken), records


@cocotb.test()
async def record_errors_wide(dut):
    """Each rule of 8- and 16-line records broken once. A 16-line bank of W = 512 takes
    records that break V12, V14, V16, V17, V18 and V19 alone, then an accepted
    record. Then frame changes bring a 16-line bank with IQ at D = 1 (V13), a bank
    with LINE_MODE 3 and a 16-line bank whose frame table has bit 6 set (both V11,
    rejected without a record read). Every broken record is rejected (CNT_REC_REJECT
    9, RECORD_ERROR, no records), the V11 banks issue no read, and the accepted
    record is bit-exact. V15 is broken in the compounding cases and V20 in the
    spread-limit cases."""
    bank = wide_bank(16, ERROR_WINDOW, tx_per_frame=7, pitch=128)
    rules, records = broken_records(bank)

    full_rate = with_iq(wide_bank(16, ERROR_WINDOW, pitch=128), 0, PHASE_INC, lowpass(0))
    full_rate.frame_table = FRAME_TABLE_BASE + 2 * WIDE_TABLE_SPAN
    full_rate_records = [model.make_wide_record(lines=16, fnumber=16)]
    assert validate_wide(full_rate_records[0], full_rate, 0) == ["V13"]

    no_lines = wide_bank(16, ERROR_WINDOW, pitch=128)
    no_lines.line_mode = 3
    no_lines.frame_table = FRAME_TABLE_BASE + 3 * WIDE_TABLE_SPAN
    crossing = wide_bank(16, ERROR_WINDOW, pitch=128)
    crossing.frame_table = FRAME_TABLE_BASE + 4 * WIDE_TABLE_SPAN + 0x40
    crossing_records = [model.make_wide_record(lines=16, fnumber=16)]
    assert validate_wide(crossing_records[0], crossing, 0) == ["V11"]

    tb, run = await start_wide(dut, bank, records, ring_slots=32)
    await run_wide(tb, run, bank, records, 700)

    later = [(full_rate, full_rate_records, "V13"), (no_lines, full_rate_records, "V11 LINE_MODE 3"),
             (crossing, crossing_records, "V11 base bit 6")]
    for index, (next_bank, next_records, rule) in enumerate(later):
        load_table(tb, run, next_bank, next_records)
        await run.write_shadow(next_bank)
        await run.commit()
        await run_wide(tb, run, next_bank, next_records, 720 + index, frame_starts=[True])
        rules.append(rule)

    check_skips(tb, run, ["reject"] * 6 + [None] + ["reject"] * 3)
    for window, rule in zip([w for w in run.windows if w.skip], rules):
        tb.check(not window.records, f"model: the {rule} window writes records")
        dut._log.info("tx %d rejected by %s (model %s)", window.tx_index, rule, window.failed_rules)
    for next_bank in (no_lines, crossing):
        reads = [address for address, _ in tb.memory.read_bursts
                 if next_bank.frame_table <= address < next_bank.frame_table + WIDE_TABLE_SPAN]
        tb.check(not reads, f"record read at {[hex(a) for a in reads]} of a bank that V11 rejects")
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# 3 Back to back, stalls, reset and frame changes
# ============================================================================

BACK_TO_BACK_PITCH = 0.1


def back_to_back_records(bank, count):
    """Focused 16-line transmits with lines a tenth of the sector's pitch apart, so that every
    channel is inside the aperture in the deep half of the window."""
    return wide_frame(16, bank, count=count, diverging=False, first_group=3, line_pitch=BACK_TO_BACK_PITCH)


async def back_to_back(dut, window, count, pitch):
    bank = wide_bank(16, window, tx_per_frame=count, pitch=pitch)
    records = back_to_back_records(bank, count)
    tb, run = await start_wide(dut, bank, records, ring_slots=16 * count + 1)
    monitor = await run_after_last_output(tb, run, [bank] * count, records, count)
    await finish_after_last_output(tb, run, monitor, finish=finish_wide)
    for window in run.windows:
        active = int(np.count_nonzero(window.result.weights.any(axis=1)))
        tb.check(active == bank.channels, f"model: {active} channels active in tx {window.tx_index}")
    tb.finish()


@cocotb.test()
async def back_to_back_256_lines16(dut):
    """Three 16-line transmits of W = 256 with every channel active, each trigger
    exactly 64 cycles after the last output of the window before: every record
    bit-exact, every beat written once, no overrun, STATUS.IDLE at the end."""
    await back_to_back(dut, 256, 3, 32)


@cocotb.test()
async def back_to_back_16384_lines16(dut):
    """back_to_back_256_lines16 with two transmits of W = 16,384."""
    await back_to_back(dut, 16384, 2, 64)


@cocotb.test()
async def dma_stall_lines16(dut):
    """Three 16-line transmits of W = 512. The memory holds awready and wready low from
    the second trigger until 4,000 cycles after its first output sample, so every
    line of the second transmit overflows its FIFO region and is dropped whole
    (DROPPED, samples 0, CNT_LINE_DROP 16, LINE_DROP), review row M6. The first and
    third transmits are bit-exact."""
    bank = wide_bank(16, 512, tx_per_frame=3, pitch=128)
    records = wide_frame(16, bank, count=3, diverging=False, line_pitch=0.25)
    tb, run = await start_wide(dut, bank, records, ring_slots=48)
    stall = 9 * (model.READ_LAG + 8) + 4000

    for t, record in enumerate(records):
        if t == 1:
            tb.memory.stall_writes(stall)
        if t == 2:
            tb.memory.clear_stalls()
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, record, wide_lanes(run, bank, record, 800 + t), cycle=cycle)
        budget = run.wait_budget(window) + (stall if t == 1 else 0)
        tb.timeline.set_watchdog(budget + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(budget)
        if t == 1:
            for expected in window.records:
                expected.status |= model.DROPPED
                run.block.counters["line_drop"] += 1
                got = run.ring.read_slot(expected.slot)
                tb.check(got.status & regs.ST_DROPPED and got.samples == 0,
                         f"tx 1 line {expected.line}: status 0x{got.status:x}, {got.samples} samples")
    tb.check(len(run.windows[1].records) == 16, f"model: {len(run.windows[1].records)} records of the stalled window")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def reset_mid_window_lines16(dut):
    """Reset asserted while a 16-line window of W = 512 records and its first lines are
    written, then an AFE beat, a trigger and a register write and read in the first
    cycle after reset: every ready high in that cycle, LINE_MODE, CNT_LOST_COMP,
    STICKY_ERR and an upper gain entry read their reset values, and a 16-line
    transmit after reconfiguration is bit-exact."""
    bank = wide_bank(16, 512, pitch=128)
    records = wide_frame(16, bank)
    tb, run = await start_wide(dut, bank, records, ring_slots=32)
    first = run.transmit(0, True, records[0], wide_lanes(run, bank, records[0], 900))
    await tb.cycles(9 * (512 + 272 - 40))

    pending = cocotb.start_soon(tb.read(regs.STATUS, expect=None))
    await tb.cycles(2)
    dut.rst_n.value = 0
    await tb.cycles(10)
    await tb.first_cycle_access(regs.IRQ_ENABLE, 0x55, regs.ID, regs.ID_VALUE, tx_index=0, pending=pending)

    resets = {regs.LINE_MODE: 0, regs.CNT_LOST_COMP: 0, regs.STICKY_ERR: 0, regs.CNT_TRANSMITS: 0,
              regs.RING_PRODUCER: 0, regs.upper_gain_address(9, 30): 16384, regs.upper_gain_address(15, 64): 16384}
    for address, want in resets.items():
        value = await tb.read(address)
        tb.check(value == want, f"register 0x{address:04x} reads 0x{value:x} after reset, reset value 0x{want:x}")

    run = TopRun(tb)
    await run.configure(bank, records, ring_slots=32)
    await run.setup_interrupts(enable=regs.IRQ_ALL_WIDE)
    await run.enable()
    await run_wide(tb, run, bank, records, 901)
    await finish_wide(tb, run)
    tb.check(first.records, "model: the reset window had no records")
    tb.finish()


@cocotb.test()
async def frame_change_four_and_sixteen(dut):
    """Frame changes between a four-line bank and a 16-line bank both ways, W = 1,024:
    two four-line transmits, then a commit during the second of a 16-line bank with
    eight dead elements, two 16-line transmits from the next frame start, then a
    commit of the four-line bank with another dead mask and one four-line
    transmit. Every record bit-exact with the bank in force, BANK_GEN 3."""
    four = four_line_bank(1024, tx_per_frame=2, pitch=128)
    four_records = sector_records(2, fnumber=12)
    wide = wide_bank(16, 1024, tx_per_frame=2, pitch=128)
    wide.dead = np.zeros(CHANNELS, dtype=bool)
    wide.dead[[3, 9, 17, 30, 31, 44, 52, 63]] = True
    wide_records = wide_frame(16, wide, count=2, diverging=False, line_pitch=0.25)
    back = four.copy()
    back.tx_per_frame = 1
    back.dead = np.zeros(CHANNELS, dtype=bool)
    back.dead[[0, 1, 2, 40]] = True

    tb, run = await start(dut, four, four_records, ring_slots=48)
    await run.setup_interrupts(enable=regs.IRQ_ALL_WIDE)
    load_table(tb, run, wide, wide_records)

    async def commit_wide(t):
        if t == 1:
            await run.write_shadow(wide)
            await run.commit()

    async def write_back(t):
        if t == 1:
            await run.write_shadow(back)
            await run.commit()

    await run_wide(tb, run, four, four_records, 990, before=commit_wide)
    await run_wide(tb, run, wide, wide_records, 1000, frame_starts=[True, False], before=write_back)
    await run_wide(tb, run, back, four_records[:1], 1010, frame_starts=[True])

    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 3, f"BANK_GEN {generation}")
    tb.check([window.bank.lines for window in run.windows] == [4, 4, 16, 16, 4],
             f"model: line counts {[window.bank.lines for window in run.windows]}")
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# 4 Clocks of a four-line transmit
# ============================================================================


@cocotb.test()
async def four_line_gated_clocks(dut):
    """A four-line transmit of W = 1,024: the clocks of line groups 1 to 3 and root
    engines 2 and 3 of every slice, and lane 1 (the IQ lane's lane_clk and iq_clk, the
    DMA's lane1_clk and the corrector's wide_clk), take no edge from ENABLE to the
    end (review row M5), while the compute clock of every slice runs. A 16-line
    diverging transmit after a frame change then gives every one of these kinds an
    edge, so the count can see them."""
    four = four_line_bank(1024, pitch=128)
    four_records = sector_records(1, fnumber=12)
    tb, run = await start(dut, four, four_records, ring_slots=32)
    clocks = GatedClockMonitor.attach(tb)
    quiet = clocks.snapshot()
    await run_transmits(tb, run, four, four_records, 1)
    await tb.cycles(200)
    for name, count in clocks.since(quiet).items():
        tb.check(count == 0, f"{name}: {count} clock edges in a four-line transmit")
    compute = clocks.since(quiet, references=True)
    dut._log.info("compute clock edges of the slices in the four-line transmit: %s", compute)
    tb.check(compute and all(count > 0 for count in compute.values()),
             f"compute clock edges of the slices {compute}: the count sees no edge of a released gate")

    wide = wide_bank(16, 1024, pitch=128)
    wide_records = wide_frame(16, wide)
    load_table(tb, run, wide, wide_records)
    await run.write_shadow(wide)
    await run.commit()
    busy = clocks.snapshot()
    await run_wide(tb, run, wide, wide_records, 1100, frame_starts=[True])
    edges = clocks.since(busy)
    kinds = [f"group {g}" for g in (1, 2, 3)] + [f"engine {e}" for e in (2, 3)] + list(LANE_NETS)
    for kind in kinds:
        counted = sum(count for name, count in edges.items() if name.endswith(kind) or name == kind)
        tb.check(counted > 0, f"{kind}: no clock edge in a 16-line diverging transmit")
    dut._log.info("edges in the 16-line transmit: %s", edges)
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_multiline_rf": ["lines8_rf", "lines16_rf"],
    "test_multiline_iq": ["lines8_iq16_d8", "lines16_iq24_d2"],
    "test_multiline_zone_at_depth_0": ["zone_of_8_at_depth_0"],
    "test_multiline_spread_limit": ["spread_limit_focused", "spread_limit_diverging"],
    "test_multiline_delay_bounds": ["delay_bounds_8", "delay_bounds_16"],
    "test_multiline_record_errors": ["record_errors_wide"],
    "test_multiline_back_to_back": ["back_to_back_256_lines16", "back_to_back_16384_lines16"],
    "test_multiline_dma_stall": ["dma_stall_lines16"],
    "test_multiline_reset": ["reset_mid_window_lines16"],
    "test_multiline_frame_change": ["frame_change_four_and_sixteen"],
    "test_multiline_four_line_clocks": ["four_line_gated_clocks"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
