# ============================================================================
# test_delay_recursion.py  Delay recursion and aperture weights
# ============================================================================

import math
import random

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import simulation

TOPLEVEL = "tb_delay_gen"
BUILD_NAME = "compute_delay"

CHANNELS_PER_SLICE = 8
BUILDS = ((128, 16), (64, 8))
INSTANCES = [(channels, slice_index) for channels, slices in BUILDS for slice_index in range(slices)]
RESULT_BYTES = 8 * (len(INSTANCES) + 1)

READ_LAG = 272
ISSUE_START = 256
SINE_45 = 23170
IDLE_PERIOD = 0xFFFF

# ============================================================================
# Reference, written from the specification
# ============================================================================


def element_position(channels, channel, pitch):
    """X_g = (2 g - N + 1) PITCH, 32 times the element position."""
    return (2 * channel - channels + 1) * pitch


def radicand(n, position, sine):
    """Scaled radicand Y(n), exact in int64 below 2^50."""
    return (n * n << 19) + (position * position << 9) - n * position * sine


def transmit_root(n, position, sine):
    """q(n) for an array of samples: integer square root of floor(Y / 128),
    started from the float root and corrected by exact integer compares."""
    scaled = radicand(n, position, sine) // 128
    root = np.floor(np.sqrt(scaled.astype(np.float64))).astype(np.int64)
    for _ in range(2):
        root -= root * root > scaled
        root += (root + 1) * (root + 1) <= scaled
    assert np.all(root * root <= scaled) and np.all((root + 1) * (root + 1) > scaled)
    return (root + 1) // 2


