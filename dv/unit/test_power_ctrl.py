# ============================================================================
# test_power_ctrl.py  Power controller: wake schedule and gate enables
# ============================================================================

import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import simulation
from model import Bank, Build, Record, first_samples, wake_samples

TOPLEVEL = "tb_power_ctrl"

PERIOD = 9
READ_LAG = 272
RECORD_DEADLINE = 240
WAKE_PERIOD = RECORD_DEADLINE + 2
WAKE_LEAD = 16
RECORD_LEAD = 264
NEVER_WAKE = 0x7FFF
SAMPLE_BITS = 15
EDGE_BITS = 16
TAIL_LIMIT = 2 * PERIOD
CHANNELS_PER_SLICE = 8
EXTRA_GROUPS = 3
FOUR_LINE_APERTURE_DEPTH = 32

# Line groups 1 to 3 that a window of each line mode clocks
GROUPS_OF_MODE = {0: 0b000, 1: 0b001, 2: 0b111, 3: 0b000}

# Partial n of a woken slice is offered in this slot of period n + L + 1
PARTIAL_SLOT = 3

# Cycles from the record pulse to wake_valid: one pass per two slices and
# five register stages. An open window is abandoned one cycle earlier.
PUBLISH_STAGES = 5


def channels():
    return int(os.environ.get("POWER_CHANNELS", "64"))


# ============================================================================
# Scenario
# ============================================================================


@dataclass
class Window:
    """One window as the window control and the slices present it."""

    length: int
    fnumber: int
    pitch: int
    dead: np.ndarray
    skip: bool = False
    gap: int = 0                 # cycles from the earliest acceptance
    hold_last: int = 0           # cycles the last partial of every slice is stopped
    stop_rate: float = 0.2
    line_mode: int = 0
    accept: int = 0
    start: int = 0
    ident: int = 0
    expected: list = field(default_factory=list)
    aborted: bool = False

    def tick_cycle(self, period):
        return self.start + PERIOD * period

    @property
    def record_valid_cycle(self):
        return self.tick_cycle(RECORD_DEADLINE) + 1

    @property
    def dead_bits(self):
        return sum(1 << g for g, bit in enumerate(self.dead) if bit)

    @property
    def end_cycle(self):
        return self.tick_cycle(self.length + READ_LAG)

    @property
    def publish_limit(self):
        """Slot 7 of period 241, the last cycle for wake_valid."""
        return self.tick_cycle(WAKE_PERIOD - 1) + 7

    def resume_points(self):
        return [resume_point(w) for w in self.expected]


def resume_point(wake):
    """R_k of the recording schedule: w_k - RECORD_LEAD when that lies past
    WAKE_PERIOD, otherwise 0, and 0 for a slice that never wakes."""
    if wake is None:
        return 0
    start = max(0, wake - RECORD_LEAD)
    return start if start > WAKE_PERIOD else 0


def expected_wakes(window, slices):
    """Wake sample of every slice from the reference model, None where it never wakes."""
    build = Build(slices * CHANNELS_PER_SLICE)
    bank = Bank(channels=build.channels, window_len=window.length, pitch=window.pitch,
                dead=window.dead.copy(), line_mode=window.line_mode)
    record = Record(fnumber=window.fnumber)
    result = []
    for wake, first in zip(wake_samples(record, bank, build), first_samples(record, bank, build)):
        if window.skip or wake is None or first >= window.length:
            result.append(None)
        else:
            result.append(wake)
    return result


