# ============================================================================
# test_top_compound.py  Coherent compounding on the small build
# ============================================================================

import copy

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles

import model
from model.records import validate, validate_wide
from tb import regs, top_build
from tb.last_output import TRIGGER_GAP, LastOutputMonitor
from tb.scenario import TopRun, sector_scatterers, with_iq
from test_top import ESR_LIMIT_DB, make_bank
from test_top_iq import PHASE_INC, lowpass
from test_top_multiline import (FOUR_LINE_TABLE, WIDE_TABLE_SPAN, direction_fnumber, finish_wide, load_table, log_sram,
                                ram_accesses, require_accepted, run_wide, source_of, start_wide, wide_bank)

BUILD = "gmb_bf64"
WINDOW = 512

# ============================================================================
# Groups
# ============================================================================


def group_frame(lines, bank, groups=1, size=3, first_group=1, first_index=0, **options):
    """Records of ``groups`` compounding groups of N_c diverging members, each member with
    its own virtual source, accepted by the model. Transmit indices from ``first_index``."""
    if lines == 16:
        options.setdefault("line_pitch", 0.5)
    records = model.multiline_frame(lines, groups, group_size=size, first_group=first_group, **options)
    if "fnumber" not in options:
        options["fnumber"] = direction_fnumber(records)
        records = model.multiline_frame(lines, groups, group_size=size, first_group=first_group, **options)
    for record in records:
        record.tx_index += first_index
    return require_accepted(records, bank)


def rejected(record):
    """Copy of a record in overlap mode, which rule V12 rejects in 8- and 16-line banks."""
    result = copy.copy(record)
    result.overlap = True
    return result


def group_lanes(run, bank, record, seed, scatterer_seed):
    """Lanes of one member: the group's scatterers, the member's own source and noise."""
    scatterers = sector_scatterers(record.sine_tx, bank.window, seed=scatterer_seed)
    return run.window_lanes(bank, scatterers, seed=seed, source=source_of(record))


def store_accesses(record, bank):
    """Compounding store accesses of one member of a complete group: L W / 8 writes while it
    stores and L W / 8 reads while it continues."""
    words = bank.lines * bank.window // 8
    size = record.group_size if record.compounding else 1
    if size < 2:
        return 0
    return words * (int(record.position < size - 1) + int(record.position > 0))


def record_counts(run):
    return [len(window.records) for window in run.windows]


def check_model(tb, condition, message):
    tb.check(condition, f"model: {message}")


async def start_group(dut, bank, records, ring_slots=64):
    return await start_wide(dut, bank, records, ring_slots=ring_slots)


# ============================================================================
# 1 Complete groups
# ============================================================================


async def complete_group(dut, lines, size):
    bank = wide_bank(lines, WINDOW, tx_per_frame=size)
    records = group_frame(lines, bank, size=size)
    tb, run = await start_group(dut, bank, records)
    seed = 100 * size + lines
    totals = []

    async def before(t):
        totals.append(ram_accesses(dut))

    async def after(t, window):
        await ClockCycles(dut.clk, 20)
        accesses = ram_accesses(dut) - totals[-1]
        where = f"{lines} lines, N_c = {size}, member {t}"
        log_sram(tb, run, window, accesses, where)
        store = store_accesses(window.record, bank)
        modelled = window.store["reads"] + window.store["writes"]
        check_model(tb, modelled == store, f"{where}: {modelled} store accesses, {store} by the specification")

    await run_wide(tb, run, bank, records, seed, before=before, after=after)
    check_model(tb, record_counts(run) == [0] * (size - 1) + [lines], f"records per window {record_counts(run)}")
    final = run.windows[-1].records
    for expected in final:
        fields = model.header_fields(expected)
        check_model(tb, (fields["contrib"], fields["lines"], fields["mode"] & 0xC) ==
                    (size, lines, regs.MODE_COMPOUND | regs.MODE_DIVERGING),
                    f"line {expected.line} header {fields}")
        check_model(tb, expected.direction == expected.line, f"line {expected.line} direction {expected.direction}")
        check_model(tb, not expected.status & model.INCOMPLETE, f"line {expected.line} INCOMPLETE")
    await finish_wide(tb, run)
    tb.finish()


