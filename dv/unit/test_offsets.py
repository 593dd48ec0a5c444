# ============================================================================
# test_offsets.py  Square-root engine and line-offset generator
# ============================================================================

import math
import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import simulation

SQRT_TOPLEVEL = "gmb_sqrt_engine"
OFFSET_TOPLEVEL = "gmb_offset_gen"
WIDE_TOPLEVEL = "tb_offset_gen"
SQRT_TAG_WIDTH = 8

CHANNELS_PER_SLICE = 8
NUM_LINES = 4
CYCLES_PER_PERIOD = 9
WAKE_PERIOD = 242
DUE_LAG = 268
START_ROOT_LATENCY = 34
SAMPLE_BITS = 15

# Zone start minimum per spacing (Record validation rule V8)
ZONE_MINIMUM = {3: 0, 4: 128, 5: 512, 6: 2048, 7: 8192, 8: 16384}

# Line modes and the line groups 1 to 3 that each clocks
LINES_OF_MODE = {0: 4, 1: 8, 2: 16}
MODE_OF_LINES = {4: 0, 8: 1, 16: 2}
GROUPS_OF_LINES = {4: 0b000, 8: 0b001, 16: 0b111}
ALL_LINES = 16

# ============================================================================
# Reference
# ============================================================================


def fine_root(n, position, sine):
    """r = round(128 rho) from the scaled radicand Y(n)."""
    radicand = (n * n << 19) + (position * position << 9) - n * position * sine
    root = (math.isqrt(radicand >> 3) + 1) >> 1
    assert 8 * (2 * root - 1) ** 2 <= radicand < 8 * (2 * root + 1) ** 2
    return root


def line_cosine(sine):
    """c_l = round(2^22 sqrt(1 - s^2)) from the sine, 22 fraction bits."""
    return (math.isqrt(((1 << 30) - sine * sine) << 16) + 1) >> 1


def source_root(n, record, line):
    """rv_l(n) = round(128 |P_l - V|) from the transmit radicand Yv_l(n),
    and rv_0 for line None at depth 0."""
    source_x, source_z = record["source"]
    square = source_x * source_x + source_z * source_z
    if line is None:
        radicand = square << 9
    else:
        sine = record["sine"][line]
        radicand = ((n * n << 19) + (square << 9) - n * source_x * sine -
                    ((n * source_z * line_cosine(sine)) >> 7))
    assert 0 <= radicand < 1 << 50, (n, line, radicand)
    root = (math.isqrt(radicand >> 3) + 1) >> 1
    assert 8 * (2 * root - 1) ** 2 <= radicand < 8 * (2 * root + 1) ** 2
    return root


def transmit_term(n, record, line):
    """T_l(n_k) = rv_l - rv_0 - 128 n in 1/256 sample, zero when focused."""
    if "source" not in record:
        return 0
    return source_root(n, record, line) - source_root(0, record, None) - 128 * n


def positions(channels, slice_index, pitch):
    first = slice_index * CHANNELS_PER_SLICE
    return [(2 * g - channels + 1) * pitch for g in range(first, first + CHANNELS_PER_SLICE)]


def knot_schedule(zone_bound, spacing, length):
    """Knots from 0 until the first one past sample length - 1."""
    starts = [0] + list(zone_bound)
    knots = [0]
    while knots[-1] <= length - 1:
        knot = knots[-1]
        zone = max(j for j in range(len(starts)) if starts[j] <= knot)
        knots.append(knot + (1 << spacing[zone]))
    return knots


def valid_zones(zone_bound, spacing):
    """Rules V5 to V8 of the record validation."""
    if any(not 3 <= s <= 8 for s in spacing):
        return False
    if not 0 <= zone_bound[0] <= zone_bound[1] <= zone_bound[2] <= 16384:
        return False
    for j in range(3):
        if zone_bound[j] % (1 << max(spacing[j], spacing[j + 1])):
            return False
    starts = [0] + list(zone_bound)
    return all(starts[j] >= ZONE_MINIMUM[spacing[j]] for j in range(4))


