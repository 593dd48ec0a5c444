# ============================================================================
# test_top_overlap.py  Overlap-mode frames on the small build
# ============================================================================

import numpy as np
import cocotb
from cocotb.triggers import Event

import model
from tb import regs, top_build
from tb.scenario import FRAME_TABLE_BASE
from test_top import finish_run, lanes_for, make_bank, start

BUILD = "gmb_bf64"
WINDOW = 512

# First sector transmit of the frames, so the lines lie around -20 degrees
FIRST_TRANSMIT = 16

# ============================================================================
# Helpers
# ============================================================================


def overlap_bank(transmits, window=WINDOW, **options):
    """Bank with a depth weight falling from 1.0 at the top to 0.25 at the bottom."""
    bank = make_bank(64, window, tx_per_frame=transmits, **options)
    bank.depth_weight[:] = np.round(np.linspace(32768, 8192, model.build.TABLE_POINTS)).astype(np.int64)
    return bank


def overlap_frame(transmits, first=FIRST_TRANSMIT):
    return model.sector_frame(transmits, overlap=True, first=first, fnumber=16, shape=1)


async def run_frame(tb, run, bank, records, seed, missing=None, fetches=None, before=None,
                    frame_starts=None):
    """Every record of ``records`` in turn, each trigger 64 cycles after the last
    record of the one before is published. ``before(t)`` runs ahead of trigger t."""
    for t, record in enumerate(records):
        if before is not None:
            await before(t)
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        frame_start = t == 0 if frame_starts is None else frame_starts[t]
        window = run.transmit(record.tx_index, frame_start, record, lanes_for(run, bank, record, seed + t),
                              cycle=cycle, missing=(missing or {}).get(t, ()),
                              fetch=(fetches or {}).get(t, "ok"))
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
    return run.windows


def ring_order(run):
    """Expected line records in slot order."""
    produced = [record for window in run.windows for record in window.records]
    return sorted(produced, key=lambda record: record.slot)


def check_flags(tb, records, partnered, alone):
    """Every record flagged COMBINED or NO_PARTNER as the rule gives, never both."""
    for record in records:
        key = (record.tx_index, record.line)
        combined = bool(record.status & model.COMBINED)
        single = bool(record.status & model.NO_PARTNER)
        if key in partnered:
            tb.check(combined and not single, f"tx {key[0]} line {key[1]}: status 0x{record.status:x}, combined expected")
        elif key in alone:
            tb.check(single and not combined, f"tx {key[0]} line {key[1]}: status 0x{record.status:x}, no partner expected")
        else:
            tb.check(False, f"tx {key[0]} line {key[1]}: record not expected")


# ============================================================================
# 1 Whole frame
# ============================================================================


@cocotb.test()
async def overlap_frame_of_six(dut):
    """A frame of six overlap transmits of W = 512 from the sector frame: 2T + 2 = 14
    line records. The ring holds, in slot order, lines 0 and 1 of every transmit
    and then lines 2 and 3 of the last, directions 0 to 13. Lines 0 and 1 of the
    first transmit and lines 2 and 3 of the last carry NO_PARTNER, every other
    record COMBINED. Every record bit-exact with the model."""
    bank = overlap_bank(6)
    records = overlap_frame(6)
    tb, run = await start(dut, bank, records)
    await run_frame(tb, run, bank, records, 10)
    await finish_run(tb, run)

    order = ring_order(run)
    tb.check(len(order) == 14, f"model: {len(order)} records")
    tb.check([r.direction for r in order] == list(range(14)),
             f"ring directions {[r.direction for r in order]}")
    expected = [(t, k) for t in range(6) for k in (0, 1)] + [(5, 2), (5, 3)]
    tb.check([(r.tx_index, r.line) for r in order] == expected,
             f"ring order {[(r.tx_index, r.line) for r in order]}")
    alone = {(0, 0), (0, 1), (5, 2), (5, 3)}
    partnered = {(t, k) for t in range(1, 6) for k in (0, 1)}
    check_flags(tb, order, partnered, alone)
    for slot, expected_record in enumerate(order):
        got = run.ring.read_slot(slot)
        tb.check(got.direction == expected_record.direction, f"slot {slot} direction {got.direction}")
    tb.finish()


# ============================================================================
# 2 Skipped and mixed windows
# ============================================================================