def first_nonzero_weight(window, slices):
    """f_k by brute force over every live channel, independent of the model.
    No channel of a four-line bank is inside the aperture below the depth
    floor."""
    n_channels = slices * CHANNELS_PER_SLICE
    floor = FOUR_LINE_APERTURE_DEPTH if window.line_mode == 0 else 0
    first = []
    for k in range(slices):
        best = None
        for g in range(CHANNELS_PER_SLICE * k, CHANNELS_PER_SLICE * (k + 1)):
            if window.dead[g]:
                continue
            aperture = window.fnumber * abs((2 * g - n_channels + 1) * window.pitch)
            candidate = max(aperture // 256 + 1, floor)
            best = candidate if best is None else min(best, candidate)
        first.append(best)
    return first


def random_window(rng, slices, length=None):
    n_channels = slices * CHANNELS_PER_SLICE
    fnumber = rng.randint(8, 96)
    scale = rng.choice([rng.randint(20, 400), rng.randint(400, 3000), rng.randint(3000, 40000)])
    pitch = min(4095, max(16, scale // fnumber))
    dead = np.array([rng.random() < 0.3 for _ in range(n_channels)], dtype=bool)
    # One slice all dead and one with only its outermost channel live
    whole = rng.randrange(slices)
    dead[CHANNELS_PER_SLICE * whole:CHANNELS_PER_SLICE * (whole + 1)] = True
    outer = rng.randrange(slices)
    if outer != whole:
        dead[CHANNELS_PER_SLICE * outer:CHANNELS_PER_SLICE * (outer + 1)] = True
        far = CHANNELS_PER_SLICE * outer + (0 if outer < slices // 2 else CHANNELS_PER_SLICE - 1)
        dead[far] = False
    return Window(
        length=length or rng.choice([256, 300, 384, 512]),
        fnumber=fnumber,
        pitch=pitch,
        dead=dead,
        gap=rng.choice([0, 0, 1, rng.randint(2, 40)]),
    )


# ============================================================================
# Environment
# ============================================================================


class Bench:
    """Window control, ingress beats and slice accumulators around the DUT, and the checks."""

    def __init__(self, dut, slices, rng):
        self.dut = dut
        self.slices = slices
        self.rng = rng
        self.cycle = 0
        self.reset_cycles = set()
        self.windows = []
        self.queue = []
        # Register model of the enables
        self.open = [0] * slices
        self.compute_en = [0] * slices
        self.wake = [0] * slices
        self.tail_left = 0
        self.published_window = None
        self.record_en = [0] * slices
        self.scheduled = [dict() for _ in range(slices)]
        self.published = None
        self.publish_cycle = None
        # Slice accumulators
        self.partials = [deque() for _ in range(slices)]
        self.handovers = [0] * slices
        self.wakes_seen = [0] * slices
        self.max_open = 0
        self.abandons = [0] * slices
        self.abandon_expected = [0] * slices
        self.abandon_window = None
        self.written = {}
        self.dropped_beats = set()
        self.asleep_cycles = 0
        self.tail_cycles = 0
        self.published_resume = [0] * slices
        self.resumes_seen = []
        self.paused_slices = set()
        self.paused_computing = 0
        self.reset_enables_checked = 0
        self.previous_reset = False
        # Line groups of the window published last, and group clock activity
        self.groups = 0
        self.group_en = [0] * slices
        self.group_cycles = {mode: 0 for mode in GROUPS_OF_MODE}
        self.group_window = None

    # ------------------------------------------------------------------------
    # Window control
    # ------------------------------------------------------------------------

    def plan(self, windows, first_accept):
        accept = first_accept
        for index, window in enumerate(windows):
            window.accept = accept
            window.start = accept + 1 + (-(accept + 1)) % PERIOD
            window.ident = index % 4
            window.expected = expected_wakes(window, self.slices)
            brute = first_nonzero_weight(window, self.slices)
            for k in range(self.slices):
                if window.expected[k] is not None:
                    assert window.expected[k] == max(brute[k] - WAKE_LEAD, 0), "model and brute force differ"
                elif not window.skip and brute[k] is not None:
                    assert brute[k] >= window.length, "model and brute force differ"
            if index + 1 < len(windows):
                accept = window.end_cycle + windows[index + 1].gap
        self.windows = windows

    def current(self):
        """Newest accepted window at this cycle, or None."""
        newest = None
        for window in self.windows:
            if window.accept <= self.cycle and not window.aborted:
                newest = window
        return newest

    def set(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def drive(self):
        cycle = self.cycle
        in_reset = cycle in self.reset_cycles
        slot = cycle % PERIOD
        window = self.current()

        recording = 0
        window_start = 0
        period = 0
        record_valid = 0
        if window is not None and not in_reset:
            recording = int(window.accept < cycle < window.end_cycle)
            window_start = int(cycle == window.start)
            if cycle >= window.start:
                period = min((cycle - window.start) // PERIOD, 0xFFFF)
            record_valid = int(cycle == window.record_valid_cycle)

        self.set('rst_n', 0 if in_reset else 1)
        self.set('tick', int(slot == 0))
        self.set('slot', slot)
        self.set('period', period)
        self.set('window_start', window_start)
        self.set('recording', recording)
        beat = int(slot == 1 and cycle not in self.dropped_beats)
        self.set('beat_valid', beat)
        self.set('record_valid', record_valid)

        # A slice that abandons its window hands nothing over in that cycle
        self.abandon_expected = [0] * self.slices
        self.abandon_window = None
        if window is not None and not in_reset and cycle == self.publish_of(window) - 1:
            self.abandon_expected = [int(count > 0) for count in self.open]
            self.abandon_window = self.published_window

        if window is not None:
            self.set('window_id', window.ident if cycle >= window.start else (window.ident - 1) % 4)
            self.set('pitch', window.pitch)
            self.set('dead', window.dead_bits)
            self.set('length', window.length)
            # The record and skip flag are valid from the deadline on, not before
            if cycle >= window.record_valid_cycle:
                self.set('fnumber', window.fnumber)
                self.set('skip', int(window.skip))
                self.set('line_mode', window.line_mode)
            elif slot == 0:
                self.set('fnumber', self.rng.randrange(256))
                self.set('skip', self.rng.randrange(2))
                self.set('line_mode', self.rng.randrange(4))
        elif slot == 0:
            self.set('window_id', 0)
            self.set('pitch', self.rng.randrange(16, 4096))
            self.set('dead', self.rng.getrandbits(self.slices * CHANNELS_PER_SLICE))
            self.set('length', 256)
            self.set('fnumber', self.rng.randrange(256))
            self.set('skip', 0)
            self.set('line_mode', self.rng.randrange(4))

        # Partials of the woken slices
        valid = stop = last = 0
        self.offered = [None] * self.slices
        if not in_reset:
            for k in range(self.slices):
                queue = self.partials[k]
                if queue and queue[0][0] <= cycle and not self.abandon_expected[k]:
                    _, sample, is_last, release = queue[0]
                    held = cycle < release
                    stopped = held or self.rng.random() < self.current_stop_rate()
                    valid |= 1 << k
                    stop |= int(stopped) << k
                    last |= int(is_last) << k
                    self.offered[k] = (is_last, not stopped)
        self.set('acc_valid', valid)
        self.set('acc_stop', stop)
        self.set('acc_last', last)
        self.inputs = dict(recording=recording, record_valid=record_valid, beat=beat,
                           reset=in_reset, window=window)

    def publish_of(self, window):
        return window.record_valid_cycle + self.slices // 2 + PUBLISH_STAGES

    def current_stop_rate(self):
        window = self.current()
        return window.stop_rate if window is not None else 0.0

    # ------------------------------------------------------------------------
    # Checks in the cycle
    # ------------------------------------------------------------------------

    def check(self):
        dut = self.dut
        cycle = self.cycle
        inputs = self.inputs
        if cycle == 0:
            # Registers are random until the first reset edge
            self.offered = [None] * self.slices
            return

        compute_en = int(dut.compute_en.value)
        wake = int(dut.wake.value)

        # Group clocks follow the compute clock in the groups of the window
        # published last. No slice computes in the cycle of wake_valid, so
        # the mask may change there.
        if int(dut.wake_valid.value) and not inputs["reset"]:
            self.groups = GROUPS_OF_MODE[self.current().line_mode]
            self.group_window = self.current()
        group_en = split(int(dut.group_en.value), self.slices, EXTRA_GROUPS)
        for k in range(self.slices):
            self.group_en[k] = self.groups if self.compute_en[k] else 0
            assert group_en[k] == self.group_en[k], (
                f"cycle {cycle}: slice {k} group enables {group_en[k]:03b}, expected {self.group_en[k]:03b}")
            if self.compute_en[k] and self.group_window is not None:
                self.group_cycles[self.group_window.line_mode] += 1
        for k in range(self.slices):
            assert (compute_en >> k) & 1 == self.compute_en[k], (
                f"cycle {cycle}: slice {k} compute enable {(compute_en >> k) & 1}, expected {self.compute_en[k]}")
            assert (wake >> k) & 1 == self.wake[k], (
                f"cycle {cycle}: slice {k} wake {(wake >> k) & 1}, expected {self.wake[k]}")
            if self.wake[k]:
                self.wakes_seen[k] += 1
                window = inputs["window"]
                assert int(dut.wake_window.value) == window.ident, f"cycle {cycle}: wake window"

        # Recording clock: off from period 242 in a slice that never wakes
        # or has a resume point, on again at the tick of period R_k or at the
        # fall of recording, and on from the fall of recording to the first
        # beat. Only samples published in the current window stop a slice.
        record_en = int(dut.record_en.value)
        resume = int(dut.resume.value)
        window = inputs["window"]
        for k in range(self.slices):
            expected_resume = 0
            if inputs["recording"]:
                asleep = False
                if window is not None and self.published_window is window:
                    point = window.resume_points()[k]
                    stopped = window.expected[k] is None or point != 0
                    restart = window.tick_cycle(point) if point else None
                    asleep = (stopped and cycle >= window.tick_cycle(WAKE_PERIOD)
                              and (restart is None or cycle < restart))
                    expected_resume = int(restart is not None and cycle == restart)
                self.record_en[k] = int(not asleep)
                self.asleep_cycles += int(asleep)
                if asleep and window.expected[k] is not None:
                    self.paused_slices.add((window.ident, k))
                    self.paused_computing += self.compute_en[k]
            else:
                self.record_en[k] = int(self.tail_left > 0)
                self.tail_cycles += int(self.tail_left > 0)
            assert (record_en >> k) & 1 == self.record_en[k], (
                f"cycle {cycle}: slice {k} record enable {(record_en >> k) & 1}, expected {self.record_en[k]}")
            assert (resume >> k) & 1 == expected_resume, (
                f"cycle {cycle}: slice {k} resume {(resume >> k) & 1}, expected {expected_resume}")
            if expected_resume:
                self.resumes_seen.append((window.ident, k, window.resume_points()[k]))

        # Enables low from the second cycle of a reset
        if inputs["reset"] and self.previous_reset:
            assert record_en == 0 and compute_en == 0, f"cycle {cycle}: enable high in reset"
            self.reset_enables_checked += 1
        self.previous_reset = inputs["reset"]

        abandon = int(dut.abandon.value)
        want = sum(bit << k for k, bit in enumerate(self.abandon_expected))
        assert abandon == want, f"cycle {cycle}: abandon 0x{abandon:x}, expected 0x{want:x}"
        if want:
            assert int(dut.abandon_id.value) == self.abandon_window.ident, (
                f"cycle {cycle}: abandoned window {int(dut.abandon_id.value)}, "
                f"expected {self.abandon_window.ident}")

        samples = int(dut.wake_sample.value)
        values = [(samples >> (SAMPLE_BITS * k)) & NEVER_WAKE for k in range(self.slices)]
        points = split(int(dut.resume_sample.value), self.slices, SAMPLE_BITS)
        if int(dut.wake_valid.value):
            window = self.current()
            assert window is not None and not inputs["reset"], f"cycle {cycle}: wake valid outside a window"
            assert window.record_valid_cycle < cycle <= window.publish_limit, (
                f"cycle {cycle}: wake valid outside slot 2 of period 240 to slot 7 of period 241")
            assert self.publish_cycle is None or self.publish_cycle < window.record_valid_cycle, (
                f"cycle {cycle}: second wake valid in one window")
            expected = [NEVER_WAKE if w is None else w for w in window.expected]
            assert values == expected, f"cycle {cycle}: wake samples {values}, expected {expected}"
            expected_points = window.resume_points()
            assert points == expected_points, f"cycle {cycle}: resume points {points}, expected {expected_points}"
            self.publish_cycle = cycle
            self.published = values
            self.published_resume = expected_points
            self.published_window = window
            for k, w in enumerate(window.expected):
                if w is not None:
                    self.scheduled[k][window.tick_cycle(w + WAKE_PERIOD)] = window
        elif self.published is not None and not inputs["reset"]:
            assert values == self.published, f"cycle {cycle}: wake samples changed between publishes"
        if not int(dut.wake_valid.value) and not inputs["reset"]:
            assert points == self.published_resume, (
                f"cycle {cycle}: resume points {points}, expected {self.published_resume}")

        for k in range(self.slices):
            if self.offered[k] is not None and self.offered[k][1]:
                assert (compute_en >> k) & 1, f"cycle {cycle}: slice {k} hands over while its clock is off"

    # ------------------------------------------------------------------------
    # Register model at the clock edge
    # ------------------------------------------------------------------------

    def advance(self):
        cycle = self.cycle
        inputs = self.inputs
        if inputs["reset"]:
            self.open = [0] * self.slices
            self.compute_en = [0] * self.slices
            self.groups = 0
            self.group_window = None
            self.wake = [0] * self.slices
            self.tail_left = 0
            self.published_window = None
            for k in range(self.slices):
                self.partials[k].clear()
                self.scheduled[k] = {c: w for c, w in self.scheduled[k].items() if c <= cycle}
            self.published = None
            self.published_resume = [0] * self.slices
            window = self.current()
            if window is not None and cycle < window.end_cycle:
                window.aborted = True
        else:
            if inputs["recording"]:
                self.tail_left = TAIL_LIMIT
            elif self.tail_left:
                self.tail_left = 0 if inputs["beat"] else self.tail_left - 1
            for k in range(self.slices):
                if self.abandon_expected[k]:
                    self.abandons[k] += 1
                    self.open[k] = 0
                    self.partials[k].clear()
                wake_next = cycle + 1 in self.scheduled[k]
                handover = 0
                if self.offered[k] is not None and self.offered[k][1]:
                    handover = int(self.offered[k][0])
                    self.partials[k].popleft()
                    if handover:
                        self.handovers[k] += 1
                self.open[k] += int(wake_next) - handover
                assert self.open[k] >= 0
                self.max_open = max(self.max_open, self.open[k])
                self.compute_en[k] = int(self.open[k] > 0)
                self.wake[k] = int(wake_next)
                if wake_next:
                    self.queue_partials(k, self.scheduled[k][cycle + 1])
        self.cycle += 1

    def queue_partials(self, k, window):
        wake = window.expected[k]
        for sample in range(wake, window.length):
            offer = window.tick_cycle(sample + READ_LAG + 1) + PARTIAL_SLOT
            is_last = sample == window.length - 1
            release = offer + window.hold_last if is_last else 0
            self.partials[k].append((offer, sample, is_last, release))


# ============================================================================
# Helpers
# ============================================================================


async def run_bench(dut, bench, cycles):
    dut.rst_n.value = 0
    for name in ("tick", "slot", "period", "window_start", "window_id", "recording", "beat_valid",
                 "record_valid", "fnumber", "skip", "length", "pitch", "dead", "line_mode",
                 "acc_valid", "acc_stop", "acc_last"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await FallingEdge(dut.clk)

    # The gate passes the edge that ends a cycle whose enable was high, and
    # every edge in reset. The harness counts the edges of each gated clock.
    previous = None
    record_count = split(int(dut.record_edges.value), bench.slices, EDGE_BITS)
    compute_count = split(int(dut.compute_edges.value), bench.slices, EDGE_BITS)
    group_count = split(int(dut.group_edges.value), bench.slices * EXTRA_GROUPS, EDGE_BITS)
    for _ in range(cycles):
        bench.drive()
        await Timer(1, unit="ps")
        if previous is not None:
            enables, record_enables, group_enables, in_reset = previous
            record_now = split(int(dut.record_edges.value), bench.slices, EDGE_BITS)
            compute_now = split(int(dut.compute_edges.value), bench.slices, EDGE_BITS)
            group_now = split(int(dut.group_edges.value), bench.slices * EXTRA_GROUPS, EDGE_BITS)
            for k in range(bench.slices):
                for g in range(EXTRA_GROUPS):
                    index = EXTRA_GROUPS * k + g
                    edges = (group_now[index] - group_count[index]) % (1 << EDGE_BITS)
                    assert edges == int(bool((group_enables[k] >> g) & 1) or in_reset), (
                        f"cycle {bench.cycle - 1}: slice {k} group {g + 1} clock edges {edges}")
            group_count = group_now
            for k in range(bench.slices):
                edges = (compute_now[k] - compute_count[k]) % (1 << EDGE_BITS)
                assert edges == int(enables[k] or in_reset), (
                    f"cycle {bench.cycle - 1}: slice {k} compute clock edges {edges}")
            for k in range(bench.slices):
                edges = (record_now[k] - record_count[k]) % (1 << EDGE_BITS)
                assert edges == int(record_enables[k] or in_reset), (
                    f"cycle {bench.cycle - 1}: slice {k} recording clock edges {edges}")
            record_count, compute_count = record_now, compute_now
        bench.check()
        previous = (list(bench.compute_en), list(bench.record_en), list(bench.group_en),
                    bench.inputs["reset"])
        bench.advance()
        await FallingEdge(dut.clk)


def split(value, count, width):
    return [(value >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def reset_span(start, length):
    return set(range(start, start + length))


def summary(dut, bench):
    dut._log.info(f"wakes {bench.wakes_seen}, handovers {bench.handovers}, abandons {bench.abandons}, "
                  f"most open {bench.max_open}")


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def wake_schedule(dut):
    """Random records, dead masks and lengths over back-to-back windows."""
    slices = channels() // CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed())
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 4)
    windows = [random_window(rng, slices) for _ in range(4)]
    bench.plan(windows, first_accept=rng.randint(10, 40))
    await run_bench(dut, bench, windows[-1].end_cycle + 400)
    summary(dut, bench)
    woken = sum(1 for w in windows for x in w.expected if x is not None)
    mid = sum(1 for w in windows for x in w.expected if x)
    never = sum(1 for w in windows for x in w.expected if x is None)
    assert woken and mid and never, "the windows did not mix early, late and missing wakes"
    assert sum(bench.wakes_seen) == woken
    assert sum(bench.handovers) == woken


@cocotb.test()
async def never_wake(dut):
    """All-dead slices, first weights at or past W, and a skipped window."""
    slices = channels() // CHANNELS_PER_SLICE
    n_channels = slices * CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 1)
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 3)

    # f_k = 8 |e| + 1, so the outer slices reach W only past its end
    dead = np.zeros(n_channels, dtype=bool)
    dead[0:CHANNELS_PER_SLICE] = True
    far = Window(length=256, fnumber=16, pitch=128, dead=dead)
    skipped = Window(length=256, fnumber=16, pitch=16, dead=np.zeros(n_channels, dtype=bool), skip=True)
    # f_k = 16 |e| + 1 puts the slices next to the central ones on W, then
    # one sample inside it
    on_edge = Window(length=273, fnumber=16, pitch=256, dead=np.zeros(n_channels, dtype=bool))
    inside = Window(length=274, fnumber=16, pitch=256, dead=np.zeros(n_channels, dtype=bool))
    everything_dead = Window(length=256, fnumber=8, pitch=16, dead=np.ones(n_channels, dtype=bool))
    windows = [far, skipped, on_edge, inside, everything_dead]
    bench.plan(windows, first_accept=20)

    assert far.expected[0] is None and far.expected[slices - 1] is None
    assert any(x is not None for x in far.expected)
    assert all(x is None for x in skipped.expected)
    assert all(x is None for x in everything_dead.expected)
    neighbour = slices // 2 + 1
    assert first_nonzero_weight(on_edge, slices)[neighbour] == 273
    assert on_edge.expected[neighbour] is None and inside.expected[neighbour] == 257
    await run_bench(dut, bench, windows[-1].end_cycle + 200)
    summary(dut, bench)
    assert sum(bench.wakes_seen) == sum(1 for w in windows for x in w.expected if x is not None)
    assert bench.asleep_cycles > 0, "no slice stopped recording"


@cocotb.test()
async def drain_overlaps_wake(dut):
    """The last partial of a window is held past the next window's publish,
    so every slice abandons the window there, its compute clock stops in the
    next cycle, and the next window wakes it as usual."""
    slices = channels() // CHANNELS_PER_SLICE
    n_channels = slices * CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 2)
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 3)
    first = Window(length=256, fnumber=8, pitch=16, dead=np.zeros(n_channels, dtype=bool),
                   hold_last=PERIOD * (WAKE_PERIOD + 20))
    second = Window(length=256, fnumber=8, pitch=16, dead=np.zeros(n_channels, dtype=bool))
    bench.plan([first, second], first_accept=15)
    assert all(x is not None for x in first.expected + second.expected)
    await run_bench(dut, bench, second.end_cycle + 400)
    summary(dut, bench)
    assert bench.max_open == 1, f"{bench.max_open} windows open at once"
    assert bench.abandons == [1] * slices, f"abandons {bench.abandons}"
    assert sum(bench.handovers) == slices


@cocotb.test()
async def drain_before_publish(dut):
    """The last partial of a window is held until two cycles before the next
    window's publish and then stopped at random, so some slices hand it over
    in time and the others abandon the window, and none does both."""
    slices = channels() // CHANNELS_PER_SLICE
    n_channels = slices * CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 5)
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 3)
    first = Window(length=256, fnumber=8, pitch=16, dead=np.zeros(n_channels, dtype=bool), stop_rate=0.0)
    second = Window(length=256, fnumber=8, pitch=16, dead=np.zeros(n_channels, dtype=bool), stop_rate=0.5)
    bench.plan([first, second], first_accept=15)
    last_offer = first.tick_cycle(first.length - 1 + READ_LAG + 1) + PARTIAL_SLOT
    publish = bench.publish_of(second)
    first.hold_last = publish - 2 - last_offer
    await run_bench(dut, bench, second.end_cycle + 400)
    summary(dut, bench)
    assert bench.max_open == 1, f"{bench.max_open} windows open at once"
    assert all(abandon + handover == 2 for abandon, handover in zip(bench.abandons, bench.handovers)), (
        f"abandons {bench.abandons}, handovers {bench.handovers}")
    assert any(bench.abandons) and 2 in bench.handovers, "the slices did not mix drains and abandons"


@cocotb.test()
async def reset_mid_window(dut):
    """Reset with slices awake and one wake still pending, then a clean window."""
    slices = channels() // CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 3)
    bench = Bench(dut, slices, rng)
    first = random_window(rng, slices, length=512)
    first.fnumber, first.pitch = 16, 64
    first.dead[:] = False
    second = random_window(rng, slices, length=256)
    bench.plan([first], first_accept=12)
    wakes = sorted(x for x in first.expected if x is not None)
    assert wakes[0] < wakes[-1], "the first window needs early and late wakes"
    # Reset after the earliest wake and before the latest
    reset_at = first.tick_cycle((wakes[0] + wakes[-1]) // 2 + WAKE_PERIOD) + 4
    bench.reset_cycles = reset_span(0, 3) | reset_span(reset_at, 7)
    second_accept = reset_at + 7 + 30
    bench.windows.append(second)
    second.accept = second_accept
    second.start = second_accept + 1 + (-(second_accept + 1)) % PERIOD
    second.ident = 0
    second.expected = expected_wakes(second, slices)
    await run_bench(dut, bench, second.end_cycle + 300)
    summary(dut, bench)
    assert first.aborted
    assert any(bench.wakes_seen)


@cocotb.test()
async def trigger_after_reset(dut):
    """A trigger accepted in the first cycle after reset. The beats after the
    window are dropped for three periods, so the recording tail ends at its
    limit."""
    slices = channels() // CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 4)
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 5)
    window = random_window(rng, slices, length=256)
    bench.plan([window], first_accept=5)
    bench.dropped_beats = set(range(window.end_cycle, window.end_cycle + 3 * PERIOD))
    await run_bench(dut, bench, window.end_cycle + 300)
    assert bench.tail_cycles == slices * TAIL_LIMIT, f"tail of {bench.tail_cycles} slice-cycles"
    summary(dut, bench)
    assert sum(bench.wakes_seen) == sum(1 for x in window.expected if x is not None)


def full_window(slices, length, fnumber, pitch, **options):
    return Window(length=length, fnumber=fnumber, pitch=pitch,
                  dead=np.zeros(slices * CHANNELS_PER_SLICE, dtype=bool), **options)


def example_window(slices):
    """Worked example of the recording schedule: F-number 1 (16 in the
    record's fixed point), PITCH 256 and no dead channel."""
    return full_window(slices, 2048, 16, 256)


@cocotb.test()
async def resume_schedule(dut):
    """Resume points and recording clock runs over back-to-back windows.

    The worked example comes first after reset. The second window follows
    at the tick of period W + 272 and wakes every slice early, so a resume
    point of the first window must not stop a slice in the second. It is an
    8-line window, because the depth floor of a four-line bank keeps every
    wake at sample 16 or later. The
    third window puts the outermost slice at wake samples 506 or 507, and
    a random one follows."""
    slices = channels() // CHANNELS_PER_SLICE
    n_channels = slices * CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 5)
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 4)

    example = example_window(slices)
    early = full_window(slices, 512, 8, 16, line_mode=1)
    # f_0 = floor(F * e * pitch / 256) + 1 with e = N - 1 - 2 g for the
    # nearest live channel g of slice 0. Channels above g are made dead
    # where no record of F >= 8 reaches the sample with g = 7.
    def boundary_window(first):
        for nearest in range(CHANNELS_PER_SLICE - 1, -1, -1):
            edge = n_channels - 1 - 2 * nearest
            for fnumber in range(8, 256):
                for pitch in range(16, 4096):
                    if (fnumber * edge * pitch) // 256 + 1 == first:
                        window = full_window(slices, 1024, fnumber, pitch)
                        window.dead[nearest + 1:CHANNELS_PER_SLICE] = True
                        return window
        raise AssertionError(f"no record gives f_0 = {first}")

    boundary_507 = boundary_window(507 + WAKE_LEAD)
    boundary_506 = boundary_window(506 + WAKE_LEAD)
    random_long = random_window(rng, slices, length=rng.choice([1024, 1536, 2048]))
    random_long.fnumber = rng.randint(16, 48)
    windows = [example, early, boundary_507, boundary_506, random_long]
    for window in windows[1:]:
        window.gap = 0
    random_long.gap = rng.randint(1, 30)
    bench.plan(windows, first_accept=rng.randint(5, 30))

    # Independent of the model: the figures of the worked example
    if slices == 8:
        assert example.expected[0] == 769 and example.expected[1] == 513
        assert example.resume_points()[:2] == [505, 249]
        assert example.resume_points()[6:] == [249, 505]
        assert example.resume_points()[2:6] == [0, 0, 0, 0]
    assert boundary_507.expected[0] == 507 and boundary_507.resume_points()[0] == 243
    assert boundary_506.expected[0] == 506 and boundary_506.resume_points()[0] == 0
    assert all(point == 0 for point in early.resume_points())
    assert 0 in early.expected

    await run_bench(dut, bench, windows[-1].end_cycle + 300)
    summary(dut, bench)
    expected = [(w.ident, k, point) for w in windows for k, point in enumerate(w.resume_points()) if point]
    assert sorted(bench.resumes_seen) == sorted(expected), f"resumes {bench.resumes_seen}, expected {expected}"
    assert (2, 0, 243) in bench.resumes_seen
    if slices == 8:
        assert (0, 0, 505) in bench.resumes_seen and (0, 1, 249) in bench.resumes_seen
    phases = {point % 8 for _, _, point in expected}
    dut._log.info(f"resume points {expected}, phases {sorted(phases)}")
    assert sum(bench.wakes_seen) == sum(1 for w in windows for x in w.expected if x is not None)


