# ============================================================================
# test_top_iq.py  IQ demodulation at the top of the small build
# ============================================================================

import numpy as np
import cocotb
from cocotb.triggers import RisingEdge
from scipy.signal import firwin

import model
from tb import regs, top_build
from tb.env import Testbench
from tb.scenario import TopRun, sector_scatterers, slot_shift_for, with_iq
from test_top import (ESR_LIMIT_DB, SRAM_LIMIT, finish_after_last_output, finish_run, make_bank,
                      run_after_last_output, run_transmits, sector_records, start)

BUILD = "gmb_bf64"

# ============================================================================
# Pulse and filter
# ============================================================================

SAMPLE_MHZ      = 40.0
PULSE_MHZ       = 2.5
PULSE_BANDWIDTH = 0.6
PHASE_INC       = round(PULSE_MHZ / SAMPLE_MHZ * (1 << 16))
DC_GAIN         = 2.0
STOP_DB         = 20.0
COEFF_LIMIT     = 1 << 17
OUT_LIMIT       = 1 << 23

# Idle and margin figures, in cycles
IDLE_GAP        = 20000
QUIET_MARGIN    = 64
RESET_CYCLES    = 12


def pulse_halfwidth_mhz(level_db=STOP_DB):
    """Baseband half-width of the pulse spectrum at ``level_db`` below its peak.

    gausspulse puts its -6 dB points at fc (1 +- bw / 2), and a Gaussian
    spectrum falls in dB with the square of the distance from its centre.
    """
    return PULSE_MHZ * PULSE_BANDWIDTH / 2 * np.sqrt(level_db / 6.0)


def lowpass(decimation, gain=DC_GAIN):
    """Window-method low-pass of 8 D taps, 16 fraction bits, DC gain ``gain``."""
    taps = firwin(8 << decimation, pulse_halfwidth_mhz() / (SAMPLE_MHZ / 2))
    coefficients = np.round(taps * gain / taps.sum() * (1 << regs.IQ_COEFF_FRACTION)).astype(np.int64)
    assert np.all(np.abs(coefficients) < COEFF_LIMIT), "tap outside 18 bits"
    return coefficients


def iq_bank(window, decimation, format16=False, phase_inc=PHASE_INC, coefficients=None, **fields):
    bank = make_bank(64, window, format16=format16, **fields)
    if coefficients is None:
        coefficients = lowpass(decimation)
    return with_iq(bank, decimation, phase_inc, coefficients)


# ============================================================================
# Checks
# ============================================================================


def check_operation_counts(tb, run):
    """Each IQ record of the model makes 8 W - 16 D operations."""
    for window in run.windows:
        for expected in window.records + window.unplaced:
            if expected.iq and not expected.status & model.DROPPED:
                want = 8 * expected.length - 16 * (1 << expected.decim)
                tb.check(expected.ops == want, f"model: tx {expected.tx_index} line {expected.line} makes "
                                               f"{expected.ops} IQ operations, 8 W - 16 D is {want}")


def check_iq_window(tb, run, window, label):
    """Error-to-signal of the window's IQ records against the double chain, logged."""
    esr = run.iq_error_to_signal(window)
    tb.check(esr <= ESR_LIMIT_DB, f"{label}: IQ error-to-signal {esr:.2f} dB above {ESR_LIMIT_DB} dB")
    operations = sum(record.ops for record in window.records)
    tb.dut._log.info("%s: IQ error-to-signal %.2f dB over %d records, %d IQ operations", label, esr,
                     len(window.records), operations)
    return esr


def count_iq_records(tb, run):
    """IQ records in the ring with their samples, by decimation."""
    for window in run.windows:
        for expected in window.records:
            got = run.ring.read_slot(expected.slot)
            if run.ring.header_written(expected.slot) and got.iq and got.data.size:
                tb.cover[f"C25 IQ record at D = {1 << got.decimation}"] += 1


async def finish_iq(tb, run):
    """Records, counters with IQ_OPS and CNT_IQ_SAT, interrupt, then the model's own counts."""
    await finish_run(tb, run)
    check_operation_counts(tb, run)
    count_iq_records(tb, run)