@cocotb.test()
async def overlap_rejected_record(dut):
    """A frame of five overlap transmits whose third record has F-number 0.25
    (rule V3): the skipped window writes transmit 1's stored lines 2 and 3 alone
    with NO_PARTNER, transmit 3 has no partner, CNT_REC_REJECT is 1 and every
    record is bit-exact."""
    bank = overlap_bank(5)
    records = overlap_frame(5)
    records[2] = model.sector_record(FIRST_TRANSMIT + 2, overlap=True, tx_index=2, fnumber=4, shape=1)
    tb, run = await start(dut, bank, records)
    await run_frame(tb, run, bank, records, 20)
    tb.check([w.skip for w in run.windows] == [None, None, "reject", None, None],
             f"model skips {[w.skip for w in run.windows]}")
    flushed = [(r.tx_index, r.line) for r in run.windows[2].records]
    tb.check(flushed == [(1, 2), (1, 3)], f"model: skipped window writes {flushed}")
    order = ring_order(run)
    alone = {(0, 0), (0, 1), (1, 2), (1, 3), (3, 0), (3, 1), (4, 2), (4, 3)}
    partnered = {(1, 0), (1, 1), (4, 0), (4, 1)}
    check_flags(tb, order, partnered, alone)
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)
    tb.finish()


@cocotb.test()
async def overlap_late_record(dut):
    """A frame of five overlap transmits whose fourth record is held in memory
    until 1,000 cycles past its window's deadline: the window is skipped
    (CNT_REC_LATE 1), transmit 2's stored lines 2 and 3 reach the ring alone with
    NO_PARTNER, transmit 4 has no partner, and every record is bit-exact. The
    fifth record's read waits behind the held one and still arrives in time."""
    bank = overlap_bank(5)
    records = overlap_frame(5)
    tb, run = await start(dut, bank, records)
    gate = Event()
    tb.memory.read_gate[FRAME_TABLE_BASE + 3 * regs.RECORD_BYTES] = gate

    async def release_late_record():
        while len(run.windows) < 4:
            await tb.cycles(8)
        release = run.windows[3].trigger_cycle + 9 * (240 + 2) + 1000
        while tb.timeline.stream_cycle() < release:
            await tb.cycles(8)
        gate.set()

    cocotb.start_soon(release_late_record())
    await run_frame(tb, run, bank, records, 30, fetches={3: "late"})
    tb.check([w.skip for w in run.windows] == [None, None, None, "late", None],
             f"model skips {[w.skip for w in run.windows]}")
    flushed = [(r.tx_index, r.line) for r in run.windows[3].records]
    tb.check(flushed == [(2, 2), (2, 3)], f"model: skipped window writes {flushed}")
    order = ring_order(run)
    alone = {(0, 0), (0, 1), (2, 2), (2, 3), (4, 0), (4, 1), (4, 2), (4, 3)}
    partnered = {(1, 0), (1, 1), (2, 0), (2, 1)}
    check_flags(tb, order, partnered, alone)
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)
    tb.finish()


@cocotb.test()
async def overlap_no_overlap_record(dut):
    """A frame of five transmits in overlap mode except the third, which is in
    no-overlap mode: the third window writes transmit 1's stored lines alone
    with NO_PARTNER, then its own four equalized lines (directions 8 to 11), and
    transmit 3 has no partner. Every record bit-exact."""
    bank = overlap_bank(5)
    records = overlap_frame(5)
    records[2] = model.sector_record(FIRST_TRANSMIT // 2 + 1, overlap=False, tx_index=2, fnumber=16, shape=1)
    tb, run = await start(dut, bank, records)
    await run_frame(tb, run, bank, records, 40)
    middle = [(r.tx_index, r.line, r.direction) for r in run.windows[2].records]
    tb.check(middle == [(1, 2, 4), (1, 3, 5), (2, 0, 8), (2, 1, 9), (2, 2, 10), (2, 3, 11)],
             f"model: third window writes {middle}")
    for record in run.windows[2].records[2:]:
        tb.check(record.status & (model.COMBINED | model.NO_PARTNER) == 0,
                 f"no-overlap line {record.line} status 0x{record.status:x}")
    order = [r for r in ring_order(run) if r.overlap]
    alone = {(0, 0), (0, 1), (1, 2), (1, 3), (3, 0), (3, 1), (4, 2), (4, 3)}
    partnered = {(1, 0), (1, 1), (4, 0), (4, 1)}
    check_flags(tb, order, partnered, alone)
    await finish_run(tb, run)
    tb.finish()


# ============================================================================
# 3 Errors carried by the stored lines
# ============================================================================


@cocotb.test()
async def overlap_missing_beat(dut):
    """A frame of three overlap transmits. Stream 2 misses one beat at sample 300
    of the second transmit, whose lines 2 and 3 then wait in the line store: the
    second transmit's lines and the third transmit's combined lines carry
    MISSING_SAMPLE, the first transmit's lines and the third's lines 2 and 3 do
    not. CNT_MISSING[2] is 1 and every record is bit-exact."""
    bank = overlap_bank(3)
    records = overlap_frame(3)
    tb, run = await start(dut, bank, records)
    await run_frame(tb, run, bank, records, 50, missing={1: [(2, 300)]})
    for window in run.windows:
        for record in window.records:
            flagged = bool(record.status & model.MISSING_SAMPLE)
            want = record.tx_index == 1 or (record.tx_index == 2 and record.line < 2)
            tb.check(flagged == want, f"model: tx {record.tx_index} line {record.line} status 0x{record.status:x}")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_STREAM_ERROR)
    tb.finish()