@cocotb.test()
async def drain_across_pause(dut):
    """The older window's last handover is held until 20 periods after the
    newer window stops a slice's recording clock at period 242. Every slice
    abandons the older window at the newer publish, so no compute clock runs
    while its slice is paused, and the newer window pauses and resumes its
    late slices on time."""
    slices = channels() // CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 6)
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 3)
    older = full_window(slices, 256, 8, 16, hold_last=PERIOD * (WAKE_PERIOD + 20))
    newer = example_window(slices)
    bench.plan([older, newer], first_accept=15)
    assert all(x is not None for x in older.expected)
    assert any(newer.resume_points())
    await run_bench(dut, bench, newer.end_cycle + 300)
    summary(dut, bench)
    assert bench.max_open == 1, f"{bench.max_open} windows open at once"
    assert bench.abandons == [1] * slices, f"abandons {bench.abandons}"
    assert bench.paused_computing == 0, "a compute clock ran while its slice was paused"
    assert sum(bench.handovers) == slices
    assert len(bench.resumes_seen) == sum(1 for point in newer.resume_points() if point)


@cocotb.test()
async def reset_while_paused(dut):
    """Reset while slices are paused, then a trigger in the first cycle after
    reset that records a window with its own resume points."""
    slices = channels() // CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 7)
    bench = Bench(dut, slices, rng)
    first = example_window(slices)
    bench.plan([first], first_accept=12)
    points = [point for point in first.resume_points() if point]
    assert points, "the first window pauses no slice"
    pause_end = min(points)
    reset_at = first.tick_cycle(WAKE_PERIOD + (pause_end - WAKE_PERIOD) // 2) + rng.randrange(PERIOD)
    reset_length = 6
    bench.reset_cycles = reset_span(0, 3) | reset_span(reset_at, reset_length)

    # A window whose resume points differ from the first
    second = full_window(slices, 1536, 12, 256)
    second_accept = reset_at + reset_length
    bench.windows.append(second)
    second.accept = second_accept
    second.start = second_accept + 1 + (-(second_accept + 1)) % PERIOD
    second.ident = 0
    second.expected = expected_wakes(second, slices)
    assert any(second.resume_points()) and second.resume_points() != first.resume_points()

    await run_bench(dut, bench, second.end_cycle + 300)
    summary(dut, bench)
    assert first.aborted
    assert bench.reset_enables_checked >= reset_length - 1
    resumed = [(k, point) for ident, k, point in bench.resumes_seen]
    expected = [(k, point) for k, point in enumerate(second.resume_points()) if point]
    assert resumed == expected, f"resumes {resumed}, expected only the second window's {expected}"


@cocotb.test()
async def depth_floor(dut):
    """Centre slices whose first sample by A_g lies below, on and past the
    four-line depth floor, short windows that the floor leaves unowned, and
    8-line windows that keep their early wake."""
    slices = channels() // CHANNELS_PER_SLICE
    n_channels = slices * CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 9)
    bench = Bench(dut, slices, rng)
    bench.reset_cycles = reset_span(0, 3)

    # F = 8 and PITCH = 32 (f - 1) + 16 give A_g = 256 (f - 1) + 128 next to
    # the centre. Columns: f by A_g, W, line mode, wake of the centre slices.
    cases = [
        (1, 256, 0, 16),
        (17, 256, 0, 16),
        (31, 256, 0, 16),
        (32, 256, 0, 16),
        (33, 256, 0, 17),
        (17, 40, 0, 16),
        (17, 32, 0, None),
        (32, 32, 0, None),
        (1, 24, 0, None),
        (17, 256, 1, 1),
        (17, 32, 1, 1),
    ]
    windows = []
    for first, length, mode, _ in cases:
        window = Window(length=length, fnumber=8, pitch=32 * (first - 1) + 16,
                        dead=np.zeros(n_channels, dtype=bool), line_mode=mode)
        window.gap = rng.choice([0, 1, rng.randint(2, 40)])
        windows.append(window)
    bench.plan(windows, first_accept=rng.randint(5, 30))

    # Independent of the model: the hand values of the table
    for (first, length, mode, wake), window in zip(cases, windows):
        assert window.fnumber * window.pitch // 256 + 1 == first
        for k in (slices // 2 - 1, slices // 2):
            assert window.expected[k] == wake, (first, length, mode, k, window.expected[k])

    await run_bench(dut, bench, windows[-1].end_cycle + 300)
    summary(dut, bench)
    assert sum(bench.wakes_seen) == sum(1 for w in windows for x in w.expected if x is not None)


@cocotb.test()
async def group_clocks(dut):
    """Line groups 1 to 3 over windows of every line mode: a 16-line and an
    8-line window, a four-line window after them, a 16-line window whose
    last partials are held past the next publish so every slice abandons it
    with its groups, a skipped 16-line window, and a 16-line window cut by a
    reset. Group clocks must run exactly with the compute clock in the
    groups of the window, and never in a four-line window."""
    slices = channels() // CHANNELS_PER_SLICE
    rng = random.Random(simulation.seed() + 8)
    bench = Bench(dut, slices, rng)
    sixteen = random_window(rng, slices, length=384)
    sixteen.line_mode = 2
    eight = random_window(rng, slices, length=300)
    eight.line_mode = 1
    four = random_window(rng, slices, length=256)
    held = full_window(slices, 256, 8, 16, hold_last=PERIOD * (WAKE_PERIOD + 20), line_mode=2)
    after_held = full_window(slices, 256, 8, 16, line_mode=1)
    skipped = full_window(slices, 256, 8, 16, skip=True, line_mode=2)
    cut = full_window(slices, 512, 16, 64, line_mode=2)
    windows = [sixteen, eight, four, held, after_held, skipped, cut]
    bench.plan(windows, first_accept=rng.randint(5, 30))
    wakes = sorted(x for x in cut.expected if x is not None)
    reset_at = cut.tick_cycle((wakes[0] + wakes[-1]) // 2 + WAKE_PERIOD) + 3
    bench.reset_cycles = reset_span(0, 4) | reset_span(reset_at, 6)
    await run_bench(dut, bench, reset_at + 400)
    summary(dut, bench)
    dut._log.info(f"compute slice-cycles by line mode of the published window {bench.group_cycles}")
    assert bench.group_cycles[2] > 0 and bench.group_cycles[1] > 0 and bench.group_cycles[0] > 0
    assert bench.abandons == [1] * slices, f"abandons {bench.abandons}"
    assert cut.aborted


# ============================================================================
# Runner
# ============================================================================


BUILDS = {"bf64": 64, "bf128": 128}


RUNNERS = {}


def runner(build):
    """Compile the harness for one build once per session."""
    if build not in RUNNERS:
        count = BUILDS[build]
        sources = [
            simulation.RTL / "gmb_pkg.sv",
            simulation.RTL / "common" / "gmb_clock_gate.sv",
            simulation.RTL / "power" / "gmb_power_ctrl.sv",
            simulation.DV / "unit" / "tb_power_ctrl.sv",
        ]
        RUNNERS[build] = (simulation.build(TOPLEVEL, sources, name=f"power_ctrl_{build}",
                                           parameters={"NUM_CHANNELS": count}), count)
    return RUNNERS[build]


# The schedule cases run on both builds, the rest on the small build only
CASES = [
    ("bf64", "wake_schedule"),
    ("bf64", "never_wake"),
    ("bf64", "drain_overlaps_wake"),
    ("bf64", "drain_before_publish"),
    ("bf64", "reset_mid_window"),
    ("bf64", "trigger_after_reset"),
    ("bf64", "resume_schedule"),
    ("bf64", "drain_across_pause"),
    ("bf64", "reset_while_paused"),
    ("bf64", "group_clocks"),
    ("bf64", "depth_floor"),
    ("bf128", "wake_schedule"),
    ("bf128", "never_wake"),
    ("bf128", "resume_schedule"),
    ("bf128", "group_clocks"),
    ("bf128", "depth_floor"),
]


@pytest.mark.parametrize("build,testcase", CASES)
def test_power_ctrl(build, testcase):
    build_runner, count = runner(build)
    simulation.run(build_runner, TOPLEVEL, "test_power_ctrl", testcase=testcase,
                   extra_env={"POWER_CHANNELS": str(count)})