def complete_group_case(lines, size):
    async def case(dut):
        await complete_group(dut, lines, size)
    case.__doc__ = (f"A group of N_c = {size} diverging transmits of {lines} lines, W = 512, each member "
                    f"with its own virtual source: only the last member writes records, {lines} of them, "
                    f"bit-exact, with contrib {size}, lines {lines}, the compounding and diverging mode "
                    f"bits and no INCOMPLETE. ISSUED equal to the model, CNT_LOST_COMP 0, SRAM accesses "
                    f"of every member logged.")
    case.__name__ = case.__qualname__ = f"group_lines{lines}_size{size}"
    return cocotb.test()(case)


GROUP_CASES = [(lines, size) for lines in (8, 16) for size in (1, 2, 3, 8)]
for _lines, _size in GROUP_CASES:
    globals()[f"group_lines{_lines}_size{_size}"] = complete_group_case(_lines, _size)


async def compound_error_to_signal(dut, lines):
    bank = wide_bank(lines, 2048, tx_per_frame=3)
    records = group_frame(lines, bank, size=3, first_group=5 if lines == 8 else 2)
    tb, run = await start_group(dut, bank, records, ring_slots=2 * lines)
    references = []
    for t, record in enumerate(records):
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        lanes = group_lanes(run, bank, record, 1200 + t, 1200)
        window = run.transmit(record.tx_index, t == 0, record, lanes, cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"member {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        x = model.corrected_samples(np.asarray(lanes)[:, :bank.window + model.READ_LAG], bank)
        references.append(model.double_lines(x, record, bank))

    exact = model.double_compound(references, [bank.gains(lines)] * len(records))
    final = run.windows[-1].records
    check_model(tb, len(final) == lines, f"{len(final)} compounded records")
    got = np.stack([run.ring.read_slot(expected.slot).data for expected in final])
    modelled = np.stack([expected.values for expected in final])
    esr = model.error_to_signal_db(got, exact[[expected.line for expected in final]])
    model_esr = model.error_to_signal_db(modelled, exact[[expected.line for expected in final]])
    dut._log.info("%d lines, N_c = 3 diverging: error-to-signal %.2f dB (model %.2f dB)", lines, esr, model_esr)
    tb.check(esr <= ESR_LIMIT_DB, f"compounded error-to-signal {esr:.2f} dB above {ESR_LIMIT_DB} dB")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def compound_error_to_signal_8(dut):
    """Three diverging members of eight lines, W = 2,048, each with its own virtual source,
    on the same point scatterers: the compounded records bit-exact and their
    error-to-signal at most -45 dB against the double-precision lines compounded with
    the exact gains."""
    await compound_error_to_signal(dut, 8)


@cocotb.test()
async def compound_error_to_signal_16(dut):
    """compound_error_to_signal_8 with sixteen lines at half the sector's pitch."""
    await compound_error_to_signal(dut, 16)


@cocotb.test()
async def compound_iq24(dut):
    """A group of N_c = 2 diverging members of eight lines, W = 1,024, in IQ24 at D = 2: the
    eight compounded IQ records bit-exact with contrib 2 and 512 outputs, IQ_OPS and
    CNT_IQ_SAT equal to the model's."""
    bank = with_iq(wide_bank(8, 1024, tx_per_frame=2), 1, PHASE_INC, lowpass(1))
    records = group_frame(8, bank, size=2)
    tb, run = await start_group(dut, bank, records)
    await run_wide(tb, run, bank, records, 1300)
    final = run.windows[-1].records
    check_model(tb, [expected.iq and expected.samples == 512 and expected.contrib == 2 for expected in final] ==
                [True] * 8, "the compounded records are not eight IQ records of 512 outputs and contrib 2")
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# 2 Groups in sequence
# ============================================================================


@cocotb.test()
async def groups_back_to_back(dut):
    """Three complete groups of N_c = 3, eight lines, W = 512, then a transmit with N_c = 1
    (review row M4): records only from each group's last member and from the single
    transmit (8, 8, 8 and 8), directions 0 to 7, 24 to 31, 48 to 55 and 72 to 79, no
    INCOMPLETE, CNT_LOST_COMP 0, every record bit-exact."""
    bank = wide_bank(8, WINDOW, tx_per_frame=16)
    records = group_frame(8, bank, groups=3, size=3)
    single = group_frame(8, bank, groups=4, size=1)[3:]
    single[0].tx_index = 9
    records = records + require_accepted(single, bank)
    tb, run = await start_group(dut, bank, records)
    await run_wide(tb, run, bank, records, 1400)
    check_model(tb, record_counts(run) == [0, 0, 8, 0, 0, 8, 0, 0, 8, 8], f"records {record_counts(run)}")
    directions = [expected.direction for window in run.windows for expected in window.records]
    check_model(tb, directions == list(range(8)) + list(range(24, 32)) + list(range(48, 56)) + list(range(72, 80)),
                f"directions {directions}")
    check_model(tb, run.block.counters["lost_comp"] == 0, "lines lost")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def middle_member_rejected(dut):
    """A group of N_c = 4, eight lines, W = 512, whose member 1 breaks V12: the window is
    rejected and leaves the group as it is, and member 3 writes the sum of members 0,
    2 and 3 with contrib 3 and INCOMPLETE. CNT_REC_REJECT 1, CNT_LOST_COMP 0."""
    bank = wide_bank(8, WINDOW, tx_per_frame=4)
    records = group_frame(8, bank, size=4)
    records[1] = rejected(records[1])
    tb, run = await start_group(dut, bank, records)
    await run_wide(tb, run, bank, records, 1500)
    check_model(tb, [window.skip for window in run.windows] == [None, "reject", None, None], "skips")
    final = run.windows[-1].records
    check_model(tb, all(r.contrib == 3 and r.status & model.INCOMPLETE for r in final) and len(final) == 8,
                "member 3 does not write eight incomplete records of contrib 3")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def last_member_rejected(dut):
    """A group of N_c = 3, eight lines, W = 512, whose last member breaks V12, then a
    complete group of three: the stale partials of members 0 and 1 are flushed by the
    next group's first member as eight records with contrib 2, INCOMPLETE and the
    directions of the first group, and the second group writes contrib 3. No line is
    lost."""
    bank = wide_bank(8, WINDOW, tx_per_frame=6)
    records = group_frame(8, bank, groups=2, size=3)
    records[2] = rejected(records[2])
    tb, run = await start_group(dut, bank, records)
    await run_wide(tb, run, bank, records, 1600)
    check_model(tb, record_counts(run) == [0, 0, 0, 8, 0, 8], f"records {record_counts(run)}")
    flushed = run.windows[3].records
    check_model(tb, all(r.contrib == 2 and r.status & model.INCOMPLETE and r.tx_index == 1 for r in flushed),
                "the flushed records are not the incomplete sum of members 0 and 1")
    check_model(tb, [r.direction for r in flushed] == list(range(8)), "flushed directions")
    check_model(tb, run.block.counters["lost_comp"] == 0, "lines lost")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def frame_start_mid_group(dut):
    """A group of N_c = 4, eight lines, W = 512, with a frame start on member 2: member 2
    finds the group stale and, storing its own lines, flushes members 0 and 1 (contrib
    2, INCOMPLETE), and member 3 writes the sum of members 2 and 3 (contrib 2,
    INCOMPLETE) in the new frame. No line is lost."""
    bank = wide_bank(8, WINDOW, tx_per_frame=4)
    records = group_frame(8, bank, size=4)
    tb, run = await start_group(dut, bank, records)
    await run_wide(tb, run, bank, records, 1700, frame_starts=[True, False, True, False])
    check_model(tb, record_counts(run) == [0, 0, 8, 8], f"records {record_counts(run)}")
    flushed, final = run.windows[2].records, run.windows[3].records
    check_model(tb, all(r.contrib == 2 and r.status & model.INCOMPLETE and r.frame == 0 for r in flushed),
                "the flushed records are not members 0 and 1 of frame 0")
    check_model(tb, all(r.contrib == 2 and r.status & model.INCOMPLETE and r.frame == 1 for r in final),
                "member 3 does not write the sum of members 2 and 3 in frame 1")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def bank_swap_between_groups(dut):
    """Two groups of N_c = 2, sixteen lines, W = 512, with a commit during the first group's
    last member of a bank with other gains for every line, applied by the frame start
    on the second group's first member: both groups complete with contrib 2, each
    bit-exact with the gains of its own bank, BANK_GEN 2, no line lost."""
    bank = wide_bank(16, WINDOW, tx_per_frame=4)
    records = group_frame(16, bank, groups=2, size=2)
    swapped = wide_bank(16, WINDOW, tx_per_frame=4, seed=7)
    tb, run = await start_group(dut, bank, records)

    async def before(t):
        if t == 1:
            await run.write_shadow(swapped)
            await run.commit()

    await run_wide(tb, run, [bank, bank, swapped, swapped], records, 1800, before=before,
                   frame_starts=[True, False, True, False])
    check_model(tb, record_counts(run) == [0, 16, 0, 16], f"records {record_counts(run)}")
    check_model(tb, [window.generation for window in run.windows] == [1, 1, 2, 2], "generations")
    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 2, f"BANK_GEN {generation}")
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# 3 Frame changes
# ============================================================================


