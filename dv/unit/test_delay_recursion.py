# ============================================================================
# test_delay_recursion.py  Line delays and aperture weights of every slice
# ============================================================================

import contextlib
import math
import os
import random

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import simulation

TOPLEVEL = "tb_delay_gen"
ALL_BUILD_NAME = "delay_gen_all_slices"
OUTER_BUILD_NAME = "delay_gen_outer_slices"

CHANNELS_PER_SLICE = 8
NUM_LINES = 4
CYCLES_PER_PERIOD = 9
BUILDS = ((128, 16), (64, 8))
ALL_INSTANCES = [(channels, slice_index) for channels, slices in BUILDS for slice_index in range(slices)]
OUTER_INSTANCES = [(128, 0), (128, 15)]
INSTANCES = OUTER_INSTANCES if os.environ.get("DELAY_SLICES") == "outer" else ALL_INSTANCES
RESULT_BYTES = 16 * len(INSTANCES)

READ_LAG = 272
DELAY_LAG = READ_LAG - 2
OFFSET_LAG = READ_LAG - 4
RECORD_DEADLINE = 240
WAKE_PERIOD = RECORD_DEADLINE + 2
MAX_WINDOW = 16384
CLOCK_NS = 10
SINE_45 = 23170
SINE_30 = 16384
LINE_SPREAD = 655
IDLE_PERIOD = 0xFFFF
FOUR_LINE_APERTURE_DEPTH = 32

DELAY_BITS = 22
DELAY_MASK = (1 << DELAY_BITS) - 1

# Harness status word
STATUS_MISMATCH = 21
STATUS_OFFSET_VALID = 22
STATUS_VALID = 47
STATUS_OUTPUT_SEEN = 48
STATUS_OFFSET_SEEN = 49
STATUS_EARLY_OUTPUT = 50
STATUS_MISMATCH_SEEN = 51
STATUS_TIME = 52

# Zone start minimum per spacing (record validation rule V8)
ZONE_MINIMUM = {3: 0, 4: 128, 5: 512, 6: 2048, 7: 8192, 8: 16384}

# ============================================================================
# Reference, written from the specification
# ============================================================================


def element_position(channels, channel, pitch):
    """X_g = (2 g - N + 1) PITCH, 32 times the element position."""
    return (2 * channel - channels + 1) * pitch


def radicand(n, position, sine):
    """Scaled radicand Y(n) in Python integers."""
    return (n * n << 19) + (position * position << 9) - n * position * sine


def transmit_root(n, position, sine):
    """q = round(32 rho): 128 (2q - 1)^2 <= Y < 128 (2q + 1)^2."""
    value = radicand(n, position, sine)
    return (math.isqrt(value >> 7) + 1) >> 1


def fine_root(n, position, sine):
    """r = round(128 rho): 8 (2r - 1)^2 <= Y < 8 (2r + 1)^2."""
    value = radicand(n, position, sine)
    root = (math.isqrt(value >> 3) + 1) >> 1
    assert 8 * (2 * root - 1) ** 2 <= value < 8 * (2 * root + 1) ** 2
    return root


def valid_zones(zone_bound, spacing, minimum=True):
    """Rules V5 to V8 of the record validation, or V5 to V7 alone."""
    if any(not 3 <= s <= 8 for s in spacing):
        return False
    if not 0 <= zone_bound[0] <= zone_bound[1] <= zone_bound[2] <= 16384:
        return False
    for j in range(3):
        if zone_bound[j] % (1 << max(spacing[j], spacing[j + 1])):
            return False
    starts = [0] + list(zone_bound)
    return not minimum or all(starts[j] >= ZONE_MINIMUM[spacing[j]] for j in range(4))


def knot_schedule(zone_bound, spacing, length):
    """Knots from 0 until the first one past sample length - 1."""
    starts = [0] + list(zone_bound)
    knots = [0]
    while knots[-1] <= length - 1:
        knot = knots[-1]
        zone = max(j for j in range(4) if starts[j] <= knot)
        knots.append(knot + (1 << spacing[zone]))
    return knots


def window_value(shape, index):
    x = (index + 0.5) / 128
    if shape == 0:
        return 32767
    if shape == 1:
        return math.floor(32767 * (1 + math.cos(math.pi * x)) / 2 + 0.5)
    if shape == 2:
        return math.floor(32767 * (0.54 + 0.46 * math.cos(math.pi * x)) + 0.5)
    if x < 0.5:
        return 32767
    return math.floor(32767 * (1 + math.cos(2 * math.pi * (x - 0.5))) / 2 + 0.5)


WINDOW = np.array([[window_value(shape, index) for index in range(128)] for shape in range(4)], dtype=np.int64)


