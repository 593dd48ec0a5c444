# ============================================================================
# test_top_iq_limits.py  IQ saturation and SRAM limits on the small build
# ============================================================================

import numpy as np
import cocotb

import model
from model.fixed import equalize
from model.iq import demodulate
from tb import regs, top_build
from tb.scenario import sector_scatterers, with_iq
from test_top import SRAM_LIMIT, make_bank, sector_records, start
from test_top_iq import COEFF_LIMIT, OUT_LIMIT, PHASE_INC, finish_iq, lowpass, sram_figure, transmit_and_publish
from test_top_iq_control import SlotWrites
from test_top_overlap import FIRST_TRANSMIT, overlap_bank

BUILD = "gmb_bf64"

# ============================================================================
# 1 Q saturated alone
# ============================================================================

# Mixing at a quarter of the sample rate puts the sine at zero on even
# samples and the cosine at zero on odd ones. At D = 2 output m reads sample
# 2 m + 8 - k, so taps on odd k only see odd samples and the I sum is zero.
QUARTER_RATE    = 1 << 14
Q_DECIMATION    = 1
Q_WINDOW        = 1024

# Line 3 keeps unit gain, so its Q stays below saturation
Q_GAIN          = (60000, 60000, 60000, 16384)
Q_PEAK          = 8000
Q_SEED          = 51


def odd_taps(value=COEFF_LIMIT - 1):
    """Taps on odd k only, signed by k mod 4 so that the Q terms add up.

    The sine alternates sign over the odd samples, so equal taps would cancel.
    """
    taps = np.zeros(8 << Q_DECIMATION, dtype=np.int64)
    for k in range(1, taps.size, 2):
        taps[k] = value if k % 4 == 1 else -value
    return taps


def model_flags(window):
    """Saturation flags of every record of a no-overlap window, I and Q apart.

    The corrector's lines are demodulated again from the model's own line
    samples, and each result must match the record that the model wrote.
    """
    bank = window.bank
    lines = equalize(window.result.lines, bank)
    flags = {}
    for record in window.records:
        line = demodulate(lines[record.line], bank.iq_coeff, record.decim, bank.phase_inc & 0xFFFF)
        same = np.array_equal(line.i, record.values) and np.array_equal(line.q, record.values_q)
        flags[record.line] = (line, same)
    return flags


@cocotb.test()
async def iq_saturation_q_only(dut):
    gain = np.repeat(np.array(Q_GAIN, dtype=np.int64)[:, None], regs.TABLE_POINTS, axis=1)
    bank = with_iq(make_bank(64, Q_WINDOW, gain=gain), Q_DECIMATION, QUARTER_RATE, odd_taps())
    records = sector_records(1)
    tb, run = await start(dut, bank, records)

    scatterers = sector_scatterers(records[0].sine_tx, bank.window, seed=Q_SEED)
    elements = model.element_rf(scatterers, bank, noise=2.0, seed=Q_SEED, peak=Q_PEAK)
    window = run.transmit(0, True, records[0], model.afe_lanes(elements, bank))
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    await finish_iq(tb, run)

    # Model preconditions
    flags = model_flags(window)
    saturated_i = sum(int(line.saturated_i.sum()) for line, _ in flags.values())
    saturated_q = sum(int(line.saturated_q.sum()) for line, _ in flags.values())
    for number, (line, same) in flags.items():
        tb.check(same, f"model: line {number} demodulated again differs from its record")
        dut._log.info("model: line %d, %d I and %d Q values saturated, largest |I| %d", number,
                      int(line.saturated_i.sum()), int(line.saturated_q.sum()), int(np.abs(line.i).max()))
    tb.check(saturated_i == 0, f"model: {saturated_i} I values saturated")
    tb.check(saturated_q > 0, "model: no Q value saturated")
    tb.check(saturated_i + saturated_q == run.block.counters["iq_sat"],
             f"model: {saturated_i + saturated_q} flagged values, CNT_IQ_SAT model {run.block.counters['iq_sat']}")
    lines_saturated = [number for number, (line, _) in flags.items() if line.saturated]
    tb.check(0 < len(lines_saturated) < len(flags), f"model: SATURATED on lines {lines_saturated}")

    # Design headers and pinned values
    limits = (-OUT_LIMIT, OUT_LIMIT - 1)
    for expected in window.records:
        line, _ = flags[expected.line]
        got = run.ring.read_slot(expected.slot)
        flagged = bool(got.status & regs.ST_SATURATED)
        tb.check(flagged == line.saturated, f"line {expected.line}: SATURATED {flagged}, model {line.saturated}")
        if not tb.check(got.iq and got.q.shape == line.q.shape, f"line {expected.line}: no IQ outputs to compare"):
            continue
        pinned = int(np.isin(got.q, limits).sum())
        tb.check(pinned >= int(line.saturated_q.sum()),
                 f"line {expected.line}: {pinned} Q outputs at the limits, {int(line.saturated_q.sum())} saturated")
        tb.check(not np.any(got.i), f"line {expected.line}: I is not zero")

    # A read leaves CNT_IQ_SAT as it is, a write clears it
    again = await tb.read(regs.CNT_IQ_SAT)
    tb.check(again == saturated_i + saturated_q, f"CNT_IQ_SAT reads {again} on its second read")
    await tb.write(regs.CNT_IQ_SAT, 0)
    cleared = await tb.read(regs.CNT_IQ_SAT)
    tb.check(cleared == 0, f"CNT_IQ_SAT reads {cleared} after a write")

    tb.cover["C29 Q saturated"] += saturated_q
    tb.finish()