@cocotb.test()
async def overlap_dma_stall(dut):
    """A frame of four overlap transmits. The memory holds awready and wready low
    from the third trigger until 4,000 cycles after its first output sample, so
    the third transmit's two combined lines overflow their FIFO regions and are
    dropped whole (COMBINED and DROPPED, samples 0). Its lines 2 and 3 still
    reach the line store, and the fourth transmit's combined lines are
    bit-exact, as is every other record."""
    bank = overlap_bank(4)
    records = overlap_frame(4)
    tb, run = await start(dut, bank, records)
    stall = 9 * (model.READ_LAG + 8) + 4000

    async def before(t):
        if t == 2:
            tb.memory.stall_writes(stall)
        if t == 3:
            tb.memory.clear_stalls()

    for t, record in enumerate(records):
        await before(t)
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, record, lanes_for(run, bank, record, 60 + t), cycle=cycle)
        budget = run.wait_budget(window) + (stall if t == 2 else 0)
        tb.timeline.set_watchdog(budget + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(budget)
        if t == 2:
            for expected in window.records:
                expected.status |= model.DROPPED
                run.block.counters["line_drop"] += 1
                got = run.ring.read_slot(expected.slot)
                tb.check(got.status & regs.ST_DROPPED and got.status & model.COMBINED and got.samples == 0,
                         f"tx 2 line {expected.line}: status 0x{got.status:x}, {got.samples} samples")
    combined = [r for r in run.windows[3].records if r.line < 2]
    tb.check(all(r.status & model.COMBINED for r in combined), "model: fourth transmit not combined")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_LINE_DROP)
    tb.finish()


# ============================================================================
# 4 Frame boundary
# ============================================================================


@cocotb.test()
async def overlap_frame_swap(dut):
    """Six overlap transmits of one sector frame (TX_PER_FRAME 6), with a frame
    start on transmit 3 and a commit during transmit 1 that brings a new
    depth-weight table. Transmit 3 would be transmit 2's partner by index and
    sines, but the frame number differs: transmit 2's stored lines go out alone
    with NO_PARTNER during window 3, transmit 3's lines 0 and 1 have no partner,
    and BANK_GEN ends at 2. Every record bit-exact with the bank in force."""
    bank = overlap_bank(6)
    records = overlap_frame(6)
    tb, run = await start(dut, bank, records)
    swapped = bank.copy()
    swapped.depth_weight[:] = np.round(np.linspace(16384, 30000, model.build.TABLE_POINTS)).astype(np.int64)

    async def before(t):
        if t == 2:
            await run.write_shadow(swapped)
            await run.commit()

    await run_frame(tb, run, bank, records, 70, before=before,
                    frame_starts=[True, False, False, True, False, False])
    generation = await tb.read(regs.BANK_GEN)
    tb.check(generation == 2, f"BANK_GEN {generation}")
    windows = run.windows
    tb.check(windows[3].frame == windows[2].frame + 1 and windows[3].generation == 2,
             f"model: frame {windows[3].frame}, generation {windows[3].generation}")
    tb.check(not windows[3].partner, "model: the second frame's first transmit found a partner")
    boundary = [(r.tx_index, r.line) for r in windows[3].records]
    tb.check(boundary == [(2, 2), (2, 3), (3, 0), (3, 1)], f"model: window 3 writes {boundary}")
    for record in windows[3].records:
        tb.check(record.status & model.NO_PARTNER, f"frame {record.frame} tx {record.tx_index} line "
                                                   f"{record.line}: status 0x{record.status:x}")
    await finish_run(tb, run)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_overlap_frame": ["overlap_frame_of_six"],
    "test_overlap_skips": ["overlap_rejected_record", "overlap_late_record", "overlap_no_overlap_record"],
    "test_overlap_errors": ["overlap_missing_beat", "overlap_dma_stall"],
    "test_overlap_frame_swap": ["overlap_frame_swap"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
