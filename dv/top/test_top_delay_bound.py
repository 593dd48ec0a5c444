# ============================================================================
# test_top_delay_bound.py  Applied delays of steep four-line records
# ============================================================================

import math

import cocotb
import numpy as np

import model
from model.arithmetic import FOUR_LINE_APERTURE_DEPTH
from tb import regs, top_build
from tb.env import Testbench
from tb.monitors import DelayMonitor
from tb.scenario import TopRun
from test_top import finish_run, lanes_for, make_bank

BUILD = "gmb_bf64"
DELAY_TOLERANCE = 1 / 32
WINDOW = 512
PITCH = 120
HANN = 1
STEEP_SINES = (23170, 23388, 23607, 23825)
F10_SINES = (23228, 23507, 23786, 24065)
SINE_45 = 23170

# ============================================================================
# Records
# ============================================================================


def cosine_of(sine):
    return math.isqrt((1 << 30) - sine * sine)


def steep_record(sines, fnumber=8, sine_tx=SINE_45, tx_index=0):
    record = model.make_record(tx_index=tx_index, sine_tx=sine_tx, fnumber=fnumber, shape=HANN)
    record.sine = tuple(sines)
    record.cosine = tuple(cosine_of(sine) for sine in sines)
    return record


def offset_limit(fnumber):
    """Largest |sine_l - sine_tx| that rule V21 accepts."""
    return 256 * fnumber * fnumber // 25