def line_offsets(record, length, xs, first=0):
    """O_l(n) in 1/256 sample for n = first..length - 1, indexed [n - first][c][l]."""
    knots = knot_schedule(record["zone_bound"], record["spacing"], length)
    directions = [record["sine_tx"]] + list(record["sine"])
    lines = len(record["sine"])
    knot_values = []
    for knot in knots:
        terms = [transmit_term(knot, record, l) for l in range(lines)]
        values = []
        for x in xs:
            roots = [fine_root(knot, x, sine) for sine in directions]
            values.append([root - roots[0] + term for root, term in zip(roots[1:], terms)])
        knot_values.append(values)

    result = []
    k = 0
    for n in range(first, length):
        while knots[k + 1] <= n:
            k += 1
        low_knot = knots[k]
        step = knots[k + 1] - low_knot
        shift = step.bit_length() - 1
        assert step == 1 << shift
        low = knot_values[k]
        high = knot_values[k + 1]
        result.append([
            [low[c][l] + (((high[c][l] - low[c][l]) * (n - low_knot) + step // 2) >> shift)
             for l in range(lines)]
            for c in range(CHANNELS_PER_SLICE)
        ])
    return result


def expected_transfers(record, length, pitch, channels, slice_index, wake=0):
    """(n, c, delta[4]) in transfer order from the wake sample on,
    delta = (O + 2) >>> 2."""
    xs = positions(channels, slice_index, pitch)
    offsets = line_offsets(record, length, xs, wake)
    return [
        (n, c, tuple((offsets[n - wake][c][l] + 2) >> 2 for l in range(len(record["sine"]))))
        for n in range(wake, length)
        for c in range(CHANNELS_PER_SLICE)
    ]


def start_roots(record, pitch, channels, slice_index, wake):
    """Engine results for the transmit axis at the wake sample, per channel:
    s = isqrt(floor(Y / 8)), floor(Y / 8) - s^2 and Y mod 8."""
    results = []
    for x in positions(channels, slice_index, pitch):
        radicand = (wake * wake << 19) + (x * x << 9) - wake * x * record["sine_tx"]
        root = math.isqrt(radicand >> 3)
        results.append((root, (radicand >> 3) - root * root, radicand & 7))
    return results


def first_knot(record, knots, wake):
    return max(k for k in knots if k <= wake)


def pack_record(record):
    """record_t as one packed vector, first field most significant."""
    fields = [
        (12, record.get("tx_index", 0)),
        (1, 0),
        (2, 0),
        (8, record.get("fnumber", 16)),
        (16, record["sine_tx"]),
    ]
    fields += [(16, record["sine"][l] if l < len(record["sine"]) else 0) for l in reversed(range(NUM_LINES))]
    fields += [(16, 32767) for _ in range(NUM_LINES)]
    fields += [(15, record["zone_bound"][j]) for j in reversed(range(3))]
    fields += [(4, record["spacing"][j]) for j in reversed(range(4))]
    value = 0
    for width, field in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def make_record(sine_tx, line_delta, zone_bound, spacing):
    record = {
        "sine_tx": sine_tx,
        "sine": tuple(max(-32768, min(32767, sine_tx + d)) for d in line_delta),
        "zone_bound": tuple(zone_bound),
        "spacing": tuple(spacing),
    }
    assert valid_zones(record["zone_bound"], record["spacing"]), record
    return record


def random_record(rng):
    """Transmit axis within 45 degrees, lines within 0.02, zones obeying V5 to V8."""
    while True:
        spacing = [3] + [rng.randint(3, 8) for _ in range(3)]
        bounds = []
        previous = 0
        for j in range(3):
            unit = 1 << max(spacing[j], spacing[j + 1])
            low = max(previous, ZONE_MINIMUM[spacing[j + 1]])
            low = -(-low // unit) * unit
            high = min(16384, low + rng.choice((0, 1024, 4096, 16384)))
            bounds.append(rng.randrange(low, high + 1, unit) if high >= low else low)
            previous = bounds[-1]
        if valid_zones(bounds, spacing):
            break
    sine_tx = rng.randint(-23170, 23170)
    deltas = [rng.randint(-655, 655) for _ in range(NUM_LINES)]
    return make_record(sine_tx, deltas, bounds, spacing)


def cosine_of(sine):
    """The host's cosine, rounded down so that sine^2 + cosine^2 <= 2^30."""
    return math.isqrt((1 << 30) - sine * sine)


def random_wide_record(rng, lines, diverging, dense=False):
    """An 8- or 16-line record: lines within 45 degrees and 0.02 of the
    transmit axis, and for a diverging transmit a virtual source 2,048 to
    16,000 sample depths behind the array, within 45 degrees of the axis,
    so that every line points away from it (rules D1 to D3)."""
    record = random_record(rng)
    if dense:
        record["zone_bound"], record["spacing"] = (0, 0, 0), (3, 3, 3, 3)
    sine_tx = record["sine_tx"]
    record["sine"] = tuple(max(-23170, min(23170, sine_tx + rng.randint(-655, 655))) for _ in range(lines))
    record["cosine"] = tuple(cosine_of(s) for s in record["sine"])
    if diverging:
        distance = rng.choice((2048, rng.randint(2048, 16000), 16000))
        angle = rng.uniform(-0.785, 0.785)
        source_x = round(32 * distance * math.sin(angle))
        source_z = -round(32 * distance * math.cos(angle))
        assert source_x * source_x + source_z * source_z < 1 << 38
        assert all(s * source_x + c * source_z <= 0 for s, c in zip(record["sine"], record["cosine"]))
        record["source"] = (source_x, source_z)
    return record


# Directed records: transmit axis 0 and +-45 degrees, lines within 0.02
DIRECTED = {
    "dense_centre": make_record(0, (-655, -218, 218, 655), (0, 0, 0), (3, 3, 3, 3)),
    "plus_45": make_record(23170, (-655, -200, 300, 655), (512, 1024, 2048), (3, 5, 4, 6)),
    "minus_45": make_record(-23170, (655, 437, -437, -655), (128, 512, 2048), (3, 4, 5, 6)),
    "empty_zone_1": make_record(11585, (-100, 0, 100, 655), (256, 256, 2048), (3, 4, 4, 6)),
    "empty_zone_0": make_record(-5000, (-655, -300, 300, 655), (0, 512, 2048), (3, 3, 5, 6)),
    "lines_on_axis": make_record(12345, (0, 0, 0, 0), (128, 512, 2048), (3, 4, 5, 6)),
    "sparse_far": make_record(-23170, (-655, -218, 218, 655), (512, 8192, 16384), (3, 5, 7, 8)),
}

# Widest radicand: largest pitch, full-scale line sines
EXTREME = {
    "sine_tx": 23170,
    "sine": (-32768, 32767, -23170, 0),
    "zone_bound": (1024, 4096, 16384),
    "spacing": (3, 4, 6, 8),
}

# ============================================================================
# Square-root engine tests
# ============================================================================


def sqrt_width():
    return int(os.environ["OFFSETS_RADICAND_WIDTH"])


def sqrt_latency():
    return (sqrt_width() + 1) // 2


def edge_radicands(width):
    top = (1 << width) - 1
    values = [0, 1, 2, 3, 4, 5, 8, 9, 15, 16, 17, top, top - 1, 1 << (width - 1), (1 << (width - 1)) - 1]
    largest_root = math.isqrt(top)
    for root in (1, 2, 3, 255, 256, 4095, 65535, largest_root - 1, largest_root):
        for value in (root * root - 1, root * root, root * root + 1, root * root + 2 * root):
            if 0 <= value <= top:
                values.append(value)
    for bit in range(width):
        values.append(1 << bit)
        values.append((1 << bit) - 1)
    return values


async def sqrt_start(dut):
    dut.i_clk.value = 0
    dut.i_valid.value = 0
    dut.i_radicand.value = 0
    dut.i_tag.value = 0
    dut.i_rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def sqrt_stream(dut, values, rng=None, gap_rate=0.0, reset_at=None):
    """Drive values, one per accepted cycle, and check every result in order.

    Results of values driven before a reset are dropped by the reset. A value
    is also driven in the first cycle after the reset ends.
    """
    latency = sqrt_latency()
    pending = {}
    checked = 0
    index = 0
    cycle = 0
    reset_cycles = set()
    if reset_at is not None:
        reset_cycles = {reset_at, reset_at + 1, reset_at + 2}

    while index < len(values) or pending:
        # Check the output first: it belongs to an input driven latency cycles ago
        in_reset = cycle in reset_cycles
        valid = int(dut.o_valid.value)
        if cycle - 1 in reset_cycles:
            assert valid == 0, f"cycle {cycle}: o_valid high during reset"
        due = pending.pop(cycle, None)
        if due is not None:
            value, tag = due
            assert valid == 1, f"cycle {cycle}: no result for radicand {value:#x}"
            root = int(dut.o_root.value)
            assert root == math.isqrt(value), f"radicand {value:#x}: root {root}, expected {math.isqrt(value)}"
            remainder = int(dut.o_remainder.value)
            assert remainder == value - root * root, f"radicand {value:#x}: remainder {remainder}"
            assert int(dut.o_tag.value) == tag, f"radicand {value:#x}: tag"
            checked += 1
        else:
            assert valid == 0, f"cycle {cycle}: unexpected o_valid"

        if in_reset:
            dut.i_rst_n.value = 0
            dut.i_valid.value = rng.getrandbits(1) if rng else 0
            dut.i_radicand.value = 0
            if cycle == reset_at:
                pending.clear()
        else:
            dut.i_rst_n.value = 1
            drive = index < len(values) and (rng is None or rng.random() >= gap_rate or cycle - 1 in reset_cycles)
            dut.i_valid.value = int(drive)
            if drive:
                tag = index % (1 << SQRT_TAG_WIDTH)
                dut.i_radicand.value = values[index]
                dut.i_tag.value = tag
                pending[cycle + latency] = (values[index], tag)
                index += 1

        await FallingEdge(dut.i_clk)
        cycle += 1

    dut.i_valid.value = 0
    for _ in range(latency + 2):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_valid.value) == 0, "result without an input"
    return checked


@cocotb.test()
async def sqrt_edges(dut):
    """Zero, one, squares and their neighbours, powers of two and the full scale."""
    await sqrt_start(dut)
    values = edge_radicands(sqrt_width())
    checked = await sqrt_stream(dut, values)
    assert checked == len(values)


@cocotb.test()
async def sqrt_random(dut):
    """Random radicands of random length with random gaps."""
    await sqrt_start(dut)
    rng = random.Random(simulation.seed() + 11)
    width = sqrt_width()
    values = [rng.getrandbits(rng.randint(1, width)) for _ in range(4000)]
    checked = await sqrt_stream(dut, values, rng=rng, gap_rate=0.3)
    assert checked == len(values)


@cocotb.test()
async def sqrt_reset(dut):
    """A reset in mid-stream drops the results in flight, and an input in
    the first cycle after it is served."""
    await sqrt_start(dut)
    rng = random.Random(simulation.seed() + 12)
    width = sqrt_width()
    values = [rng.getrandbits(width) for _ in range(200)]
    await sqrt_stream(dut, values, rng=rng, gap_rate=0.1, reset_at=60)


# ============================================================================
# Offset generator bench
# ============================================================================


def bench_build():
    return int(os.environ["OFFSETS_CHANNELS"]), int(os.environ["OFFSETS_SLICE"])


class OffsetBench:
    """Time base, window control and a consumer of the offset transfers."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.channels, self.slice_index = bench_build()

    async def start(self):
        dut = self.dut
        dut.i_clk.value = 0
        dut.i_tick.value = 0
        dut.i_slot.value = 0
        dut.i_wake.value = 0
        dut.i_wake_sample.value = 0
        dut.i_window_id.value = 0
        dut.i_period.value = 0
        dut.i_record.value = 0
        dut.i_length.value = 256
        dut.i_pitch.value = 16
        dut.i_off_stop.value = 1
        self.wide = hasattr(dut, "i_group_en")
        self.outputs = ALL_LINES if self.wide else NUM_LINES
        if self.wide:
            dut.i_group_en.value = 0
            dut.i_line_mode.value = 0
            dut.i_diverging.value = 0
            dut.i_source_x.value = 0
            dut.i_source_z.value = 0
            for l in range(ALL_LINES):
                dut.i_line_sine[l].value = 0
        dut.i_rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for _ in range(3):
            await self.next_cycle()
        dut.i_rst_n.value = 1

    async def next_cycle(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1

    async def align(self):
        while self.cycle % CYCLES_PER_PERIOD:
            self.drive_time(0, self.cycle % CYCLES_PER_PERIOD)
            await self.next_cycle()

    def drive_time(self, period, slot):
        dut = self.dut
        dut.i_slot.value = slot
        dut.i_tick.value = int(slot == 0)
        dut.i_period.value = period & 0xFFFF

    def read_transfer(self):
        dut = self.dut
        tag = int(dut.o_off_tag.value)
        deltas = tuple(dut.o_off_delta[l].value.to_signed() for l in range(self.lines))
        return tag >> 16, (tag >> 1) & ((1 << SAMPLE_BITS) - 1), tag & 1, int(dut.o_off_channel.value), deltas

    async def window(self, record, length, pitch, window_id, mode="eager", rng=None, stop_rate=0.0,
                     skip=False, wake=0, wake_first=False, abort_period=None, reset_period=None,
                     readiness=False):
        """Run one window and check every transfer against the reference.

        The slice wakes at the tick of period wake + 242, and the bench
        starts two periods earlier, or at the wake itself with wake_first.
        mode "eager" takes each transfer as soon as it is offered, apart from
        random stops. mode "deadline" takes sample n of channel c exactly in
        slot c of period n + 268 and counts a miss when it is not offered then.
        The window may end early by a new wake (abort_period) or by a reset
        (reset_period). readiness checks the latency of the readiness rule,
        for a consumer that never stops. The start roots are checked as
        they leave the engine, 34 cycles after the wake for channel 0 and
        one cycle more per channel. Returns the number of transfers checked.
        """
        dut = self.dut
        expected = [] if skip else expected_transfers(record, length, pitch, self.channels, self.slice_index, wake)
        roots = start_roots(record, pitch, self.channels, self.slice_index, wake)
        self.lines = len(record["sine"])
        if self.wide:
            self.load_wide(record)
        else:
            assert self.lines == NUM_LINES
        dut.i_record.value = pack_record(record)
        dut.i_length.value = length
        dut.i_pitch.value = pitch
        dut.i_window_id.value = window_id
        dut.i_wake_sample.value = wake
        dut.i_off_stop.value = 1

        index = 0
        misses = 0
        woken = False
        wake_cycle = None
        started = 0
        all_knots = knot_schedule(record["zone_bound"], record["spacing"], length)
        knots = [k for k in all_knots if k >= first_knot(record, all_knots, wake)]
        knots_written = 0
        self.margin = None
        channel_written = {}
        last_offer = None
        knot_bound = 0
        wake_period = wake + WAKE_PERIOD
        period, slot = (wake_period, 0) if wake_first else (wake_period - 2, 0)
        first_period = period
        end_period = length + DUE_LAG + 4
        watchdog_period = 3 * length + DUE_LAG + 64
        while period < end_period or index < len(expected):
            assert period < watchdog_period, f"watchdog: {index} of {len(expected)} transfers by period {period}"
            if abort_period is not None and period == abort_period:
                break
            if reset_period is not None and period == reset_period:
                break

            self.drive_time(period, slot)
            wake_now = not skip and (period, slot) == (wake_period, 0)
            dut.i_wake.value = int(wake_now)

            valid = int(dut.o_off_valid.value)
            # Words of a window that was abandoned may still be offered in
            # the cycle of the next wake.
            first_cycle = (period, slot) == (first_period, 0)
            if valid and not first_cycle and (skip or not woken or index >= len(expected)):
                raise AssertionError(f"period {period} slot {slot}: transfer offered outside the window's work")

            if int(dut.o_start_valid.value):
                assert woken and started < CHANNELS_PER_SLICE, f"period {period} slot {slot}: start root unexpected"
                channel = int(dut.o_start_channel.value)
                got = (int(dut.o_start_root.value), int(dut.o_start_remainder.value), int(dut.o_start_fine.value))
                assert channel == started, f"start root of channel {channel}, expected {started}"
                assert got == roots[channel], f"start root of channel {channel}: {got}, expected {roots[channel]}"
                assert self.cycle - wake_cycle == START_ROOT_LATENCY + channel, \
                    f"start root of channel {channel} {self.cycle - wake_cycle} cycles after the wake"
                started += 1

            if mode == "deadline" and woken and not self.wide:
                knots_written = self.probe_margin(knots, knots_written, period, slot, wake)
            if readiness and woken:
                knots_written = self.probe_writes(channel_written, knots_written)

            if mode == "deadline" and index < len(expected):
                due_n, due_c = divmod(index, CHANNELS_PER_SLICE)
                due_n += wake
                at_due = (period, slot) == (due_n + DUE_LAG, due_c)
                late = (period, slot) > (due_n + DUE_LAG, due_c)
                take = at_due or late
                if at_due and not valid:
                    misses += 1
            else:
                take = not first_cycle and (rng is None or rng.random() >= stop_rate)
            dut.i_off_stop.value = int(not take)

            if valid and take:
                window, sample, last, channel, deltas = self.read_transfer()
                n, c, want = expected[index]
                where = f"sample {n} channel {c}"
                assert (window, sample, channel) == (window_id, n, c), \
                    f"{where}: got window {window} sample {sample} channel {channel}"
                assert last == int(n == length - 1), f"{where}: last flag {last}"
                assert deltas == want, f"{where}: deltas {deltas}, expected {want}"
                if readiness:
                    knot_bound += self.check_readiness(knots, channel_written, n, c, last_offer)
                    last_offer = self.cycle
                index += 1

            if wake_now:
                woken = True
                wake_cycle = self.cycle
            await self.next_cycle()
            slot += 1
            if slot == CYCLES_PER_PERIOD:
                slot = 0
                period += 1

        dut.i_wake.value = 0
        dut.i_off_stop.value = 1
        completed = abort_period is None and reset_period is None
        if completed:
            assert index == len(expected), f"{index} of {len(expected)} transfers"
            assert started == (0 if skip else CHANNELS_PER_SLICE), f"{started} start roots"
        assert misses == 0, f"{misses} transfers not offered by their deadline"
        if mode == "deadline" and completed and not self.wide:
            assert self.margin is not None and self.margin >= 0, f"margin {self.margin}"
            dut._log.info("deadline margin %d cycles", self.margin)
        if readiness and completed:
            assert knot_bound > 0, "no later sample waited on its high knot, so the readiness latency went unchecked"
            dut._log.info("%d later samples waited on their high knot", knot_bound)
        return index

    def load_wide(self, record):
        """Line mode, lines, source and group clocks of a window on the
        harness with line groups. Groups beyond the window's lines are gated
        off, as the power controller does."""
        dut = self.dut
        dut.i_line_mode.value = MODE_OF_LINES[self.lines]
        dut.i_group_en.value = GROUPS_OF_LINES[self.lines]
        dut.i_diverging.value = int("source" in record)
        source_x, source_z = record.get("source", (0, 0))
        dut.i_source_x.value = source_x & 0xFFFFFFFF
        dut.i_source_z.value = source_z & 0xFFFFFFFF
        for l in range(ALL_LINES):
            dut.i_line_sine[l].value = (record["sine"][l] if l < self.lines else 0) & 0xFFFF

    def probe_margin(self, knots, knots_written, period, slot, wake):
        """Cycles to spare between a knot's channel being written and the
        deadline of the first sample that reads it, after the six cycles
        that the write and the interpolation pipeline take. A knot other
        than the first is first read by the second sample of the interval
        that it ends, or by the wake sample when that lies inside the
        interval. Reads the generator's write strobes, for this
        measurement only."""
        dut = self.dut
        if not int(dut.channel_done.value):
            return knots_written
        channel = (int(dut.root_tag.value) >> 3) & (CHANNELS_PER_SLICE - 1)
        first_reader = max(knots[knots_written - 1] + 1, wake) if knots_written else wake
        due = CYCLES_PER_PERIOD * (first_reader + DUE_LAG) + channel
        spare = due - (CYCLES_PER_PERIOD * period + slot + 6)
        self.margin = spare if self.margin is None else min(self.margin, spare)
        return knots_written + int(dut.knot_done.value)

    def probe_writes(self, channel_written, knots_written):
        """Notes the cycle in which each channel of each knot has its four
        lines written. Reads the generator's write strobes."""
        dut = self.dut
        if not int(dut.channel_done.value):
            return knots_written
        channel = (int(dut.root_tag.value) >> 3) & (CHANNELS_PER_SLICE - 1)
        channel_written[(knots_written, channel)] = self.cycle
        return knots_written + int(dut.knot_done.value)

    def check_readiness(self, knots, channel_written, n, c, last_offer):
        """A later sample of an interval is ready once channel c of its high
        knot is written. The strobe cycle, one cycle to land in the slot and
        five from start to o_off_valid give at most six cycles to the offer,
        unless the transfer before it was offered no earlier than the cycle
        before. Returns 1 when the high knot was the later of the two."""
        k = max(j for j in range(len(knots)) if knots[j] <= n)
        if n == knots[k]:
            return 0
        where = f"sample {n} channel {c}"
        written = channel_written.get((k + 1, c))
        assert written is not None, f"{where}: offered before channel {c} of knot {k + 1} was written"
        queued = self.cycle if last_offer is None else last_offer + 1
        bound = max(written + 6, queued)
        assert self.cycle <= bound, \
            f"{where}: offered {self.cycle - written} cycles after channel {c} of knot {k + 1} was written, " \
            f"{self.cycle - bound} past the 6-cycle readiness bound (knot write 1, start to offer 5)"
        return int(written + 6 >= queued)

    async def idle(self, periods, check_quiet=True):
        """Time base only, with no window. Nothing may be offered."""
        for _ in range(periods * CYCLES_PER_PERIOD):
            self.drive_time(0, self.cycle % CYCLES_PER_PERIOD)
            self.dut.i_off_stop.value = 0
            if check_quiet:
                assert int(self.dut.o_off_valid.value) == 0, "transfer offered with no window"
            await self.next_cycle()
        self.dut.i_off_stop.value = 1


# ============================================================================
# Offset generator tests
# ============================================================================


@cocotb.test()
async def offsets_deadline(dut):
    """Directed records, each sample taken exactly at its deadline."""
    bench = OffsetBench(dut)
    await bench.start()
    window_id = 0
    cases = [("dense_centre", 1024, 16), ("plus_45", 1024, 48), ("empty_zone_1", 512, 32)]
    if bench.channels == 128:
        cases = cases[:1]
    for name, length, pitch in cases:
        await bench.align()
        await bench.window(DIRECTED[name], length, pitch, window_id, mode="deadline")
        await bench.idle(2)
        window_id = (window_id + 1) % 4


@cocotb.test()
async def offsets_directed(dut):
    """Directed records, taken eagerly with random stops. Without stops the
    densest record makes the output wait on the knot being written."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 21)
    window_id = 3
    for name, length, pitch, stop_rate in (("dense_centre", 512, 1000, 0.0), ("minus_45", 2048, 20, 0.3),
                                           ("empty_zone_0", 1024, 4095, 0.3), ("lines_on_axis", 512, 64, 0.3),
                                           ("sparse_far", 2048, 16, 0.3)):
        await bench.align()
        await bench.window(DIRECTED[name], length, pitch, window_id, rng=rng, stop_rate=stop_rate,
                           readiness=stop_rate == 0.0)
        window_id = (window_id + 1) % 4


@cocotb.test()
async def offsets_random(dut):
    """Random valid records, lengths, pitches and wake samples, eager with
    random stops."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 22)
    for index in range(4):
        record = random_record(rng)
        length = 8 * rng.randint(32, 256)
        pitch = rng.choice((16, 17, 24, 32, 100, 4095, rng.randint(16, 4095)))
        wake = rng.choice((0, rng.randrange(length), length - 1))
        await bench.align()
        await bench.window(record, length, pitch, index % 4, rng=rng, stop_rate=rng.choice((0.0, 0.2, 0.6)),
                           wake=wake)


@cocotb.test()
async def offsets_depth(dut):
    """Wake samples over the whole window, at knots, inside intervals of
    every spacing and on the last sample, each taken at its deadline."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 25)
    widest = {"sine_tx": -23170, "sine": (-23825, -23388, -22952, -22515), "zone_bound": (0, 0, 0),
              "spacing": (8, 8, 8, 8)}
    cases = [("sparse_far", 1), ("sparse_far", 700), ("sparse_far", 8192 + 77), ("sparse_far", 16383),
             ("plus_45", 2048 + 15), ("minus_45", 127), ("empty_zone_1", 256 + 9), (None, 1000), (None, 16000)]
    for index, (name, wake) in enumerate(cases):
        record = widest if name is None else DIRECTED[name]
        length = min(16384, wake + rng.choice((1, 64, 300)))
        await bench.align()
        await bench.window(record, length, rng.choice((16, 1000, 4095)), index % 4, mode="deadline", wake=wake)


@cocotb.test()
async def offsets_full_window(dut):
    """A 16,384-sample window with the widest radicands."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 23)
    await bench.align()
    await bench.window(EXTREME, 16384, 4095, 1, rng=rng, stop_rate=0.1)


@cocotb.test()
async def offsets_skip_abort_reset(dut):
    """A skipped window offers nothing. A new wake abandons the current
    window, both while offsets are taken and while the roots of the start
    and the first knots are still in the engine, and so does a reset in
    mid-window. A wake in the first cycle after the reset is served."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 24)
    record = DIRECTED["plus_45"]

    await bench.align()
    await bench.window(record, 512, 32, 0, skip=True)

    # New wake while offsets are being taken
    await bench.align()
    taken = await bench.window(record, 1024, 32, 1, rng=rng, stop_rate=0.2, abort_period=WAKE_PERIOD + 40)
    assert taken > 0
    await bench.window(DIRECTED["dense_centre"], 512, 16, 2, mode="deadline", wake=0, wake_first=True)

    # New wake while the first roots are in the square-root pipeline
    await bench.align()
    taken = await bench.window(record, 1024, 32, 3, rng=rng, stop_rate=0.2, wake=300,
                               abort_period=300 + WAKE_PERIOD + 5)
    assert taken == 0
    await bench.window(DIRECTED["dense_centre"], 512, 1000, 0, rng=rng, stop_rate=0.2, wake=100, wake_first=True)

    # Reset while offsets are being taken
    await bench.align()
    taken = await bench.window(record, 1024, 32, 3, rng=rng, stop_rate=0.2, reset_period=WAKE_PERIOD + 30)
    assert taken > 0
    dut.i_rst_n.value = 0
    cycle = 0
    while cycle < 3 or bench.cycle % CYCLES_PER_PERIOD:
        bench.drive_time(0, bench.cycle % CYCLES_PER_PERIOD)
        dut.i_off_stop.value = 0
        if cycle > 0:
            assert int(dut.o_off_valid.value) == 0, "transfer offered during reset"
            assert int(dut.o_start_valid.value) == 0, "start root during reset"
        await bench.next_cycle()
        cycle += 1
    dut.i_rst_n.value = 1

    # The wake arrives in the first cycle after the reset
    await bench.window(record, 512, 32, 0, rng=rng, stop_rate=0.2, wake=37, wake_first=True)


@cocotb.test()
async def offsets_wide_modes(dut):
    """Windows of every line mode and transmit type back to back on the
    harness with line groups, eager with random stops, from sample 0 and
    woken at depth. A four-line window after them must give the four-line
    offsets with groups 1 to 3 gated off."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 41)
    cases = [(16, False, 512, 0), (8, True, 512, 0), (16, True, 768, 300), (8, False, 512, 77),
             (16, True, 512, 0)]
    for index, (lines, diverging, length, wake) in enumerate(cases):
        record = random_wide_record(rng, lines, diverging)
        await bench.align()
        await bench.window(record, length, rng.choice((16, 256, 4095)), index % 4, rng=rng,
                           stop_rate=rng.choice((0.0, 0.3)), wake=wake)
    await bench.align()
    await bench.window(DIRECTED["plus_45"], 512, 48, 1, rng=rng, stop_rate=0.2)


@cocotb.test()
async def offsets_wide_deadline(dut):
    """Knot spacing 8 in every zone at 16 lines, focused and diverging, and
    8 lines diverging, each sample taken exactly at its deadline, from
    sample 0 and woken at depth."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 42)
    cases = [(16, False, 1024, 0), (16, True, 1024, 0), (8, True, 1024, 0), (16, True, 2048, 1500),
             (16, False, 1024, 700)]
    for index, (lines, diverging, length, wake) in enumerate(cases):
        record = random_wide_record(rng, lines, diverging, dense=True)
        await bench.align()
        await bench.window(record, length, rng.choice((16, 4095)), index % 4, mode="deadline", wake=wake)


@cocotb.test()
async def offsets_wide_abort_reset(dut):
    """A new wake abandons a 16-line diverging window while its first roots
    are in the engines and while offsets are taken, a reset cuts another,
    and the windows after each are served exactly."""
    bench = OffsetBench(dut)
    await bench.start()
    rng = random.Random(simulation.seed() + 43)
    record = random_wide_record(rng, 16, True)

    await bench.align()
    taken = await bench.window(record, 1024, 64, 1, rng=rng, stop_rate=0.2, wake=200,
                               abort_period=200 + WAKE_PERIOD + 5)
    assert taken == 0
    await bench.window(random_wide_record(rng, 8, False), 512, 64, 2, rng=rng, stop_rate=0.2, wake=40,
                       wake_first=True)

    await bench.align()
    taken = await bench.window(record, 1024, 64, 3, rng=rng, stop_rate=0.2, abort_period=WAKE_PERIOD + 60)
    assert taken > 0
    await bench.window(DIRECTED["minus_45"], 512, 20, 0, rng=rng, stop_rate=0.2, wake=0, wake_first=True)

    await bench.align()
    taken = await bench.window(record, 1024, 64, 1, rng=rng, stop_rate=0.2, reset_period=WAKE_PERIOD + 30)
    assert taken > 0
    dut.i_rst_n.value = 0
    for _ in range(3):
        bench.drive_time(0, bench.cycle % CYCLES_PER_PERIOD)
        await bench.next_cycle()
    dut.i_rst_n.value = 1
    await bench.align()
    await bench.window(random_wide_record(rng, 16, True), 512, 4095, 2, rng=rng, stop_rate=0.2)


# ============================================================================
# Reference self-checks
# ============================================================================


def test_reference_transmit_term():
    """The transmit term of the reference is zero at depth 0, never positive
    and at least -128 |V| - 1, and within 1.3 steps of 128 (t_l(n) - n) in
    double precision with the line direction (s, sqrt(1 - s^2)), for records
    that obey rules D1 to D3: two root roundings of half a step and the
    cosine's 2^-23 over |V| below 16,384."""
    rng = random.Random(simulation.seed() + 33)
    for _ in range(40):
        record = random_wide_record(rng, 16, True)
        source_x, source_z = record["source"]
        distance = math.hypot(source_x, source_z) / 32
        for line in range(16):
            assert transmit_term(0, record, line) == 0
            for n in (1, 8, 100, 1000, 8000, 16639):
                s = record["sine"][line] / 32768
                c = math.sqrt(1 - s * s)
                exact = math.sqrt(n * n - 2 * n * (s * source_x + c * source_z) / 32 + distance ** 2) - distance
                term = transmit_term(n, record, line)
                assert -128 * distance - 1 <= term <= 1, (n, line, term)
                assert abs(term - 128 * (exact - n)) <= 1.3, (n, line, term, 128 * (exact - n))


def interpolation_error(function, depths, step, live):
    """Largest |f(n) - linear interpolation| in 1/64 sample over the samples
    of every interval that lie inside the aperture (live), f in samples of
    path, for knots every step samples from depths[0]."""
    worst = 0.0
    for start in depths:
        n = np.arange(start, start + step + 1, dtype=float)
        inside = live(n)
        if not inside.any():
            continue
        values = function(n)
        line = values[0] + (values[-1] - values[0]) * (n - start) / step
        worst = max(worst, 32 * float(np.max(np.abs(values - line)[inside])))
    return worst


def receive_sweep(fnumber, sine_tx, sine_line, spacings):
    """Worst interpolation error of the receive offset 32 (rho_l - rho_tx)
    over element positions 0.5 to 600 u of both signs, at the samples that
    an 8- or 16-line bank issues: inside the aperture and from sample 8 on."""
    worst = 0.0
    for magnitude in np.geomspace(0.5, 600, 48):
        for xi in (magnitude, -magnitude):
            def offset(n, xi=xi):
                return (np.sqrt(n * n + xi * xi - 2 * n * xi * sine_line / 32768) -
                        np.sqrt(n * n + xi * xi - 2 * n * xi * sine_tx / 32768))

            def live(n, xi=xi):
                return (fnumber * abs(xi) * 32 < 256 * n) & (n >= MIN_APERTURE_DEPTH)

            for start, stop, step in spacings:
                worst = max(worst, interpolation_error(offset, range(start, stop, step), step, live))
    return worst


# Zones of the sweep: each spacing from its V8 minimum to the next
V8_ZONES = [(0, 128, 8), (128, 512, 16), (512, 2048, 32)]
MIN_APERTURE_DEPTH = 8


def test_delay_budget():
    """Rule D4 keeps the receive-offset interpolation of 8- and 16-line
    records within 0.625/64 sample (focused) and 0.1875/64 (diverging), and
    rule D5 keeps the transmit term's within 0.125/64, over a sweep of the
    exact geometry. The bound of D4 is 5000 Dtx / (32768 F^2)."""
    global np
    import numpy as np
    worst_ratio = 0.0
    for fnumber in (8, 10, 12, 16, 20, 24, 32, 48, 64, 96, 128, 255):
        for budget, numerator, denominator in ((0.625, 512, 125), (0.1875, 768, 625)):
            limit = min(46340, numerator * fnumber * fnumber // denominator)
            for sine_tx in (-23170, -11585, 0, 11585, 23170):
                for sign in (1, -1):
                    sine_line = max(-23170, min(23170, sine_tx + sign * limit))
                    if sine_line == sine_tx:
                        continue
                    error = receive_sweep(fnumber, sine_tx, sine_line, V8_ZONES)
                    bound = 5000 * abs(sine_line - sine_tx) / (32768 * fnumber * fnumber)
                    assert error <= bound and bound <= budget + 1e-9, (fnumber, sine_tx, sine_line, error, bound)
                    worst_ratio = max(worst_ratio, error / bound)
    assert worst_ratio <= 0.8, f"the D4 bound is used to {worst_ratio:.2f} of its value"

    # Transmit term: |V| at VZONE with the zone from depth 0, and at VMIN
    # with a zone from DZMIN, over source and line angles within 45 degrees
    for distance, spacings in ((2048, [(0, 256, 8)]), (8192, [(0, 512, 16)]), (16000, [(0, 512, 16)]),
                               (2048, [(4096, 4608, 16)])):
        worst = 0.0
        for source_angle in np.linspace(-0.785, 0.785, 9):
            for line_angle in np.linspace(-0.785, 0.785, 9):
                source_x = distance * math.sin(source_angle)
                source_z = -distance * math.cos(source_angle)
                s, c = math.sin(line_angle), math.cos(line_angle)
                assert s * source_x + c * source_z <= 1e-9

                def term(n):
                    return np.sqrt(n * n - 2 * n * (s * source_x + c * source_z) + distance ** 2) - distance - n

                for start, stop, step in spacings:
                    worst = max(worst, interpolation_error(term, range(start, stop, step), step,
                                                           lambda n: n >= 0))
        assert worst <= 0.125, (distance, spacings, worst)


# Four-line sweep: coarsest V8 knots, and the extremes of each axis
FOUR_LINE_ZONES = ((128, 512, 2048), (3, 4, 5, 6))
FOUR_LINE_PITCHES = (16, 24, 32, 48, 64, 120, 256, 400)
FOUR_LINE_FNUMBERS = (8, 9, 10, 12, 16, 24, 32, 64, 128)
FOUR_LINE_TRANSMITS = (-23170, -21000, -11585, 0, 11585, 21000, 23170)
DEEP_PITCHES = (16, 48, 256, 400)
DEEP_FNUMBERS = (8, 9, 16, 64, 128)
DEEP_TRANSMITS = (-23170, 0, 23170)
LINE_SIDES = (1, -1, 0)
INTERPOLATION_BOUND = 0.625
DELAY_BOUND = 2.0


def four_line_errors(record, bank, floor=None):
    """Worst pure interpolation error of 32 (rho_l - rho_tx) between the
    record's knots and worst applied delay error, both in 1/64 sample, over
    the channel-lines that the model issues. ``floor`` replaces the aperture
    depth floor of the model. Returns the two figures and where the pure one
    lies as (line, X, n)."""
    import numpy as np
    from unittest import mock
    from model import arithmetic

    n = np.arange(bank.window)
    if floor is None:
        weight = arithmetic.weights(record, bank, n)
    else:
        with mock.patch.object(arithmetic, "aperture_floor", lambda _bank: floor):
            weight = arithmetic.weights(record, bank, n)
    issued = weight != 0
    rows = issued.any(axis=1)
    if not rows.any():
        return 0.0, 0.0, None
    x = bank.positions()[rows]
    issued = issued[rows]
    xi = (x / 32)[:, None]
    knot, shift = arithmetic.knot_grid(record, n)
    step = 1 << shift
    delays = arithmetic.line_delays(record, x, n)

    def rho(depth, sine):
        depth = depth[None, :].astype(float)
        return np.sqrt(depth * depth + xi * xi - 2 * depth * xi * (sine / 32768))

    def offset(depth, sine):
        return 32 * (rho(depth, sine) - rho(depth, record.sine_tx))

    pure = total = 0.0
    where = None
    for line in range(NUM_LINES):
        sine = record.sine[line]

        # Exact offset against its chord between knots
        low, high = offset(knot, sine), offset(knot + step, sine)
        chord = low + (high - low) * ((n - knot) / step)[None, :]
        error = np.where(issued, np.abs(offset(n, sine) - chord), 0.0)
        if error.max() > pure:
            pure = float(error.max())
            channel, depth = np.unravel_index(error.argmax(), error.shape)
            where = (line, int(x[channel]), int(depth))

        # Fixed-point delay against the exact (n + rho_l) / 2
        applied = np.abs(delays[:, line, :] - 32 * n[None, :] - 32 * rho(n, sine))
        total = max(total, float(np.where(issued, applied, 0.0).max()))
    return pure, total, where


def four_line_sweep(window, pitches, fnumbers, transmits):
    """Figures of every accepted record at the widest line span of V10 and
    V21, on each side of the transmit sine and centred on it."""
    from model.config import Bank
    from model.records import line_limit_record, make_record, validate

    results = []
    for channels in (64, 128):
        for pitch in pitches:
            bank = Bank(channels=channels, window_len=window, pitch=pitch)
            for fnumber in fnumbers:
                for sine_tx in transmits:
                    for side in LINE_SIDES:
                        record = line_limit_record(bank, sine_tx, fnumber, side, shape=1,
                                                   zone_bound=FOUR_LINE_ZONES[0], spacing=FOUR_LINE_ZONES[1])
                        if record is None:
                            # Only the delay range may reject the lines on the transmit axis
                            on_axis = make_record(sine_tx=sine_tx, fnumber=fnumber, shape=1)
                            assert validate(on_axis, bank, 0) == ["V9"], (channels, pitch, fnumber, sine_tx)
                            results.append(None)
                            continue
                        assert validate(record, bank, 0) == []
                        pure, total, where = four_line_errors(record, bank)
                        results.append((pure, total, channels, pitch, window, fnumber, sine_tx, record.sine, where))
    return results


def describe(result):
    pure, total, channels, pitch, window, fnumber, sine_tx, sines, where = result
    return (f"pure {pure:.3f}/64, total {total:.3f}/64 at {channels} channels, PITCH {pitch}, "
            f"WINDOW_LEN {window}, fnumber {fnumber}, sine_tx {sine_tx}, sines {sines}, (line, X, n) {where}")


def test_four_line_delay_budget():
    """Over the sweep of the error budget, the line offset of every accepted
    four-line record stays within 0.625/64 sample of its chord between knots
    and every applied delay within 2/64 sample of the exact geometry, on the
    channel-lines that the model issues."""
    results = four_line_sweep(512, FOUR_LINE_PITCHES, FOUR_LINE_FNUMBERS, FOUR_LINE_TRANSMITS)
    results += four_line_sweep(2048, DEEP_PITCHES, DEEP_FNUMBERS, DEEP_TRANSMITS)
    rejected = results.count(None)
    results = [result for result in results if result is not None]
    worst_pure = max(results, key=lambda result: result[0])
    worst_total = max(results, key=lambda result: result[1])
    print(f"{len(results)} records, {rejected} rejected by V9 on the transmit axis")
    print("worst interpolation:", describe(worst_pure))
    print("worst applied delay:", describe(worst_total))

    over = [describe(result) for result in results
            if result[0] > INTERPOLATION_BOUND or result[1] > DELAY_BOUND]
    assert not over, over
    assert worst_pure[0] < 0.5, describe(worst_pure)


# Records that break the budget without the floor or without V21:
# (channels, PITCH, fnumber, sine_tx, floor, rules left out)
FOUR_LINE_WITHOUT = {
    "floor_0": (64, 16, 16, 23170, 0, ()),
    "floor_of_wide_banks": (64, 16, 9, 23170, 8, ()),
    "v21_off_small": (64, 16, 9, 23170, None, ("V21",)),
    "v21_off_large": (128, 16, 8, 23170, None, ("V21",)),
}


@pytest.mark.parametrize("case", FOUR_LINE_WITHOUT.keys())
def test_four_line_budget_needs_floor_and_v21(case):
    """The sweep's figures hold only with the depth floor of 32 and rule V21:
    at a lower floor, or at the span that V10 alone accepts, an extreme
    record of the sweep breaks the interpolation line."""
    from model.config import Bank
    from model.records import line_limit_record, validate

    channels, pitch, fnumber, sine_tx, floor, ignored = FOUR_LINE_WITHOUT[case]
    bank = Bank(channels=channels, window_len=512, pitch=pitch)
    record = line_limit_record(bank, sine_tx, fnumber, 1, shape=1, rules=ignored,
                               zone_bound=FOUR_LINE_ZONES[0], spacing=FOUR_LINE_ZONES[1])
    assert validate(record, bank, 0) == list(ignored)
    pure, total, where = four_line_errors(record, bank)
    if floor is not None:
        assert pure <= INTERPOLATION_BOUND and total <= DELAY_BOUND
        pure, total, where = four_line_errors(record, bank, floor)
    print(f"{case}: sines {record.sine}, pure {pure:.3f}/64, total {total:.3f}/64 at (line, X, n) {where}")
    assert pure > INTERPOLATION_BOUND


def test_reference_knots():
    """Knots land on every zone start inside the window, for valid tables."""
    rng = random.Random(simulation.seed() + 31)
    records = list(DIRECTED.values()) + [EXTREME] + [random_record(rng) for _ in range(50)]
    for record in records:
        knots = knot_schedule(record["zone_bound"], record["spacing"], 16384)
        for bound in record["zone_bound"]:
            if bound < 16384:
                assert bound in knots, (record, bound)


def test_reference_matches_model():
    """The reference above agrees with the fixed-point model's line offsets."""
    import numpy as np
    from model import arithmetic
    from model.records import Record

    rng = random.Random(simulation.seed() + 32)
    cases = [(DIRECTED["plus_45"], 1024, 48, 64, 7), (EXTREME, 2048, 4095, 128, 0),
             (random_record(rng), 512, 100, 128, 9)]
    for record, length, pitch, channels, slice_index in cases:
        xs = positions(channels, slice_index, pitch)
        ours = line_offsets(record, length, xs)
        model_record = Record(sine_tx=record["sine_tx"], sine=record["sine"],
                              zone_bound=record["zone_bound"], spacing=record["spacing"])
        theirs = arithmetic.line_offsets(model_record, xs, np.arange(length))
        for n in range(length):
            for c in range(CHANNELS_PER_SLICE):
                for l in range(NUM_LINES):
                    assert ours[n][c][l] == int(theirs[c, l, n]), (n, c, l)


# ============================================================================
# Runner
# ============================================================================

SOURCES = [
    simulation.RTL / "gmb_pkg.sv",
    simulation.RTL / "offsets" / "gmb_sqrt_engine.sv",
    simulation.RTL / "common" / "gmb_clock_gate.sv",
    simulation.RTL / "offsets" / "gmb_knot_schedule.sv",
    simulation.RTL / "offsets" / "gmb_radicand.sv",
    simulation.RTL / "offsets" / "gmb_source_radicand.sv",
    simulation.RTL / "offsets" / "gmb_offset_interp.sv",
    simulation.RTL / "offsets" / "gmb_offset_gen.sv",
]

SQRT_BUILDS = {"radicand50": 50}
OFFSET_BUILDS = {"n64_s7": (64, 7), "n128_s0": (128, 0)}
WIDE_BUILDS = {"w64_s7": (64, 7), "w128_s0": (128, 0)}


@pytest.fixture(scope="module", params=sorted(SQRT_BUILDS))
def sqrt_build(request):
    width = SQRT_BUILDS[request.param]
    runner = simulation.build(
        SQRT_TOPLEVEL,
        SOURCES[:2],
        name=f"sqrt_engine_{request.param}",
        parameters={"RADICAND_WIDTH": width, "TAG_WIDTH": SQRT_TAG_WIDTH},
    )
    return runner, width


OFFSET_RUNNERS = {}


def offset_runner(build):
    if build in WIDE_BUILDS:
        if build not in OFFSET_RUNNERS:
            channels, slice_index = WIDE_BUILDS[build]
            OFFSET_RUNNERS[build] = simulation.build(
                WIDE_TOPLEVEL,
                SOURCES + [simulation.DV / "unit" / "tb_offset_gen.sv"],
                name=f"offset_gen_{build}",
                parameters={"NUM_CHANNELS": channels, "SLICE_INDEX": slice_index},
            )
        return OFFSET_RUNNERS[build]
    if build not in OFFSET_RUNNERS:
        channels, slice_index = OFFSET_BUILDS[build]
        OFFSET_RUNNERS[build] = simulation.build(
            OFFSET_TOPLEVEL,
            SOURCES,
            name=f"offset_gen_{build}",
            parameters={"NUM_CHANNELS": channels, "SLICE_INDEX": slice_index},
        )
    return OFFSET_RUNNERS[build]


@pytest.mark.parametrize("testcase", ["sqrt_edges", "sqrt_random", "sqrt_reset"])
def test_sqrt_engine(sqrt_build, testcase):
    runner, width = sqrt_build
    simulation.run(runner, SQRT_TOPLEVEL, "test_offsets", testcase=testcase,
                   extra_env={"OFFSETS_RADICAND_WIDTH": str(width)})


# The full window runs on the large build, whose outer slice has the widest
# radicands. The large build takes one deadline window to keep the run short.
OFFSET_CASES = [
    ("n64_s7", "offsets_deadline"),
    ("n64_s7", "offsets_directed"),
    ("n64_s7", "offsets_random"),
    ("n64_s7", "offsets_depth"),
    ("n64_s7", "offsets_skip_abort_reset"),
    ("n128_s0", "offsets_deadline"),
    ("n128_s0", "offsets_full_window"),
    ("w64_s7", "offsets_wide_modes"),
    ("w64_s7", "offsets_wide_deadline"),
    ("w64_s7", "offsets_wide_abort_reset"),
    ("w128_s0", "offsets_wide_deadline"),
]


@pytest.mark.parametrize("build,testcase", OFFSET_CASES)
def test_offset_gen(build, testcase):
    channels, slice_index = {**OFFSET_BUILDS, **WIDE_BUILDS}[build]
    toplevel = WIDE_TOPLEVEL if build in WIDE_BUILDS else OFFSET_TOPLEVEL
    simulation.run(offset_runner(build), toplevel, "test_offsets", testcase=testcase,
                   extra_env={"OFFSETS_CHANNELS": str(channels), "OFFSETS_SLICE": str(slice_index)})