async def start_with_slots(dut, bank, records, slot_shift, ring_slots=32, seed=11):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, records, ring_slots=ring_slots, slot_shift=slot_shift)
    await run.enable()
    return tb, run


class EdgeCounter:
    """Rising edges of the IQ demodulator's gated clock, in and out of reset."""

    def __init__(self, tb):
        self.tb = tb
        self.handle = None
        self.edges = 0
        self.reset_edges = 0
        try:
            self.handle = tb.dut.u_dut.u_top.u_iq_demod.iq_clk
        except AttributeError as error:
            tb.check(False, f"gated clock u_top.u_iq_demod.iq_clk not found ({error})")
            return
        self._task = cocotb.start_soon(self._count())

    async def _count(self):
        edge = RisingEdge(self.handle)
        while True:
            await edge
            if self.tb.dut.rst_n.value == 1:
                self.edges += 1
            else:
                self.reset_edges += 1

    def expect_quiet(self, since, what):
        edges = self.edges - since
        if self.tb.check(self.handle is not None, f"iq_clk not counted {what}"):
            self.tb.check(edges == 0, f"iq_clk took {edges} edges {what}")
        self.tb.dut._log.info("iq_clk: %d edges %s", edges, what)

    def expect_running(self, since, what):
        edges = self.edges - since
        self.tb.check(edges > 0, f"iq_clk took no edge {what}")
        self.tb.dut._log.info("iq_clk: %d edges %s", edges, what)


async def transmit_and_publish(tb, run, bank, record, seed, gap=64):
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + gap) if run.windows else None
    frame_start = record.tx_index % bank.tx_per_frame == 0
    lanes = run.window_lanes(bank, sector_scatterers(record.sine_tx, bank.window, seed=seed), seed=seed)
    window = run.transmit(record.tx_index, frame_start, record, lanes, cycle=cycle)
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {record.tx_index}")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    return window


# ============================================================================
# 1 One transmit per decimation
# ============================================================================


async def one_transmit(dut, decimation, format16=False):
    bank = iq_bank(1024, decimation, format16=format16)
    records = sector_records(1)
    tb, run = await start(dut, bank, records)
    await run_transmits(tb, run, bank, records, 1)
    await finish_iq(tb, run)

    window = run.windows[0]
    tb.check(all(record.saturations == 0 for record in window.records), "model: an output saturated")
    layout = "IQ16" if format16 else "IQ24"
    check_iq_window(tb, run, window, f"{layout} D = {1 << decimation}")
    tb.require_cover([f"C25 IQ record at D = {1 << decimation}"])
    tb.finish()


@cocotb.test()
async def iq24_decimation_1(dut):
    await one_transmit(dut, 0)


@cocotb.test()
async def iq24_decimation_2(dut):
    await one_transmit(dut, 1)


@cocotb.test()
async def iq24_decimation_4(dut):
    await one_transmit(dut, 2)


@cocotb.test()
async def iq24_decimation_8(dut):
    await one_transmit(dut, 3)


@cocotb.test()
async def iq16_decimation_4(dut):
    await one_transmit(dut, 2, format16=True)


# ============================================================================
# 2 Back-to-back windows
# ============================================================================


async def iq_back_to_back_short(dut, decimation):
    bank = iq_bank(256, decimation, tx_per_frame=3, pitch=32)
    records = sector_records(3, fnumber=8)
    tb, run = await start(dut, bank, records, streams_from_reset=True)
    monitor = await run_after_last_output(tb, run, [bank] * 3, records, 3)
    await finish_after_last_output(tb, run, monitor, finish=finish_iq)
    outputs = 256 >> decimation
    for window in run.windows:
        tb.check([record.samples for record in window.records] == [outputs] * 4,
                 f"model: tx {window.tx_index} records carry {[r.samples for r in window.records]} outputs")
    tb.finish()


@cocotb.test()
async def iq_back_to_back_256(dut):
    await iq_back_to_back_short(dut, 3)


@cocotb.test()
async def iq_back_to_back_256_d1(dut):
    await iq_back_to_back_short(dut, 0)