def centred_record(sine_tx, fnumber, distance, tx_index=0):
    """Four evenly spaced lines from sine_tx - distance to sine_tx + distance."""
    sines = [sine_tx - distance + (2 * distance * k) // 3 for k in range(4)]
    return steep_record(sines, fnumber=fnumber, sine_tx=sine_tx, tx_index=tx_index)


def one_sided_record(sine_tx, fnumber, distance, tx_index=0):
    """Four evenly spaced lines from sine_tx to sine_tx + distance."""
    sines = [sine_tx + (distance * k) // 3 for k in range(4)]
    return steep_record(sines, fnumber=fnumber, sine_tx=sine_tx, tx_index=tx_index)


def steep_bank(large, pitch, window=WINDOW, tx_per_frame=1):
    build = model.BF128 if large else model.BF64
    reset = model.reset_bank(build)
    return make_bank(build.channels, window, tx_per_frame=tx_per_frame, pitch=pitch,
                     lane=reset.lane, offset=reset.offset)


def v10_limit_record(centre, fnumber, pitch, large=False):
    """Centred lines at the 13-sample spread of V10, which binds before V21 here."""
    record = model.spread_record(steep_bank(large, pitch), centre, fnumber=fnumber, spread=13, shape=HANN)
    assert model.records.offset_rule_holds(record), f"V21 binds first for {record.sine}"
    return record


# ============================================================================
# Window with the delay probe
# ============================================================================


async def steep_window(dut, record, large=False, pitch=PITCH):
    """One accepted window of W = 512 with the reset channel map: every record
    bit-exact, every probed delay equal to the model's, no channel-line issued
    below the four-line depth floor, and the worst applied delay of every
    issued channel-line within 1/32 sample of (n + rho_l) / 2."""
    bank = steep_bank(large, pitch)
    failed = model.validate(record, bank, 0)
    assert not failed, f"model rules failed {failed}"

    tb = Testbench(dut, large=large, seed=41)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, [record])
    await run.enable()
    monitor = DelayMonitor.attach(tb)

    window = run.transmit(0, True, record, lanes_for(run, bank, record, 600))
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    await finish_run(tb, run)

    modelled = run.model_delay_error(window)
    first_issued = int(np.nonzero((window.result.weights != 0).any(axis=0))[0].min())
    tb.check(first_issued >= FOUR_LINE_APERTURE_DEPTH, f"model issues a channel-line at sample {first_issued}")
    if monitor is None:
        tb.check(False, "delay interface of the slices not found, applied delays not measured")
    else:
        worst, count, mismatches = monitor.check(window)
        shallow = sorted({sample for _, sample, weight, _ in monitor.transfers
                          if weight and sample < FOUR_LINE_APERTURE_DEPTH})
        dut._log.info("PITCH %d, sine_tx %d, sines %s, F %d/16: worst applied delay %.2f/64 sample "
                      "(model %.2f/64) over %d channel-line samples, first issued sample %d (model)",
                      pitch, record.sine_tx, record.sine, record.fnumber, 64 * worst, 64 * modelled, count,
                      first_issued)
        tb.check(count == window.issued, f"{count} delays probed, {window.issued} issued")
        tb.check(mismatches == 0, f"{mismatches} probed delays differ from the model")
        tb.check(not shallow, f"channel-lines issued at samples {shallow[:8]}, below {FOUR_LINE_APERTURE_DEPTH}")
        tb.check(worst <= DELAY_TOLERANCE, f"applied delay {64 * worst:.2f}/64 sample from the exact geometry")
    tb.check(modelled <= DELAY_TOLERANCE, f"model delay {64 * modelled:.2f}/64 sample from the exact geometry")
    tb.finish()


# ============================================================================
# Steep records at PITCH 120
# ============================================================================


@cocotb.test()
async def steep_fnumber_half(dut):
    """F-number 0.5, line sines 23,170 to 23,825."""
    await steep_window(dut, steep_record(STEEP_SINES))


@cocotb.test()
async def steep_fnumber_half_mirrored(dut):
    """steep_fnumber_half mirrored to -45 degrees."""
    await steep_window(dut, steep_record([-sine for sine in STEEP_SINES], sine_tx=-SINE_45))


@cocotb.test()
async def steep_fnumber_ten_sixteenths(dut):
    """F-number 10/16, line sines 23,228 to 24,065."""
    await steep_window(dut, steep_record(F10_SINES, fnumber=10))


@cocotb.test()
async def steep_fnumber_half_large(dut):
    """steep_fnumber_half on 128 channels."""
    await steep_window(dut, steep_record(STEEP_SINES), large=True)


# ============================================================================
# Limits of V21 and V10
# ============================================================================


@cocotb.test()
async def steep_v21_centred_pitch_24(dut):
    """F-number 0.5 at 45 degrees, PITCH 24, lines 22,515 to 23,825 on both sides
    of the transmit sine, 655 from it (25 * 655 = 16,375 against 16,384). The
    model's worst delay error over a sweep of both builds, PITCH 16 to 400,
    F-numbers 8 to 24 and the limits of V10 and V21 is 1.48/64 sample, and this
    record reaches it at sample 38, six samples past the depth floor."""
    await steep_window(dut, centred_record(SINE_45, 8, offset_limit(8)), pitch=24)


@cocotb.test()
async def steep_v21_broadside_pitch_24(dut):
    """F-number 0.5 on the array axis, PITCH 24, lines -655 to 655 at the limit
    of V21 on both sides. The worst record of the sweep at 0 degrees, with a
    model error of 1.32/64 sample."""
    await steep_window(dut, centred_record(0, 8, offset_limit(8)), pitch=24)


@cocotb.test()
async def steep_v21_fnumber_16_mirrored_pitch_24(dut):
    """F-number 1 at -45 degrees, PITCH 24, lines -25,791 to -20,549, 2,621 on
    either side of the transmit sine (25 * 2,621 = 65,525 against 65,536). The
    outer line lies beyond 51 degrees. The worst record of the sweep at
    F-number 1, with a model error of 1.35/64 sample."""
    await steep_window(dut, centred_record(-SINE_45, 16, offset_limit(16)), pitch=24)


@cocotb.test()
async def steep_v10_fnumber_16_pitch_400(dut):
    """F-number 1 at -45 degrees, PITCH 400, lines centred on the transmit sine at
    the 13-sample spread of V10. The wide aperture makes V10 bind at about half
    the V21 distance. The worst V10-bound record of the sweep at F-number 1,
    with a model error of 1.29/64 sample."""
    await steep_window(dut, v10_limit_record(-SINE_45, 16, 400), pitch=400)


@cocotb.test()
async def steep_v21_fnumber_9_pitch_16_large(dut):
    """128 channels, F-number 9/16 at 45 degrees, PITCH 16, lines 22,341 to
    23,999, 829 on either side of the transmit sine (25 * 829 = 20,725 against
    20,736). The worst record of the sweep at PITCH 16, with a model error of
    1.37/64 sample."""
    await steep_window(dut, centred_record(SINE_45, 9, offset_limit(9)), large=True, pitch=16)


@cocotb.test()
async def steep_v21_fnumber_9_pitch_400_large(dut):
    """128 channels, F-number 9/16 at 45 degrees, PITCH 400, lines from the
    transmit sine outwards to 23,999 at the limit of V21. The worst record of
    the sweep at PITCH 400, with a model error of 1.34/64 sample at sample 312."""
    await steep_window(dut, one_sided_record(SINE_45, 9, offset_limit(9)), large=True, pitch=400)


@cocotb.test()
async def steep_v10_fnumber_16_pitch_400_large(dut):
    """steep_v10_fnumber_16_pitch_400 on 128 channels at +45 degrees."""
    await steep_window(dut, v10_limit_record(SINE_45, 16, 400, large=True), large=True, pitch=400)


# ============================================================================
# Depth floor
# ============================================================================


@cocotb.test()
async def floor_broadside_pitch_120(dut):
    """The sector transmit nearest 0 degrees at F-number 0.5 and PITCH 120. The
    channels next to the array centre (X = 120) have A_g = 960, so without the
    depth floor they would be inside the aperture from sample 4. The delay probe
    must see no issued channel-line below sample 32, and every line record is
    compared with the model bit for bit, so a channel summed below sample 32
    also shows in the line samples, which the model holds at zero there."""
    record = model.sector_record(model.nearest_transmit(0), tx_index=0, fnumber=8, shape=HANN)
    bank = steep_bank(False, PITCH)
    nearest = int(np.abs(bank.positions()).min())
    assert record.fnumber * nearest < 256 * 4, f"A_g = {record.fnumber * nearest} keeps the centre out at sample 4"
    weights = model.weights(record, bank, np.arange(bank.window))
    centre = np.abs(bank.positions()) == nearest
    assert not weights[:, :FOUR_LINE_APERTURE_DEPTH].any(), "model weights below the depth floor"
    assert weights[centre, FOUR_LINE_APERTURE_DEPTH].all(), "model keeps the centre channels out at the floor"
    await steep_window(dut, record, pitch=PITCH)


# ============================================================================
# Rule V21
# ============================================================================


async def v21_frame(dut, large=False):
    """Three transmits of W = 256, PITCH 120, F-number 0.5: the first record has a
    line one unit beyond V21 at 45 degrees (656 from the transmit sine), the
    second is the same record at the limit (655) and the third has lines -656 to
    656 at 0 degrees. Each rejected record breaks V21 alone, its window writes
    nothing to the ring from its trigger on, CNT_REC_REJECT is 2 and RECORD_ERROR
    is raised. The accepted window is bit-exact."""
    bank = steep_bank(large, PITCH, window=256, tx_per_frame=3)
    limit = offset_limit(8)
    records = [one_sided_record(SINE_45, 8, limit + 1, tx_index=0),
               one_sided_record(SINE_45, 8, limit, tx_index=1),
               centred_record(0, 8, limit + 1, tx_index=2)]
    wanted = [["V21"], [], ["V21"]]
    for record, want in zip(records, wanted):
        failed = model.validate(record, bank, record.tx_index)
        assert failed == want, f"tx {record.tx_index} sines {record.sine} fails {failed}, wanted {want}"

    tb = Testbench(dut, large=large, seed=43)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, records)
    await run.enable()
    late_writes = []

    def on_write(address, length):
        offset = address - run.ring.base
        if run.windows and run.windows[-1].skip and 0 <= offset < run.ring.slots * run.ring.slot_bytes:
            if tb.timeline.stream_cycle() >= run.windows[-1].trigger_cycle:
                late_writes.append((run.windows[-1].tx_index, address))

    tb.memory.write_listeners.append(on_write)
    for t, record in enumerate(records):
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(t, t == 0, record, lanes_for(run, bank, record, 700 + t), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        await tb.cycles(1000)
        producer = await tb.read(regs.RING_PRODUCER) & 0xFFFF
        rejects = await tb.read(regs.CNT_REC_REJECT)
        dut._log.info("after tx %d: RING_PRODUCER %d (model %d), CNT_REC_REJECT %d (model %d)", t, producer,
                      run.expected_producer, rejects, run.block.counters["rec_reject"])

    skips = [(w.skip, w.failed_rules, len(w.records)) for w in run.windows]
    tb.check(skips == [("reject", ["V21"], 0), (None, [], 4), ("reject", ["V21"], 0)], f"model windows {skips}")
    tb.check(not late_writes, f"{len(late_writes)} ring writes after a rejected trigger, first {late_writes[:1]}")
    producer = await tb.read(regs.RING_PRODUCER) & 0xFFFF
    tb.check(producer == run.expected_producer == 4, f"RING_PRODUCER {producer}, model {run.expected_producer}")
    tb.check(run.block.counters["rec_reject"] == 2, f"model: {run.block.counters['rec_reject']} rejected records")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)
    tb.finish()


@cocotb.test()
async def v21_limit_and_beyond(dut):
    """v21_frame on 64 channels."""
    await v21_frame(dut)


@cocotb.test()
async def v21_limit_and_beyond_large(dut):
    """v21_frame on 128 channels."""
    await v21_frame(dut, large=True)


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_steep_delay_bound": ["steep_fnumber_half", "steep_fnumber_half_mirrored", "steep_fnumber_ten_sixteenths",
                               "steep_v21_centred_pitch_24", "steep_v21_broadside_pitch_24",
                               "steep_v21_fnumber_16_mirrored_pitch_24", "steep_v10_fnumber_16_pitch_400"],
    "test_steep_delay_bound_large": ["steep_fnumber_half_large", "steep_v21_fnumber_9_pitch_16_large",
                                     "steep_v21_fnumber_9_pitch_400_large", "steep_v10_fnumber_16_pitch_400_large"],
    "test_aperture_floor": ["floor_broadside_pitch_120"],
    "test_v21_rejection": ["v21_limit_and_beyond"],
    "test_v21_rejection_large": ["v21_limit_and_beyond_large"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD, builds={"test_steep_delay_bound_large": "gmb_bf128",
                                                         "test_v21_rejection_large": "gmb_bf128"})