def aperture_weight(n, position, fnumber, shape, dead):
    """Weight for an array of samples, zero outside the aperture and below
    the four-line depth floor."""
    aperture = fnumber * abs(position)
    inside = (aperture < 256 * n) & (n >= FOUR_LINE_APERTURE_DEPTH) & (not dead)
    index = np.where(inside, aperture // np.maximum(2 * n, 1), 0)
    return np.where(inside, WINDOW[shape][np.minimum(index, 127)], 0)


class Record:
    """The record fields that the delay generator reads."""

    def __init__(self, sine_tx, line_delta=(0, 0, 0, 0), zone_bound=(0, 0, 0), spacing=(3, 3, 3, 3),
                 fnumber=16, shape=0, minimum=True):
        self.sine_tx = sine_tx
        self.sine = tuple(max(-32768, min(32767, sine_tx + delta)) for delta in line_delta)
        self.zone_bound = tuple(zone_bound)
        self.spacing = tuple(spacing)
        self.fnumber = fnumber
        self.shape = shape
        assert valid_zones(self.zone_bound, self.spacing, minimum), (zone_bound, spacing)


def line_delays(record, length, position, first=0, roots=None):
    """D_l(n) for l = 0..3 and n = first..length - 1, shape (lines, samples).
    The transmit roots q(n) are given for n = 0..length - 1 by roots, or
    else taken from the closed form."""
    n = np.arange(first, length, dtype=np.int64)
    if roots is None:
        q = np.array([transmit_root(sample, position, record.sine_tx) for sample in range(first, length)],
                     dtype=np.int64)
    else:
        q = np.asarray(roots[first:length], dtype=np.int64)

    knots = knot_schedule(record.zone_bound, record.spacing, length)
    tx_roots = [fine_root(knot, position, record.sine_tx) for knot in knots]
    low_index = np.searchsorted(np.array(knots), n, side="right") - 1
    low_knot = np.array(knots, dtype=np.int64)[low_index]
    step = np.array(knots, dtype=np.int64)[low_index + 1] - low_knot
    shift = np.log2(step).astype(np.int64)
    assert np.all(np.int64(1) << shift == step)

    delays = np.empty((NUM_LINES, len(n)), dtype=np.int64)
    for line in range(NUM_LINES):
        knot_offset = np.array(
            [fine_root(knot, position, record.sine[line]) - tx for knot, tx in zip(knots, tx_roots)], dtype=np.int64
        )
        low = knot_offset[low_index]
        high = knot_offset[low_index + 1]
        offset = low + (((high - low) * (n - low_knot) + (step >> 1)) >> shift)
        delays[line] = 32 * n + q + ((offset + 2) >> 2)
    return delays


class Window:
    """Parameters of one window and its expected results, as two 64-bit
    lanes per instance holding {weight, D3, D2, D1, D0}, indexed by sample
    from the wake sample on, channel and lane. roots, when given, maps a
    position to its transmit roots from sample 0."""

    def __init__(self, length, record, pitch, dead=None, window_id=0, wake=0, roots=None):
        self.length = length
        self.record = record
        self.pitch = pitch
        self.window_id = window_id
        self.wake = wake
        self.dead = dead or {128: 0, 64: 0}
        assert 0 <= wake < length <= MAX_WINDOW

        n = np.arange(wake, length, dtype=np.int64)
        cache = {}
        self.lanes = np.zeros((length - wake, CHANNELS_PER_SLICE, 2 * len(INSTANCES)), dtype=np.uint64)
        for unit, (channels, slice_index) in enumerate(INSTANCES):
            for c in range(CHANNELS_PER_SLICE):
                channel = CHANNELS_PER_SLICE * slice_index + c
                position = element_position(channels, channel, pitch)
                if position not in cache:
                    cache[position] = line_delays(record, length, position, wake,
                                                  None if roots is None else roots[position])
                delays = cache[position]
                assert np.all(delays >= 0) and np.all(delays <= DELAY_MASK)
                dead_bit = bool((self.dead[channels] >> channel) & 1)
                weight = aperture_weight(n, position, record.fnumber, record.shape, dead_bit)
                low = delays[0] | (delays[1] << 22) | ((delays[2] & 0xFFFFF) << 44)
                high = (delays[2] >> 20) | (delays[3] << 2) | (weight << 24)
                self.lanes[:, c, 2 * unit] = low.astype(np.uint64)
                self.lanes[:, c, 2 * unit + 1] = high.astype(np.uint64)
        flat = self.lanes.astype("<u8").reshape((length - wake) * CHANNELS_PER_SLICE, -1)
        self.expected = [int.from_bytes(row.tobytes(), "little") for row in flat]

    def expect(self, sample, channel):
        return self.expected[(sample - self.wake) * CHANNELS_PER_SLICE + channel]

    def describe(self, value, sample, channel):
        """First differing instance, as text."""
        got = np.frombuffer(value.to_bytes(RESULT_BYTES, "little"), dtype="<u8")
        want = self.lanes[sample - self.wake, channel]
        for unit, (channels, slice_index) in enumerate(INSTANCES):
            pair_got = int(got[2 * unit]) | int(got[2 * unit + 1]) << 64
            pair_want = int(want[2 * unit]) | int(want[2 * unit + 1]) << 64
            if pair_got != pair_want:
                return (
                    f"N={channels} slice {slice_index} sample {sample} channel {channel}:"
                    f" got {unpack(pair_got)}, expected {unpack(pair_want)} as (D0..D3, weight)"
                )
        return "no difference"


def unpack(pair):
    delays = [(pair >> (DELAY_BITS * line)) & DELAY_MASK for line in range(NUM_LINES)]
    return tuple(delays) + (pair >> (DELAY_BITS * NUM_LINES),)


def random_zones(rng):
    """A zone table obeying V5 to V8."""
    while True:
        spacing = [3] + [rng.randint(3, 8) for _ in range(3)]
        bounds = []
        previous = 0
        for j in range(3):
            unit = 1 << max(spacing[j], spacing[j + 1])
            low = max(previous, ZONE_MINIMUM[spacing[j + 1]])
            low = -(-low // unit) * unit
            high = min(16384, low + rng.choice((0, 256, 1024, 4096)))
            bounds.append(rng.randrange(low, high + 1, unit) if high >= low else low)
            previous = bounds[-1]
        if valid_zones(bounds, spacing):
            return tuple(bounds), tuple(spacing)


def random_deltas(rng):
    return tuple(rng.randint(-LINE_SPREAD, LINE_SPREAD) for _ in range(NUM_LINES))


# ============================================================================
# Helpers
# ============================================================================


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.open.value = 0
    dut.first_period.value = 0
    dut.wake_sample.value = 0
    dut.window_id.value = 0
    dut.skip.value = 0
    dut.stop.value = 0
    dut.sine_tx.value = 0
    dut.sine_line.value = 0
    dut.zone_bound.value = 0
    dut.spacing_log2.value = 0x3333
    dut.fnumber.value = 16
    dut.shape.value = 0
    dut.length.value = 256
    dut.pitch.value = 16
    dut.dead_large.value = 0
    dut.dead_small.value = 0
    await reset(dut)


def program(dut, window, skip=False):
    record = window.record
    dut.window_id.value = window.window_id
    dut.wake_sample.value = window.wake
    dut.skip.value = int(skip)
    dut.sine_tx.value = record.sine_tx & 0xFFFF
    dut.sine_line.value = sum((sine & 0xFFFF) << (16 * line) for line, sine in enumerate(record.sine))
    dut.zone_bound.value = sum(bound << (15 * j) for j, bound in enumerate(record.zone_bound))
    dut.spacing_log2.value = sum(spacing << (4 * j) for j, spacing in enumerate(record.spacing))
    dut.fnumber.value = record.fnumber
    dut.shape.value = record.shape
    dut.length.value = window.length
    dut.pitch.value = window.pitch
    dut.dead_large.value = window.dead[128]
    dut.dead_small.value = window.dead[64]


class Checker:
    """Consumes and checks the outputs of one window, cycle by cycle.

    It also measures, on instance 0, the cycles to spare of the two inputs
    of the join. A knot channel is ready six cycles after its write and is
    first read by the second sample of the interval that it ends, which is
    due from the offset generator by slot c of period n + 268. The first
    knot is read first by the wake sample, and so is the second when the
    wake sample is not a knot. A result of the recursion can be offered two
    cycles after its push and is due at the output by slot c of period
    n + 270. Finally it keeps, for the wake sample, the cycles between the
    first offer of each channel and its deadline.
    """

    def __init__(self, dut, window, stop_mode="never", rng=None):
        self.dut = dut
        self.window = window
        self.stop_mode = stop_mode
        self.rng = rng or random.Random(0)
        self.sample = window.wake
        self.channel = 0
        self.started = False
        self.checked = 0
        self.stopped = 0
        record = window.record
        knots = knot_schedule(record.zone_bound, record.spacing, window.length)
        first = max(k for k in knots if k <= window.wake)
        self.knots = [k for k in knots if k >= first]
        self.first_offer = {}
        self.knots_written = 0
        self.pushed = 0
        self.offset_margin = None
        self.delay_margin = None
        self.stop = bool(int(dut.stop.value))

    @property
    def done(self):
        return self.sample >= self.window.length

    def due(self, period, slot):
        """True once the head item has reached its deadline slot."""
        if period == IDLE_PERIOD:
            return False
        return (period, slot) >= (self.sample + DELAY_LAG, self.channel)

    def set_stop(self, stop):
        """Writes stop only when it changes, since every write of an input
        makes the simulator evaluate the logic behind all inputs."""
        if stop != self.stop:
            self.dut.stop.value = int(stop)
            self.stop = stop

    def measure(self, status, period, slot):
        if period == IDLE_PERIOD:
            return
        now = CYCLES_PER_PERIOD * period + slot
        if (status >> 41) & 1 and self.knots_written < len(self.knots):
            channel = (status >> 43) & 7
            reader = max(self.knots[self.knots_written - 1] + 1, self.window.wake) if self.knots_written \
                else self.window.wake
            spare = CYCLES_PER_PERIOD * (reader + OFFSET_LAG) + channel - (now + 6)
            self.offset_margin = spare if self.offset_margin is None else min(self.offset_margin, spare)
            self.knots_written += (status >> 42) & 1
        if (status >> 46) & 1:
            sample, channel = divmod(self.pushed, CHANNELS_PER_SLICE)
            sample += self.window.wake
            spare = CYCLES_PER_PERIOD * (sample + DELAY_LAG) + channel - (now + 2)
            self.delay_margin = spare if self.delay_margin is None else min(self.delay_margin, spare)
            self.pushed += 1

    async def cycle(self):
        """Check one cycle at its falling edge and set stop for it."""
        dut = self.dut
        await FallingEdge(dut.clk)
        status = int(dut.status.value)
        valid = (status >> STATUS_VALID) & 1
        period, slot = status_time(status)
        assert not (status >> STATUS_MISMATCH) & 1, "instances disagree on valid, tag, channel or offset head"
        assert not (status >> STATUS_MISMATCH_SEEN) & 1, "instances disagreed earlier in the window"
        assert not (status >> STATUS_EARLY_OUTPUT) & 1, "output before the wake"
        self.measure(status, period, slot)

        if self.done:
            assert valid == 0, f"output after the last sample of the window: {valid:#x}"
            self.set_stop(False)
            return

        if valid == 0:
            assert not self.due(period, slot), (
                f"sample {self.sample} channel {self.channel} missed slot {self.channel}"
                f" of period {self.sample + DELAY_LAG}"
            )
            self.set_stop(False)
            return

        if not self.started:
            assert period > self.window.wake + WAKE_PERIOD, f"first output in period {period}, before the wake"
            self.started = True
        if self.sample == self.window.wake and self.channel not in self.first_offer:
            due = CYCLES_PER_PERIOD * (self.sample + DELAY_LAG) + self.channel
            self.first_offer[self.channel] = due - (CYCLES_PER_PERIOD * period + slot)

        if self.stop_mode == "random":
            stop = self.rng.random() < 0.4
        elif self.stop_mode == "latest":
            stop = not self.due(period, slot)
        else:
            stop = False
        self.set_stop(stop)
        if stop:
            self.stopped += 1
            return

        tag_window = (status >> 16) & 3
        tag_sample = (status >> 1) & 0x7FFF
        tag_last = status & 1
        channel = (status >> 18) & 7
        assert tag_window == self.window.window_id, f"tag window {tag_window}"
        assert tag_sample == self.sample, f"tag sample {tag_sample}, expected {self.sample}"
        assert tag_last == int(self.sample == self.window.length - 1), f"last flag at sample {self.sample}"
        assert channel == self.channel, f"channel {channel} at sample {self.sample}, expected {self.channel}"
        got = int(dut.result.value)
        if got != self.window.expect(self.sample, self.channel):
            raise AssertionError(self.window.describe(got, self.sample, self.channel))
        self.checked += 1
        self.channel += 1
        if self.channel == CHANNELS_PER_SLICE:
            self.channel = 0
            self.sample += 1


def status_time(status):
    """{period, slot} from the harness status word."""
    value = (status >> STATUS_TIME) & 0xFFFFF
    return value >> 4, value & 0xF


def read_time(dut):
    return status_time(int(dut.status.value))


async def skip_cycles(dut, cycles):
    """Let the simulator run on without a callback per cycle. The harness
    keeps sticky flags of any output, offset, early output or instance
    mismatch, which the checks read afterwards."""
    await Timer(cycles * CLOCK_NS, unit="ns")


async def open_window(dut, first_period=0):
    """Request a window and return after the tick that starts it."""
    dut.first_period.value = first_period
    await FallingEdge(dut.clk)
    dut.open.value = 1
    await FallingEdge(dut.clk)
    dut.open.value = 0
    while read_time(dut)[0] != first_period:
        await FallingEdge(dut.clk)


async def run_window(dut, window, stop_mode="never", rng=None, tail_periods=4):
    """Open a window, check every output and wait a few idle periods. The
    periods before the wake are run without per-cycle checks, because
    nothing can be offered before it. A deep wake opens the window at a
    later period index, so that the idle periods are not simulated."""
    program(dut, window)
    wake_period = window.wake + WAKE_PERIOD
    first_period = 0 if window.wake < 256 else wake_period - 16
    await open_window(dut, first_period)
    await skip_cycles(dut, (wake_period - first_period - 1) * CYCLES_PER_PERIOD)
    status = int(dut.status.value)
    assert status_time(status)[0] == wake_period - 1, f"skipped to period {status_time(status)[0]}"
    assert not (status >> STATUS_OUTPUT_SEEN) & 1, "output before the wake"
    assert not (status >> STATUS_OFFSET_SEEN) & 1, "offset before the wake"
    assert not (status >> STATUS_MISMATCH_SEEN) & 1, "instances disagree before the wake"
    checker = Checker(dut, window, stop_mode, rng)
    while not checker.done:
        await checker.cycle()
    for _ in range(tail_periods * CYCLES_PER_PERIOD):
        await checker.cycle()
    samples = window.length - window.wake
    assert checker.checked == samples * CHANNELS_PER_SLICE
    assert checker.knots_written == len(checker.knots), f"{checker.knots_written} of {len(checker.knots)} knots"
    assert checker.pushed == samples * CHANNELS_PER_SLICE, f"{checker.pushed} results pushed"
    if stop_mode != "random":
        assert checker.offset_margin >= 0, f"a knot is ready {-checker.offset_margin} cycles late"
        assert checker.delay_margin >= 0, f"a recursion result is ready {-checker.delay_margin} cycles late"
    assert sorted(checker.first_offer) == list(range(CHANNELS_PER_SLICE))
    return checker


def random_dead(rng, fraction):
    return {
        channels: sum(1 << g for g in range(channels) if rng.random() < fraction) for channels in (128, 64)
    }


# Directed zone tables obeying V5 to V8
DENSE = ((0, 0, 0), (3, 3, 3, 3))
NEAR_FAR = ((512, 2048, 8192), (3, 5, 6, 7))
EMPTY_ZONE = ((256, 256, 2048), (3, 4, 4, 6))
SPARSE_FAR = ((512, 8192, 16384), (3, 5, 7, 8))
STEPPED = ((128, 512, 2048), (3, 4, 5, 6))

# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def all_slices_steering(dut):
    """Every slice position of both builds at 0 and +-45 degrees, with line
    sines within 0.02 of the transmit sine. F 16 with pitch 64 puts the
    aperture edge on whole samples, pitch 4095 gives the widest radicands
    and pitch 16 puts every channel inside the aperture."""
    await start(dut)
    rng = random.Random(simulation.seed() + 3)
    cases = [
        (0, (-LINE_SPREAD, -218, 218, LINE_SPREAD), STEPPED, 64, 16, 0, None),
        (SINE_45, (-LINE_SPREAD, -200, 300, LINE_SPREAD), DENSE, 4095, 8, 1, None),
        (-SINE_45, random_deltas(rng), STEPPED, 16, 8, 2, random_dead(rng, 0.2)),
    ]
    for index, (sine, deltas, zones, pitch, fnumber, shape, dead) in enumerate(cases):
        record = Record(sine, deltas, *zones, fnumber=fnumber, shape=shape)
        await run_window(dut, Window(256, record, pitch, dead=dead, window_id=index % 4))


@cocotb.test()
async def steer_45_full_window(dut):
    """Largest pitch at 45 degrees with lines 0.02 apart, full window
    length. Negating every sine mirrors the element positions, so the
    record at -45 degrees gives the same set of radicands."""
    await start(dut)
    record = Record(SINE_45, (-LINE_SPREAD, -218, 218, LINE_SPREAD), *SPARSE_FAR, fnumber=8, shape=1)
    await run_window(dut, Window(16384, record, 4095))


@cocotb.test()
async def line_sweep(dut):
    """Transmit axis 0 and +-45 degrees and others, line sines within 0.02,
    directed and random zone tables, pitches, F-numbers, shapes and dead
    masks. F 16 with pitches 16 and 64 puts the aperture edge on whole
    samples."""
    await start(dut)
    rng = random.Random(simulation.seed())
    cases = [
        (768, 0, (-LINE_SPREAD, -218, 218, LINE_SPREAD), DENSE, 4095, 255, 2),
        (768, -SINE_45, (LINE_SPREAD, 437, -437, -LINE_SPREAD), STEPPED, 16, 8, 3),
        (768, SINE_45, (-LINE_SPREAD, -200, 300, LINE_SPREAD), NEAR_FAR, 100, 8, 1),
        (512, -SINE_45, random_deltas(rng), EMPTY_ZONE, 1000, 12, 2),
        (512, -SINE_45, random_deltas(rng), random_zones(rng), 4095, 40, 3),
        (512, 12345, (0, 0, 0, 0), STEPPED, 2047, 20, 0),
        (512, -777, random_deltas(rng), random_zones(rng), 333, 9, 1),
        (512, 0, (LINE_SPREAD, LINE_SPREAD, -LINE_SPREAD, -LINE_SPREAD), DENSE, 16, 8, 0),
        (512, SINE_45, random_deltas(rng), random_zones(rng), 16, 16, 1),
        (512, 4000, random_deltas(rng), random_zones(rng), 64, 16, 2),
    ]
    for index, (length, sine, deltas, zones, pitch, fnumber, shape) in enumerate(cases):
        record = Record(sine, deltas, *zones, fnumber=fnumber, shape=shape)
        window = Window(length, record, pitch, dead=random_dead(rng, 0.2), window_id=index % 4)
        await run_window(dut, window)


@cocotb.test()
async def random_stop(dut):
    """Random stop on the output keeps order and values, from sample 0 and
    from a deep wake sample inside a 128-sample interval."""
    await start(dut)
    rng = random.Random(simulation.seed() + 1)
    record = Record(-SINE_45, random_deltas(rng), *random_zones(rng), fnumber=10, shape=1)
    window = Window(512, record, 700, dead=random_dead(rng, 0.3), window_id=2)
    checker = await run_window(dut, window, "random", rng)
    assert checker.stopped > 500
    record = Record(SINE_45, random_deltas(rng), *NEAR_FAR, fnumber=8, shape=2)
    window = Window(9300, record, 4095, dead=random_dead(rng, 0.3), window_id=3, wake=9000)
    checker = await run_window(dut, window, "random", rng)
    assert checker.stopped > 500


@cocotb.test()
async def latest_consumer(dut):
    """A consumer that takes each delay only in its deadline slot finds it
    there. The densest knots leave the offset generator the least time."""
    await start(dut)
    cases = [
        (768, Record(SINE_45, (-LINE_SPREAD, -218, 218, LINE_SPREAD), *DENSE, fnumber=8, shape=3), 4095),
        (512, Record(-SINE_45, (LINE_SPREAD, 0, -300, -LINE_SPREAD), *STEPPED, fnumber=8, shape=0), 2047),
    ]
    for index, (length, record, pitch) in enumerate(cases):
        checker = await run_window(dut, Window(length, record, pitch, window_id=(index + 1) % 4), "latest")
        assert checker.stopped > 0
        dut._log.info(
            "window %d: knot margin %d cycles, recursion margin %d cycles",
            index,
            checker.offset_margin,
            checker.delay_margin,
        )


@cocotb.test()
async def skip_and_reset(dut):
    """A skipped window issues nothing, a reset abandons a window, and a
    window opened in the first cycle after reset runs normally."""
    await start(dut)

    # Skipped window
    window = Window(256, Record(0, (100, -100, 200, -200)), 64, window_id=3)
    program(dut, window, skip=True)
    await open_window(dut)
    await skip_cycles(dut, (256 + READ_LAG + 8) * CYCLES_PER_PERIOD)
    status = int(dut.status.value)
    assert not (status >> STATUS_OUTPUT_SEEN) & 1, "output from a skipped window"
    assert not (status >> STATUS_OFFSET_SEEN) & 1, "offset from a skipped window"
    assert not (status >> STATUS_MISMATCH_SEEN) & 1, "instances disagree in a skipped window"

    # Reset in mid-window, with outputs pending under stop
    window = Window(512, Record(SINE_45, (-LINE_SPREAD, 0, 0, LINE_SPREAD), *DENSE, fnumber=8), 900, window_id=1)
    program(dut, window)
    await open_window(dut)
    dut.stop.value = 1
    await skip_cycles(dut, (WAKE_PERIOD + 40) * CYCLES_PER_PERIOD)
    await FallingEdge(dut.clk)
    status = int(dut.status.value)
    assert (status >> STATUS_OUTPUT_SEEN) & 1, "no output before the reset"
    assert (status >> STATUS_VALID) & 1, "no output pending at the reset"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.valid.value) == 0, "valid during reset"
    await FallingEdge(dut.clk)
    dut.stop.value = 0

    # Reset while the start roots of a deep wake are in the square-root
    # engine, then a window woken deep inside a zone
    window = Window(5100, Record(-SINE_45, (LINE_SPREAD, 0, 0, -LINE_SPREAD), *STEPPED, fnumber=8), 2000,
                    window_id=2, wake=5000)
    program(dut, window)
    await open_window(dut, window.wake + WAKE_PERIOD - 4)
    await skip_cycles(dut, 4 * CYCLES_PER_PERIOD + 20)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    status = int(dut.status.value)
    assert not (status >> STATUS_OUTPUT_SEEN) & 1, "output before the reset"
    window = Window(5064, Record(SINE_45, random_deltas(random.Random(7)), *STEPPED, fnumber=8), 1500,
                    window_id=3, wake=4999)
    await run_window(dut, window)

    # Window opened in the first cycle after reset
    record = Record(-SINE_45, (LINE_SPREAD, 300, -300, -LINE_SPREAD), *NEAR_FAR, fnumber=8, shape=2)
    window = Window(512, record, 4095, window_id=0)
    program(dut, window)
    dut.first_period.value = 0
    dut.open.value = 1
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert read_time(dut)[0] == 0, "harness did not open the window in the first cycle after reset"
    dut.open.value = 0
    checker = Checker(dut, window)
    while not checker.done:
        await checker.cycle()
    assert checker.checked == window.length * CHANNELS_PER_SLICE


def model_roots(windows):
    """Transmit roots of every position of every instance from the
    reference model's recursion run from sample 0, for (sine, pitch,
    length) triples. A position and sine share the roots of the negated
    pair, so each is run once, to the longest length that needs it."""
    from model import arithmetic

    counts = {}
    for sine, pitch, length in windows:
        for channels, slice_index in INSTANCES:
            for c in range(CHANNELS_PER_SLICE):
                position = element_position(channels, CHANNELS_PER_SLICE * slice_index + c, pitch)
                key = (position, sine) if (sine, position) >= (0, 0) else (-position, -sine)
                counts[key] = max(counts.get(key, 0), length)
    runs = {key: arithmetic.transmit_root_recursion(*key, count)[0] for key, count in counts.items()}
    roots = {}
    for sine, pitch, length in windows:
        table = roots.setdefault((sine, pitch), {})
        for channels, slice_index in INSTANCES:
            for c in range(CHANNELS_PER_SLICE):
                position = element_position(channels, CHANNELS_PER_SLICE * slice_index + c, pitch)
                key = (position, sine) if (sine, position) >= (0, 0) else (-position, -sine)
                table[position] = runs[key]
    return roots


# Wake samples over the whole window, each with the steering that takes it
DEPTH_CASES = [
    (0, 0), (0, 5000), (0, 16383),
    (SINE_30, 1), (SINE_30, 8191), (SINE_30, 12345),
    (-SINE_30, 255), (-SINE_30, 9000), (-SINE_30, 16320),
    (SINE_45, 7), (SINE_45, 2048), (SINE_45, 16000),
    (-SINE_45, 100), (-SINE_45, 4097), (-SINE_45, 16383),
]
DEPTH_PITCH = {0: 1000, SINE_30: 2047, -SINE_30: 2047, SINE_45: 4095, -SINE_45: 4095}
DEPTH_SPAN = 40


@cocotb.test()
async def depth_start(dut):
    """Every slice of both builds started at wake samples spread over the
    window, at 0, +-30 and +-45 degrees. Expected delays take their
    transmit roots from the reference model's recursion run from sample 0,
    and the first sample presented is the wake sample. Zone tables with
    spacings up to 128 put the first knot up to 127 samples before it."""
    await start(dut)
    rng = random.Random(simulation.seed() + 5)
    lengths = [min(MAX_WINDOW, wake + DEPTH_SPAN) for _, wake in DEPTH_CASES]
    roots = model_roots([(sine, DEPTH_PITCH[sine], length) for (sine, _), length in zip(DEPTH_CASES, lengths)])
    zones = [NEAR_FAR, SPARSE_FAR, STEPPED, DENSE, EMPTY_ZONE]
    for index, ((sine, wake), length) in enumerate(zip(DEPTH_CASES, lengths)):
        pitch = DEPTH_PITCH[sine]
        record = Record(sine, random_deltas(rng), *zones[index % len(zones)], fnumber=8, shape=index % 4)
        window = Window(length, record, pitch, dead=random_dead(rng, 0.1), window_id=index % 4, wake=wake,
                        roots=roots[(sine, pitch)])
        await run_window(dut, window)


# Every zone at 256-sample knots, which V8 allows only past the window
WIDEST = ((0, 0, 0), (8, 8, 8, 8))


@cocotb.test()
async def depth_margin(dut):
    """Cycles between the first offer of each channel of the wake sample
    and its deadline, slot c of period w + 270, with 256-sample knots at
    +-45 degrees. The consumer takes every offer at once. The wake samples
    are a knot, the middle of an interval and the last sample of a full
    window."""
    await start(dut)
    rng = random.Random(simulation.seed() + 6)
    smallest = None
    for index, (sine, wake) in enumerate([(SINE_45, 0), (SINE_45, 1000), (SINE_45, 16383), (-SINE_45, 0),
                                          (-SINE_45, 1000), (-SINE_45, 16383)]):
        length = min(MAX_WINDOW, wake + DEPTH_SPAN)
        record = Record(sine, random_deltas(rng), *WIDEST, fnumber=8, shape=1, minimum=False)
        window = Window(length, record, 4095, window_id=index % 4, wake=wake)
        checker = await run_window(dut, window)
        margins = [checker.first_offer[c] for c in range(CHANNELS_PER_SLICE)]
        dut._log.info("sine %d, wake %d: first offers %s cycles before their deadlines", sine, wake, margins)
        assert min(margins) > 0, f"sine {sine}, wake {wake}: a first offer missed its deadline, {margins}"
        smallest = min(margins) if smallest is None else min(smallest, min(margins))
    dut._log.info("smallest first-offer margin %d cycles", smallest)


# Records whose centre channels satisfy A < 256 n from sample 1 to 31
FLOOR_CASES = [
    (SINE_45, (-LINE_SPREAD, -218, 218, LINE_SPREAD), DENSE, 120, 8, 1, 0),
    (-SINE_45, (LINE_SPREAD, 300, -437, -LINE_SPREAD), STEPPED, 16, 8, 2, 0),
    (0, (-LINE_SPREAD, 0, 100, LINE_SPREAD), DENSE, 16, 8, 3, 5),
]


@cocotb.test()
async def aperture_floor(dut):
    """Every slice of both builds with records whose channels next to the
    array centre meet A < 256 n from sample 4 (pitch 120) or sample 1
    (pitch 16) at F 8. No weight may be nonzero below sample 32. With pitch
    16 the channels with |K| 61 and 63 enter at 31 and 32 without the floor.
    The last window wakes at sample 5, below the floor."""
    await start(dut)
    rng = random.Random(simulation.seed() + 7)
    for index, (sine, deltas, zones, pitch, fnumber, shape, wake) in enumerate(FLOOR_CASES):
        record = Record(sine, deltas, *zones, fnumber=fnumber, shape=shape)
        window = Window(256, record, pitch, dead=random_dead(rng, 0.2), window_id=index % 4, wake=wake)
        await run_window(dut, window)


# ============================================================================
# Reference self-checks
# ============================================================================


def test_reference_matches_model():
    """The reference above agrees with the fixed-point model's line delays."""
    from model import arithmetic
    from model.records import Record as ModelRecord

    rng = random.Random(simulation.seed() + 2)
    cases = [
        (Record(SINE_45, (-LINE_SPREAD, -218, 218, LINE_SPREAD), *SPARSE_FAR), 2048, 4095, 128, 0),
        (Record(-SINE_45, random_deltas(rng), *random_zones(rng)), 1024, 333, 64, 7),
        (Record(0, (0, 0, 0, 0), *DENSE), 512, 16, 128, 9),
    ]
    for record, length, pitch, channels, slice_index in cases:
        first = slice_index * CHANNELS_PER_SLICE
        positions = [element_position(channels, g, pitch) for g in range(first, first + CHANNELS_PER_SLICE)]
        model_record = ModelRecord(
            sine_tx=record.sine_tx, sine=record.sine, zone_bound=record.zone_bound, spacing=record.spacing
        )
        theirs = arithmetic.line_delays(model_record, positions, np.arange(length))
        for c, position in enumerate(positions):
            ours = line_delays(record, length, position)
            assert np.array_equal(ours, theirs[c]), (record.sine, pitch, c)


def test_reference_weights_match_model():
    """The reference weights agree with the fixed-point model's for a
    four-line bank, below and above the depth floor."""
    from model import arithmetic
    from model.config import Bank
    from model.records import Record as ModelRecord

    rng = random.Random(simulation.seed() + 8)
    n = np.arange(0, 600, dtype=np.int64)
    cases = [(pitch, fnumber, shape) for _, _, _, pitch, fnumber, shape, _ in FLOOR_CASES]
    for pitch, fnumber, shape in cases + [(64, 16, 0), (4095, 255, 1)]:
        for channels in (128, 64):
            dead = [rng.random() < 0.2 for _ in range(channels)]
            bank = Bank(channels=channels, pitch=pitch, dead=dead)
            theirs = arithmetic.weights(ModelRecord(fnumber=fnumber, shape=shape), bank, n)
            for g in range(channels):
                ours = aperture_weight(n, element_position(channels, g, pitch), fnumber, shape, dead[g])
                assert np.array_equal(ours, theirs[g]), (channels, pitch, fnumber, g)


def test_floor_cases_reach_below_floor():
    """Every record of aperture_floor has channels in both builds with
    A < 256 (FOUR_LINE_APERTURE_DEPTH - 1), which would enter below the floor."""
    for _, _, _, pitch, fnumber, _, _ in FLOOR_CASES:
        for channels in (128, 64):
            first = [fnumber * abs(element_position(channels, g, pitch)) // 256 + 1 for g in range(channels)]
            assert min(first) < FOUR_LINE_APERTURE_DEPTH, (channels, pitch, fnumber)


def test_reference_lines_on_axis():
    """With every line on the transmit axis the line delay is 32 n + q."""
    record = Record(-5000, (0, 0, 0, 0), *STEPPED)
    for position in (-127 * 4095, -16, 16, 63 * 100):
        delays = line_delays(record, 600, position)
        transmit = [32 * n + transmit_root(n, position, record.sine_tx) for n in range(600)]
        assert all(np.array_equal(delays[line], transmit) for line in range(NUM_LINES))


# ============================================================================
# Runner
# ============================================================================

# The 24-slice build, which holds every element position of both builds,
# runs one short test. Every other case runs on slices 0 and 15 of the large
# build, which hold the widest radicands of either sign.
ALL_SLICE_TESTS = ["all_slices_steering", "aperture_floor", "depth_start", "depth_margin"]
OUTER_TESTS = ["steer_45_full_window", "line_sweep", "random_stop", "latest_consumer", "skip_and_reset"]

SOURCES = [
    simulation.RTL / "gmb_pkg.sv",
    simulation.RTL / "common" / "gmb_clock_gate.sv",
    simulation.RTL / "common" / "gmb_skid_slice.sv",
    simulation.RTL / "common" / "gmb_sync_fifo.sv",
    simulation.RTL / "engine" / "gmb_window_table.sv",
    simulation.RTL / "offsets" / "gmb_sqrt_engine.sv",
    simulation.RTL / "offsets" / "gmb_knot_schedule.sv",
    simulation.RTL / "offsets" / "gmb_radicand.sv",
    simulation.RTL / "offsets" / "gmb_source_radicand.sv",
    simulation.RTL / "offsets" / "gmb_offset_interp.sv",
    simulation.RTL / "offsets" / "gmb_offset_gen.sv",
    simulation.RTL / "delay" / "gmb_depth_start.sv",
    simulation.RTL / "delay" / "gmb_tx_recursion.sv",
    simulation.RTL / "delay" / "gmb_aperture_weight.sv",
    simulation.RTL / "delay" / "gmb_delay_gen.sv",
    simulation.DV / "unit" / "tb_delay_gen.sv",
    simulation.DV / "unit" / "tb_delay_gen.vlt",
]

# The testbench reaches only the harness ports, so the design's own signals
# are left out of the simulator's signal table, which shortens the compile.
BUILD_ARGS = ["--no-public-flat-rw"]


@contextlib.contextmanager
def unoptimized_compile():
    """The 24 generators make about 38 MB of C++, which takes minutes at the
    default -Os. The simulator's makefile is told to compile it at -O0 for
    these builds only, which is over ten times faster to compile."""
    saved = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = f"{saved or ''} OPT_FAST=-O0".strip()
    try:
        yield
    finally:
        if saved is None:
            del os.environ["MAKEFLAGS"]
        else:
            os.environ["MAKEFLAGS"] = saved


@pytest.fixture(scope="module")
def all_slices_runner():
    with unoptimized_compile():
        return simulation.build(TOPLEVEL, SOURCES, name=ALL_BUILD_NAME, build_args=BUILD_ARGS)


@pytest.fixture(scope="module")
def outer_runner():
    with unoptimized_compile():
        return simulation.build(TOPLEVEL, SOURCES, name=OUTER_BUILD_NAME, parameters={"ALL_SLICES": 0},
                                build_args=BUILD_ARGS)


@pytest.mark.parametrize("testcase", ALL_SLICE_TESTS)
def test_delay_all_slices(all_slices_runner, testcase):
    simulation.run(all_slices_runner, TOPLEVEL, "test_delay_recursion", testcase=testcase)


@pytest.mark.parametrize("testcase", OUTER_TESTS)
def test_delay_outer_slices(outer_runner, testcase):
    simulation.run(outer_runner, TOPLEVEL, "test_delay_recursion", testcase=testcase,
                   extra_env={"DELAY_SLICES": "outer"})