@cocotb.test()
async def frame_change_equal_length(dut):
    """Frame A (sixteen lines, W = 512, N_c = 3) ends after members 0 and 1 (transmits 0 and
    1), frame B of the same bank is the group of transmits 3 to 5 (review row M3): B's member 0 flushes A's stale
    partials as sixteen records (contrib 2, INCOMPLETE, frame 0) and B completes with
    contrib 3. CNT_LOST_COMP 0, every record bit-exact."""
    bank = wide_bank(16, WINDOW, tx_per_frame=6)
    table = group_frame(16, bank, groups=2, size=3)
    records = table[:2] + table[3:]
    tb, run = await start_group(dut, bank, table)
    await run_wide(tb, run, bank, records, 1900, frame_starts=[True, False, True, False, False])
    check_model(tb, record_counts(run) == [0, 0, 16, 0, 16], f"records {record_counts(run)}")
    check_model(tb, run.block.counters["lost_comp"] == 0, "lines lost")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def frame_change_other_length(dut):
    """Frame A (sixteen lines, W = 1,024, N_c = 3) ends after members 0 and 1, then a commit
    of a bank of W = 512 and frame B of three members (review row M3): the stale
    partials are discarded without a record, CNT_LOST_COMP 16, STICKY_ERR[2] and
    COMPOUND_LOSS, and B completes with contrib 3, bit-exact."""
    long_bank = wide_bank(16, 1024, tx_per_frame=3)
    short_bank = wide_bank(16, WINDOW, tx_per_frame=3)
    short_bank.frame_table = long_bank.frame_table + 2 * WIDE_TABLE_SPAN
    first = group_frame(16, long_bank, size=3)[:2]
    second = group_frame(16, short_bank, size=3, first_group=2)
    tb, run = await start_group(dut, long_bank, first)

    async def before(t):
        if t == 1:
            load_table(tb, run, short_bank, second)
            await run.write_shadow(short_bank)
            await run.commit()

    await run_wide(tb, run, [long_bank] * 2 + [short_bank] * 3, first + second, 2000, before=before,
                   frame_starts=[True, False, True, False, False])
    check_model(tb, record_counts(run) == [0, 0, 0, 0, 16], f"records {record_counts(run)}")
    check_model(tb, run.block.counters["lost_comp"] == 16, f"{run.block.counters['lost_comp']} lines lost")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def overlap_after_unfinished_group(dut):
    """A 16-line group of N_c = 3, W = 512, ends after members 0 and 1, then a commit of a
    four-line overlap bank and a frame of three overlap transmits (review row M3): the
    first overlap window discards the stale partials (CNT_LOST_COMP 16, STICKY_ERR[2],
    COMPOUND_LOSS) and the overlap frame writes its records as release 1.1 does,
    bit-exact."""
    bank = wide_bank(16, WINDOW, tx_per_frame=3)
    first = group_frame(16, bank, size=3)[:2]
    overlap_bank = make_bank(64, WINDOW, tx_per_frame=3, pitch=128)
    overlap_bank.frame_table = FOUR_LINE_TABLE
    overlap = model.sector_frame(3, overlap=True, first=16, fnumber=16, shape=1)
    tb, run = await start_group(dut, bank, first)

    async def before(t):
        if t == 1:
            load_table(tb, run, overlap_bank, overlap)
            await run.write_shadow(overlap_bank)
            await run.commit()

    await run_wide(tb, run, [bank] * 2 + [overlap_bank] * 3, first + overlap, 2100, before=before,
                   frame_starts=[True, False, True, False, False])
    check_model(tb, record_counts(run) == [0, 0, 2, 2, 4], f"records {record_counts(run)}")
    check_model(tb, run.block.counters["lost_comp"] == 16, f"{run.block.counters['lost_comp']} lines lost")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def wide_after_rejected_overlap_end(dut):
    """A four-line overlap frame of three transmits, W = 512, whose last record breaks V3
    alone (F-number 0.25, its four line sines on the transmit axis so that V21 holds),
    then a commit of an 8-line bank and a group of N_c = 2 (review row M3): the
    records, CNT_LOST_COMP and the causes are those of the model, every record
    bit-exact."""
    overlap_bank = make_bank(64, WINDOW, tx_per_frame=3, pitch=128)
    overlap_bank.frame_table = FOUR_LINE_TABLE
    overlap = model.sector_frame(3, overlap=True, first=16, fnumber=16, shape=1)
    axis = model.sector_record(18, overlap=True).sine_tx
    overlap[2] = model.make_record(tx_index=2, sine_tx=axis, fnumber=4, shape=1, overlap=True)
    assert validate(overlap[2], overlap_bank, 2) == ["V3"]
    bank = wide_bank(8, WINDOW, tx_per_frame=2)
    group = group_frame(8, bank, size=2)
    tb, run = await start_group(dut, overlap_bank, overlap)
    tb.memory.wide_tables.clear()

    async def before(t):
        if t == 2:
            load_table(tb, run, bank, group)
            await run.write_shadow(bank)
            await run.commit()

    await run_wide(tb, run, [overlap_bank] * 3 + [bank] * 2, overlap + group, 2200, before=before,
                   frame_starts=[True, False, False, True, False])
    dut._log.info("records per window %s, lines lost %d", record_counts(run), run.block.counters["lost_comp"])
    check_model(tb, run.windows[2].skip == "reject", f"the last overlap window is {run.windows[2].skip}")
    check_model(tb, len(run.windows[-1].records) == 8, "the group writes no records")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def rejected_wide_after_overlap(dut):
    """Two overlap transmits of a four-line frame, W = 512, the second storing its lines 2
    and 3, then a commit of an 8-line bank whose first record breaks V12: the skipped
    8-line window flushes the stored lines as two records with NO_PARTNER, as a skipped
    window does in every bank, and no line is lost. The next member, with N_c = 2 at
    position 1, writes its own lines alone (contrib 1, INCOMPLETE)."""
    overlap_bank = make_bank(64, WINDOW, tx_per_frame=3, pitch=128)
    overlap_bank.frame_table = FOUR_LINE_TABLE
    overlap = model.sector_frame(3, overlap=True, first=16, fnumber=16, shape=1)[:2]
    bank = wide_bank(8, WINDOW, tx_per_frame=2)
    group = group_frame(8, bank, size=2)
    group[0] = rejected(group[0])
    tb, run = await start_group(dut, overlap_bank, overlap)
    tb.memory.wide_tables.clear()

    async def before(t):
        if t == 1:
            load_table(tb, run, bank, group)
            await run.write_shadow(bank)
            await run.commit()

    await run_wide(tb, run, [overlap_bank] * 2 + [bank] * 2, overlap + group, 2700, before=before,
                   frame_starts=[True, False, True, False])
    flushed = [(r.tx_index, r.line, bool(r.status & model.NO_PARTNER)) for r in run.windows[2].records]
    check_model(tb, flushed == [(1, 2, True), (1, 3, True)], f"the skipped window writes {flushed}")
    check_model(tb, run.block.counters["lost_comp"] == 0, f"{run.block.counters['lost_comp']} lines lost")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def direction_modulo(dut):
    """Header directions of two 16-line records, W = 512: transmit 0 with N_c = 2 at
    position 1, which finds no group and writes its own lines alone (contrib 1,
    INCOMPLETE), has direction (16 (0 - 1) + line) mod 2^16, 65,520 to 65,535, and
    transmit 1 without compounding but with byte 7 set to 3 has 16 + line."""
    bank = wide_bank(16, WINDOW, tx_per_frame=2)
    first = group_frame(16, bank, size=2)[1]
    first.tx_index = 0
    second = copy.copy(group_frame(16, bank, size=1)[0])
    second.compounding = False
    second.tx_index, second.group_size, second.position = 1, 0, 3
    records = require_accepted([first, second], bank)
    tb, run = await start_group(dut, bank, records)
    await run_wide(tb, run, bank, records, 2600)
    directions = [[expected.direction & 0xFFFF for expected in window.records] for window in run.windows]
    check_model(tb, directions == [[65520 + line for line in range(16)], [16 + line for line in range(16)]],
                f"directions {directions}")
    check_model(tb, all(r.contrib == 1 and r.status & model.INCOMPLETE for r in run.windows[0].records),
                "transmit 0 does not write its lines alone with INCOMPLETE")
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# 4 Limits, back to back and reset
# ============================================================================