@cocotb.test()
async def iq_back_to_back_16384(dut):
    # D = 1, then D = 8 from a bank committed during the first window and
    # swapped in by the second trigger, a frame start
    bank = iq_bank(16384, 0, tx_per_frame=2, pitch=64)
    eighth = iq_bank(16384, 3, tx_per_frame=2, pitch=64)
    records = sector_records(2, fnumber=8)
    tb, run = await start(dut, bank, records, ring_slots=16)
    tb.check(run.ring.slot_shift == 17, f"RING_SLOT_SHIFT {run.ring.slot_shift} for IQ24 at W = 16,384")
    shift = await tb.read(regs.RING_SLOT_SHIFT)
    tb.check(shift == 17, f"RING_SLOT_SHIFT reads {shift}")

    # The shadow bank is locked by the first commit until the first trigger swaps it in
    async def commit_eighth(t):
        if t == 0:
            await tb.cycles(run.windows[0].trigger_cycle - tb.timeline.stream_cycle() + 1)
            await run.write_shadow(eighth)
            await run.commit()

    monitor = await run_after_last_output(tb, run, [bank, eighth, eighth], [records[0], records[0], records[1]], 3,
                                          frame_starts=[True, True, False], between=commit_eighth)
    await finish_after_last_output(tb, run, monitor, finish=finish_iq)
    tb.check([window.bank.decimation for window in run.windows] == [0, 3, 3],
             f"model: decimation codes {[window.bank.decimation for window in run.windows]}")

    # Deepest outputs on their own, those of the last 256 samples
    for window in run.windows:
        for expected in window.records:
            got = run.ring.read_slot(expected.slot)
            outputs = 16384 >> expected.decim
            deep = slice(2 * (outputs - (256 >> expected.decim)), 2 * outputs)
            if got.data.shape[0] == 2 * outputs:
                tb.check(np.array_equal(got.data[deep], expected.sample_words()[deep]),
                         f"tx {expected.tx_index} line {expected.line}: deepest outputs differ")
            else:
                tb.check(False, f"tx {expected.tx_index} line {expected.line}: {got.data.shape[0]} values read")
    tb.finish()


# ============================================================================
# 3 SRAM accesses
# ============================================================================


def sram_figure(dut, window, before):
    accesses = int(dut.ram_accesses.value) - before
    inputs = 64 * (window.bank.window + model.READ_LAG)
    return accesses, accesses / inputs


async def sram_beside_rf(dut, window_length, ring_slots=32):
    rf_bank = make_bank(64, window_length, pitch=64)
    bank = with_iq(rf_bank, 0, PHASE_INC, lowpass(0))
    records = sector_records(1, fnumber=8)
    tb, run = await start_with_slots(dut, rf_bank, records, slot_shift_for(bank), ring_slots=ring_slots)

    figures = {}
    for label, own in (("RF24", rf_bank), ("IQ24 D = 1", bank)):
        if own is bank:
            await run.write_shadow(bank)
            await run.commit()
        before = int(dut.ram_accesses.value)
        window = await transmit_and_publish(tb, run, own, records[0], seed=7)
        await tb.cycles(20)
        figures[label] = sram_figure(dut, window, before)
    await finish_iq(tb, run)

    for label, (accesses, rate) in figures.items():
        dut._log.info("SRAM accesses %s, W = %d: %d, %.4f per channel per input sample (limit %.1f)",
                      label, window_length, accesses, rate, SRAM_LIMIT)
    accesses, rate = figures["IQ24 D = 1"]
    tb.check(accesses > 0, "no SRAM access counted")
    tb.check(rate <= SRAM_LIMIT, f"IQ24 D = 1, W = {window_length}: {rate:.4f} SRAM accesses per channel "
                                 f"per input sample")
    tb.finish()


@cocotb.test()
async def iq_sram_accesses(dut):
    await sram_beside_rf(dut, 1024)


@cocotb.test()
async def iq_sram_accesses_16384(dut):
    await sram_beside_rf(dut, 16384, ring_slots=16)