# ============================================================================
# 2 SRAM accesses with six records
# ============================================================================

SIX_WINDOW = 10912
SIX_SLOTS  = 16


@cocotb.test()
async def iq_sram_accesses_six_records(dut):
    bank = with_iq(overlap_bank(2, window=SIX_WINDOW, pitch=64), 0, PHASE_INC, lowpass(0))
    records = [model.sector_record(FIRST_TRANSMIT, overlap=True, tx_index=0, fnumber=8, shape=1),
               model.sector_record(FIRST_TRANSMIT // 2 + 1, overlap=False, tx_index=1, fnumber=8, shape=1)]
    tb, run = await start(dut, bank, records, ring_slots=SIX_SLOTS)
    tb.check(run.ring.slot_shift == 16, f"RING_SLOT_SHIFT {run.ring.slot_shift} for IQ24 at W = {SIX_WINDOW}")
    writes = SlotWrites(tb, run)

    # Stored lines, then the flushing window alone
    await transmit_and_publish(tb, run, bank, records[0], seed=61)
    before = int(dut.ram_accesses.value)
    window = await transmit_and_publish(tb, run, bank, records[1], seed=62)
    await tb.cycles(20)
    accesses, rate = sram_figure(dut, window, before)
    await finish_iq(tb, run)

    layout = [(record.tx_index, record.line, record.iq) for record in window.records]
    tb.check(layout == [(0, 2, True), (0, 3, True)] + [(1, line, True) for line in range(4)],
             f"model: flushing window writes {layout}")
    together = writes.most_open([record.slot for record in window.records])
    dut._log.info("flushing window: %d IQ records open together", together)
    if together == 6:
        tb.cover["C26 six IQ records open at once"] += 1

    dut._log.info("SRAM accesses IQ24 D = 1, six records, W = %d: %d, %.4f per channel per input sample "
                  "(limit %.1f)", SIX_WINDOW, accesses, rate, SRAM_LIMIT)
    tb.check(accesses > 0, "no SRAM access counted")
    tb.check(rate <= SRAM_LIMIT, f"IQ24 D = 1, six records, W = {SIX_WINDOW}: {rate:.4f} SRAM accesses per "
                                 f"channel per input sample")
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_iq_saturation_q": ["iq_saturation_q_only"],
    "test_iq_sram_six_records": ["iq_sram_accesses_six_records"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