@cocotb.test()
async def back_to_back_8192_compound(dut):
    """Sixteen lines, W = 8,192 (L W = 131,072, the store's capacity), N_c = 3: a complete
    group and the next group's first member. Members that write no record are
    triggered in the cycle in which their window stops recording, the earliest that
    is accepted, and the transmit after the group's last member exactly 64 cycles
    after that member's last output. Every record bit-exact, every beat written once,
    no overrun, STATUS.IDLE at the end."""
    bank = wide_bank(16, 8192, tx_per_frame=6, pitch=64)
    records = group_frame(16, bank, groups=2, size=3)[:4]
    tb, run = await start_group(dut, bank, records, ring_slots=17)
    monitor = LastOutputMonitor(tb, run)
    outputs = None
    measured = []
    for t, record in enumerate(records):
        cycle = None
        if outputs is not None:
            last = await monitor.last_output(outputs)
            if last is None:
                tb.finish()
            cycle = last + TRIGGER_GAP
            measured.append((t, last))
            outputs = None
        elif run.windows:
            cycle = run.window_end_cycle(run.windows[-1])
        window = run.transmit(record.tx_index, t == 0, record, group_lanes(run, bank, record, 2300 + t, 2300),
                              cycle=cycle)
        # A trigger is scheduled ahead of the window before it, so the budget covers both
        tb.timeline.set_watchdog(cycle - tb.timeline.stream_cycle() + run.wait_budget(window) + 4000
                                 if cycle is not None else run.wait_budget(window) + 4000, f"member {t}")
        if window.records:
            outputs = monitor.expect(window)
    await run.wait_recorded(run.windows[-1])
    await run.wait_published(run.wait_budget(run.windows[-1]))
    check_model(tb, record_counts(run) == [0, 0, 16, 0], f"records {record_counts(run)}")
    monitor.check()

    # The monitor measures gaps between windows with records only, so the gap after the group is taken here
    tb.check(len(measured) == 1, f"last outputs measured before {[t for t, _ in measured]}")
    for t, last in measured:
        seen = [cycle for cycle in monitor.triggers if cycle > last]
        gap = seen[0] - last if seen else None
        dut._log.info("member %d: trigger %s cycles after the last output of member %d", t, gap, t - 1)
        tb.check(gap == TRIGGER_GAP and seen[0] == run.windows[t].trigger_cycle,
                 f"member {t}: trigger {gap} cycles after the last output, not {TRIGGER_GAP}")
    status = await tb.read(regs.STATUS)
    tb.check(status & regs.STATUS_IDLE, f"STATUS 0x{status:x} not idle at the end")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def store_capacity_rule(dut):
    """A compounding record of sixteen lines with N_c = 2 in a bank of W = 8,200, one word
    past the store (L W = 131,200): rejected by V15, CNT_REC_REJECT 1, RECORD_ERROR,
    no records."""
    bank = wide_bank(16, 8200, pitch=64)
    record = model.make_wide_record(lines=16, tx_index=0, fnumber=16, group_size=2, position=0)
    assert validate_wide(record, bank, 0) == ["V15"]
    tb, run = await start_group(dut, bank, [record], ring_slots=4)
    await run_wide(tb, run, bank, [record], 2400)
    check_model(tb, run.windows[0].skip == "reject" and run.windows[0].failed_rules == ["V15"],
                f"the window is {run.windows[0].skip} by {run.windows[0].failed_rules}")
    await finish_wide(tb, run)
    tb.finish()