@cocotb.test()
async def iq_sram_accesses_long(dut):
    window_length = 10912
    bank = iq_bank(window_length, 0, pitch=64)
    records = sector_records(1, fnumber=8)
    tb, run = await start(dut, bank, records, ring_slots=8)
    tb.check(run.ring.slot_shift == 16, f"RING_SLOT_SHIFT {run.ring.slot_shift} for IQ24 at W = 10,912")
    before = int(dut.ram_accesses.value)
    window = await transmit_and_publish(tb, run, bank, records[0], seed=8)
    await tb.cycles(20)
    accesses, rate = sram_figure(dut, window, before)
    await finish_iq(tb, run)

    dut._log.info("SRAM accesses IQ24 D = 1, W = %d: %d, %.4f per channel per input sample (limit %.1f)",
                  window_length, accesses, rate, SRAM_LIMIT)
    tb.check(accesses > 0, "no SRAM access counted")
    tb.check(rate <= SRAM_LIMIT, f"IQ24 D = 1, W = {window_length}: {rate:.4f} SRAM accesses per channel "
                                 f"per input sample")
    tb.finish()


# ============================================================================
# 4 First token and gated clock
# ============================================================================


@cocotb.test()
async def iq_after_idle_gap(dut):
    bank = iq_bank(512, 1, tx_per_frame=2, pitch=128)
    records = sector_records(2, fnumber=12)
    tb, run = await start(dut, bank, records)
    clock = EdgeCounter(tb)

    mark = clock.edges
    await tb.cycles(QUIET_MARGIN)
    clock.expect_quiet(mark, "between ENABLE and the first trigger")

    mark = clock.edges
    await transmit_and_publish(tb, run, bank, records[0], seed=21)
    clock.expect_running(mark, "over the first IQ window")

    mark = clock.edges
    tb.timeline.set_watchdog(IDLE_GAP + 1000, "idle gap")
    await tb.cycles(IDLE_GAP)
    clock.expect_quiet(mark, f"over {IDLE_GAP} idle cycles after the first window was published")

    mark = clock.edges
    await transmit_and_publish(tb, run, bank, records[1], seed=22)
    clock.expect_running(mark, "over the window after the idle gap")
    await finish_iq(tb, run)
    tb.finish()


@cocotb.test()
async def iq_after_reset(dut):
    bank = iq_bank(512, 2, pitch=128)
    records = sector_records(1, fnumber=12)
    tb, run = await start(dut, bank, records)
    clock = EdgeCounter(tb)

    # Reset while the IQ records of the first window are being formed
    first = run.transmit(0, True, records[0], run.window_lanes(bank, sector_scatterers(
        records[0].sine_tx, bank.window, seed=31), seed=31))
    tb.timeline.set_watchdog(run.wait_budget(first) + 4000, "first window")
    await tb.cycles(9 * (model.READ_LAG + 300))
    tb.cover["C13 reset in mid-window"] += 1
    reset_mark = clock.reset_edges
    dut.rst_n.value = 0
    await tb.cycles(RESET_CYCLES)
    tb.timeline.stop_streams()
    dut.rst_n.value = 1
    await tb.cycles(4)
    in_reset = clock.reset_edges - reset_mark
    tb.check(in_reset >= RESET_CYCLES - 2, f"iq_clk took {in_reset} edges over {RESET_CYCLES} reset cycles")
    dut._log.info("iq_clk: %d edges over %d reset cycles", in_reset, RESET_CYCLES)

    # A fresh run after reset
    mark = clock.edges
    run = TopRun(tb)
    await run.configure(bank, records)
    await run.enable()
    clock.expect_quiet(mark, "from reset to the first trigger after it")
    await run_transmits(tb, run, bank, records, 1, seed=32)
    await finish_iq(tb, run)
    tb.finish()


@cocotb.test()
async def iq_clock_rf_window(dut):
    rf_bank = make_bank(64, 512, tx_per_frame=1, pitch=128)
    bank = with_iq(rf_bank, 1, PHASE_INC, lowpass(1))
    records = sector_records(1, fnumber=12)
    tb, run = await start(dut, rf_bank, records)
    clock = EdgeCounter(tb)

    mark = clock.edges
    await transmit_and_publish(tb, run, rf_bank, records[0], seed=41)
    await tb.cycles(QUIET_MARGIN)
    clock.expect_quiet(mark, "over an RF-only window")
    await run.check_iq_counters()

    await run.write_shadow(bank)
    await run.commit()
    mark = clock.edges
    await transmit_and_publish(tb, run, bank, records[0], seed=42)
    clock.expect_running(mark, "over the IQ window")

    mark = clock.edges
    tb.timeline.set_watchdog(3000, "quiet after the IQ window")
    await tb.cycles(2000)
    clock.expect_quiet(mark, "over 2,000 cycles after the IQ window was published")
    await finish_iq(tb, run)
    tb.finish()