def transmit_root_scalar(n, position, sine):
    """The same root by math.isqrt and the bracket, to check the array form."""
    value = radicand(n, position, sine)
    root = (math.isqrt(value // 128) + 1) // 2
    assert 128 * (2 * root - 1) ** 2 <= value < 128 * (2 * root + 1) ** 2
    return root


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
    """Weight for an array of samples, zero outside the aperture."""
    aperture = fnumber * abs(position)
    inside = (aperture < 256 * n) & (not dead)
    index = np.where(inside, aperture // np.maximum(2 * n, 1), 0)
    return np.where(inside, WINDOW[shape][np.minimum(index, 127)], 0)


class Window:
    """Parameters of one window and its expected results, as 64-bit lanes
    {delay, weight} indexed by sample, channel and instance."""

    def __init__(self, length, sine, pitch, fnumber=16, shape=0, dead=None, window_id=0):
        self.length = length
        self.sine = sine
        self.pitch = pitch
        self.fnumber = fnumber
        self.shape = shape
        self.window_id = window_id
        self.dead = dead or {128: 0, 64: 0}

        n = np.arange(length, dtype=np.int64)
        self.lanes = np.zeros((length, CHANNELS_PER_SLICE, len(INSTANCES)), dtype=np.uint64)
        for unit, (channels, slice_index) in enumerate(INSTANCES):
            for c in range(CHANNELS_PER_SLICE):
                channel = CHANNELS_PER_SLICE * slice_index + c
                position = element_position(channels, channel, pitch)
                delay = 32 * n + transmit_root(n, position, sine)
                dead_bit = bool((self.dead[channels] >> channel) & 1)
                weight = aperture_weight(n, position, fnumber, shape, dead_bit)
                self.lanes[:, c, unit] = ((delay << 15) | weight).astype(np.uint64)

        # Spot checks of the array root against math.isqrt
        rng = random.Random(length * 7 + pitch)
        for _ in range(200):
            unit = rng.randrange(len(INSTANCES))
            c = rng.randrange(CHANNELS_PER_SLICE)
            sample = rng.randrange(length)
            channels, slice_index = INSTANCES[unit]
            position = element_position(channels, CHANNELS_PER_SLICE * slice_index + c, pitch)
            want = 32 * sample + transmit_root_scalar(sample, position, sine)
            assert int(self.lanes[sample, c, unit]) >> 15 == want

    def describe(self, got, sample, channel):
        """First differing instance, as text."""
        for unit, (have, want) in enumerate(zip(got, self.lanes[sample, channel])):
            if have != want:
                channels, slice_index = INSTANCES[unit]
                return (
                    f"N={channels} slice {slice_index} sample {sample} channel {channel}:"
                    f" delay {int(have) >> 15} weight {int(have) & 0x7FFF},"
                    f" expected delay {int(want) >> 15} weight {int(want) & 0x7FFF}"
                )
        return "no difference"


# ============================================================================
# Helpers
# ============================================================================


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.open.value = 0
    dut.window_id.value = 0
    dut.skip.value = 0
    dut.stop.value = 0
    dut.sine_tx.value = 0
    dut.fnumber.value = 16
    dut.shape.value = 0
    dut.length.value = 256
    dut.pitch.value = 16
    dut.dead_large.value = 0
    dut.dead_small.value = 0
    await reset(dut)


def program(dut, window, skip=False):
    dut.window_id.value = window.window_id
    dut.skip.value = int(skip)
    dut.sine_tx.value = window.sine & 0xFFFF
    dut.fnumber.value = window.fnumber
    dut.shape.value = window.shape
    dut.length.value = window.length
    dut.pitch.value = window.pitch
    dut.dead_large.value = window.dead[128]
    dut.dead_small.value = window.dead[64]


class Checker:
    """Consumes and checks the outputs of one window, cycle by cycle."""

    def __init__(self, dut, window, stop_mode="never", rng=None):
        self.dut = dut
        self.window = window
        self.stop_mode = stop_mode
        self.rng = rng or random.Random(0)
        self.sample = 0
        self.channel = 0
        self.started = False
        self.checked = 0
        self.stopped = 0

    @property
    def done(self):
        return self.sample >= self.window.length

    def due(self, period, slot):
        """True once the head item has reached its deadline slot."""
        if period == IDLE_PERIOD:
            return False
        deadline = self.sample + READ_LAG - 2
        return (period, slot) >= (deadline, self.channel)

    async def cycle(self):
        """Check one cycle at its falling edge and set stop for it."""
        dut = self.dut
        await FallingEdge(dut.clk)
        valid = int(dut.valid.value)
        all_valid = (1 << len(INSTANCES)) - 1
        if valid == 0 or not self.started or self.stop_mode == "latest":
            period, slot = read_time(dut)
        else:
            period, slot = None, None

        if self.done:
            assert valid == 0, f"output after the last sample of the window: {valid:#x}"
            dut.stop.value = 0
            return

        if valid == 0:
            assert not self.due(period, slot), (
                f"sample {self.sample} channel {self.channel} missed slot {self.channel}"
                f" of period {self.sample + READ_LAG - 2}"
            )
            dut.stop.value = 0
            return

        assert valid == all_valid, f"instances out of step: valid {valid:#x}"
        if not self.started:
            assert period >= ISSUE_START, f"first output in period {period}, before {ISSUE_START}"
            self.started = True

        if self.stop_mode == "random":
            stop = self.rng.random() < 0.4
        elif self.stop_mode == "latest":
            stop = not self.due(period, slot)
        else:
            stop = False
        dut.stop.value = int(stop)
        if stop:
            self.stopped += 1
            return

        raw = int(dut.result.value).to_bytes(RESULT_BYTES, "little")
        lanes = np.frombuffer(raw, dtype="<u8")
        status = int(lanes[-1])
        tag_window = (status >> 16) & 3
        tag_sample = (status >> 1) & 0x7FFF
        tag_last = status & 1
        channel = (status >> 18) & 7
        assert not status >> 21, "instances disagree on tag or channel, or lines differ"
        assert tag_window == self.window.window_id, f"tag window {tag_window}"
        assert tag_sample == self.sample, f"tag sample {tag_sample}, expected {self.sample}"
        assert tag_last == int(self.sample == self.window.length - 1), f"last flag at sample {self.sample}"
        assert channel == self.channel, f"channel {channel} at sample {self.sample}, expected {self.channel}"
        got = lanes[:-1]
        if not np.array_equal(got, self.window.lanes[self.sample, self.channel]):
            raise AssertionError(self.window.describe(got, self.sample, self.channel))
        self.checked += 1
        self.channel += 1
        if self.channel == CHANNELS_PER_SLICE:
            self.channel = 0
            self.sample += 1


def read_time(dut):
    value = int(dut.time_base.value)
    return value >> 4, value & 0xF


async def open_window(dut):
    await FallingEdge(dut.clk)
    dut.open.value = 1
    await FallingEdge(dut.clk)
    dut.open.value = 0


async def run_window(dut, window, stop_mode="never", rng=None, tail_periods=4):
    """Open a window, check every output and wait a few idle periods."""
    program(dut, window)
    await open_window(dut)
    checker = Checker(dut, window, stop_mode, rng)
    while not checker.done:
        await checker.cycle()
    for _ in range(tail_periods * 9):
        await checker.cycle()
    assert checker.checked == window.length * CHANNELS_PER_SLICE
    return checker


def random_dead(rng, fraction):
    return {
        channels: sum(1 << g for g in range(channels) if rng.random() < fraction) for channels in (128, 64)
    }


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def steer_45_wide_pitch(dut):
    """Largest pitch at 45 degrees, full window length. The element
    positions are symmetric, so -45 degrees gives the same set of radicands."""
    await start(dut)
    await run_window(dut, Window(16384, SINE_45, 4095, fnumber=8, shape=1))


@cocotb.test()
async def pitch_sweep(dut):
    """Several pitches, sines, F-numbers, shapes and dead masks. F 16 with
    pitches 16 and 64 puts the aperture edge A = 256 n on whole samples."""
    await start(dut)
    rng = random.Random(simulation.seed())
    cases = [
        (2048, 0, 4095, 255, 2),
        (2048, -SINE_45, 16, 8, 3),
        (1024, SINE_45, 100, 8, 1),
        (1024, -SINE_45, 1000, 12, 2),
        (1024, -SINE_45, 4095, 40, 3),
        (1024, 12345, 2047, 20, 0),
        (512, -777, 333, 9, 1),
        (512, 0, 16, 8, 0),
        (512, SINE_45, 16, 16, 1),
        (512, 4000, 64, 16, 2),
    ]
    for index, (length, sine, pitch, fnumber, shape) in enumerate(cases):
        window = Window(
            length, sine, pitch, fnumber, shape, dead=random_dead(rng, 0.2), window_id=index % 4
        )
        await run_window(dut, window)


@cocotb.test()
async def random_stop(dut):
    """Random stop on the output keeps order and values."""
    await start(dut)
    rng = random.Random(simulation.seed() + 1)
    window = Window(768, -SINE_45, 700, fnumber=10, shape=1, dead=random_dead(rng, 0.3), window_id=2)
    checker = await run_window(dut, window, "random", rng)
    assert checker.stopped > 1000


@cocotb.test()
async def latest_consumer(dut):
    """A consumer that takes each delay only in its deadline slot finds it there."""
    await start(dut)
    window = Window(1024, SINE_45, 4095, fnumber=8, shape=3, window_id=1)
    checker = await run_window(dut, window, "latest")
    assert checker.stopped > 0


@cocotb.test()
async def skip_and_reset(dut):
    """A skipped window issues nothing, a reset abandons a window, and a
    window opened in the first cycle after reset runs normally."""
    await start(dut)

    # Skipped window
    window = Window(256, 0, 64, window_id=3)
    program(dut, window, skip=True)
    await open_window(dut)
    for _ in range((256 + READ_LAG + 8) * 9):
        await FallingEdge(dut.clk)
        assert int(dut.valid.value) == 0, "output from a skipped window"

    # Reset in mid-window, with outputs pending under stop
    window = Window(512, SINE_45, 900, fnumber=8, window_id=1)
    program(dut, window)
    await open_window(dut)
    dut.stop.value = 1
    seen = False
    for _ in range((ISSUE_START + 40) * 9):
        await FallingEdge(dut.clk)
        seen |= int(dut.valid.value) != 0
    assert seen, "no output before the reset"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.valid.value) == 0, "valid during reset"
    await FallingEdge(dut.clk)
    dut.stop.value = 0

    # Window opened in the first cycle after reset
    window = Window(512, -SINE_45, 4095, fnumber=8, shape=2, window_id=0)
    program(dut, window)
    dut.open.value = 1
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert read_time(dut)[0] == 0, "harness did not open the window in the first cycle after reset"
    dut.open.value = 0
    checker = Checker(dut, window)
    while not checker.done:
        await checker.cycle()
    assert checker.checked == window.length * CHANNELS_PER_SLICE


# ============================================================================
# Runner
# ============================================================================

TESTS = [
    "steer_45_wide_pitch",
    "pitch_sweep",
    "random_stop",
    "latest_consumer",
    "skip_and_reset",
]


@pytest.fixture(scope="module")
def runner():
    rtl = simulation.RTL
    sources = [
        rtl / "gmb_pkg.sv",
        rtl / "common" / "gmb_sync_fifo.sv",
        rtl / "engine" / "gmb_window_table.sv",
        rtl / "delay" / "gmb_tx_recursion.sv",
        rtl / "delay" / "gmb_aperture_weight.sv",
        rtl / "delay" / "gmb_delay_gen.sv",
        simulation.DV / "unit" / "tb_delay_gen.sv",
    ]
    return simulation.build(TOPLEVEL, sources, name=BUILD_NAME)


@pytest.mark.parametrize("testcase", TESTS)
def test_delay_recursion(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_delay_recursion", testcase=testcase)