@cocotb.test()
async def reset_mid_group(dut):
    """A group of N_c = 3, eight lines, W = 512: reset asserted while member 1 records, then a
    register write and read, a trigger and an AFE beat in the first cycle after reset,
    every ready high in that cycle. After reconfiguration member 2 finds the store
    empty: its eight records hold its own lines alone (contrib 1, INCOMPLETE),
    bit-exact, and CNT_LOST_COMP is 0."""
    bank = wide_bank(8, WINDOW, tx_per_frame=3)
    records = group_frame(8, bank, size=3)
    tb, run = await start_group(dut, bank, records)
    await run_wide(tb, run, bank, records[:1], 2500)
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    run.transmit(1, False, records[1], group_lanes(run, bank, records[1], 2501, 2500), cycle=cycle)
    await tb.cycles(9 * (WINDOW // 2) + cycle - tb.timeline.stream_cycle())

    pending = cocotb.start_soon(tb.read(regs.STATUS, expect=None))
    await tb.cycles(2)
    dut.rst_n.value = 0
    await tb.cycles(10)
    await tb.first_cycle_access(regs.IRQ_ENABLE, 0x55, regs.ID, regs.ID_VALUE, tx_index=0, pending=pending)
    lost = await tb.read(regs.CNT_LOST_COMP)
    tb.check(lost == 0, f"CNT_LOST_COMP {lost} after reset")

    run = TopRun(tb)
    await run.configure(bank, records, ring_slots=32)
    await run.setup_interrupts(enable=regs.IRQ_ALL_WIDE)
    await run.enable()
    await run_wide(tb, run, bank, records[2:], 2502)
    final = run.windows[0].records
    check_model(tb, len(final) == 8 and all(r.contrib == 1 and r.status & model.INCOMPLETE for r in final),
                "member 2 does not write its own lines alone with INCOMPLETE")
    await finish_wide(tb, run)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_compound_groups": [f"group_lines{lines}_size{size}" for lines, size in GROUP_CASES],
    "test_compound_error_to_signal": ["compound_error_to_signal_8", "compound_error_to_signal_16"],
    "test_compound_iq": ["compound_iq24"],
    "test_compound_sequence": ["groups_back_to_back", "middle_member_rejected", "last_member_rejected",
                               "frame_start_mid_group", "bank_swap_between_groups"],
    "test_compound_frame_change": ["frame_change_equal_length", "frame_change_other_length",
                                   "overlap_after_unfinished_group", "wide_after_rejected_overlap_end",
                                   "rejected_wide_after_overlap"],
    "test_compound_direction": ["direction_modulo"],
    "test_compound_back_to_back": ["back_to_back_8192_compound"],
    "test_compound_capacity": ["store_capacity_rule"],
    "test_compound_reset": ["reset_mid_group"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