# ============================================================================
# 5 Saturation
# ============================================================================

# Line 3 keeps unit gain, so it must stay below saturation
SATURATION_GAIN = (40000, 40000, 40000, 16384)
SATURATION_PEAK = 8000


async def saturation(dut, phase_inc, coefficients, decimation, q_expected):
    gain = np.repeat(np.array(SATURATION_GAIN, dtype=np.int64)[:, None], regs.TABLE_POINTS, axis=1)
    bank = iq_bank(1024, decimation, phase_inc=phase_inc, coefficients=coefficients, gain=gain)
    records = sector_records(1)
    tb, run = await start(dut, bank, records)
    scatterers = sector_scatterers(records[0].sine_tx, bank.window, seed=51)
    elements = model.element_rf(scatterers, bank, noise=2.0, seed=51, peak=SATURATION_PEAK)
    lanes = model.afe_lanes(elements, bank)
    window = run.transmit(0, True, records[0], lanes)
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    await finish_iq(tb, run)

    # Model preconditions
    limits = (-OUT_LIMIT, OUT_LIMIT - 1)
    pinned_i = sum(int(np.isin(record.values, limits).sum()) for record in window.records)
    pinned_q = sum(int(np.isin(record.values_q, limits).sum()) for record in window.records)
    saturated = [bool(record.status & model.SATURATED) for record in window.records]
    dut._log.info("model: %d saturated values, %d I and %d Q at the limits, SATURATED on lines %s",
                  run.block.counters["iq_sat"], pinned_i, pinned_q,
                  [r.line for r, flag in zip(window.records, saturated) if flag])
    tb.check(pinned_i > 0, "model: no I output saturated")
    tb.check((pinned_q > 0) == q_expected, f"model: {pinned_q} Q outputs at the limits")
    tb.check(any(saturated) and not all(saturated), f"model: SATURATED on {saturated}")

    # Design headers and pinned outputs
    for expected in window.records:
        got = run.ring.read_slot(expected.slot)
        flagged = bool(got.status & regs.ST_SATURATED)
        tb.check(flagged == bool(expected.status & model.SATURATED),
                 f"line {expected.line}: SATURATED {flagged}, model {bool(expected.status & model.SATURATED)}")
        if got.iq and got.data.size:
            for part, values, want in (("I", got.i, expected.values), ("Q", got.q, expected.values_q)):
                pinned, modelled = int(np.isin(values, limits).sum()), int(np.isin(want, limits).sum())
                tb.check(pinned == modelled, f"line {expected.line}: {pinned} {part} outputs at the limits, "
                                             f"model {modelled}")
        else:
            tb.check(False, f"line {expected.line}: no IQ outputs to compare")
    tb.finish()


@cocotb.test()
async def iq_saturation_i_only(dut):
    # With P = 0 the sine is zero, so Q is zero and only I can saturate
    taps = np.zeros(8, dtype=np.int64)
    taps[1] = COEFF_LIMIT - 1
    taps[2] = 60000
    await saturation(dut, 0, taps, 0, q_expected=False)


@cocotb.test()
async def iq_saturation_i_and_q(dut):
    await saturation(dut, PHASE_INC, lowpass(2, gain=4 * DC_GAIN), 2, q_expected=True)


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_iq_one_transmit": ["iq24_decimation_1", "iq24_decimation_2", "iq24_decimation_4",
                             "iq24_decimation_8", "iq16_decimation_4"],
    "test_iq_back_to_back": ["iq_back_to_back_256", "iq_back_to_back_256_d1", "iq_back_to_back_16384"],
    "test_iq_sram_accesses": ["iq_sram_accesses", "iq_sram_accesses_long", "iq_sram_accesses_16384"],
    "test_iq_first_token": ["iq_after_idle_gap", "iq_after_reset"],
    "test_iq_clock_gate": ["iq_clock_rf_window"],
    "test_iq_saturation": ["iq_saturation_i_only", "iq_saturation_i_and_q"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
