# ============================================================================
# test_line_engine.py  Line engines and slice accumulator arithmetic
# ============================================================================

import math
import random
import subprocess
import sys
from collections import deque
from fractions import Fraction

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import simulation

TOPLEVEL = "tb_line_engine"
BUILD_NAME = "compute_engine"

CHANNELS_PER_SLICE = 8
NUM_LINES = 4
WINDOW_SAMPLES = 24
SAMPLE_BITS = 14
PARTIAL_BITS = 22
MAX_TAP_OFFSET = 20

# ============================================================================
# Reference, written from the specification
# ============================================================================


def lagrange(f):
    return (
        -f * (f - 1) * (f - 2) / 6,
        (f + 1) * (f - 1) * (f - 2) / 2,
        -(f + 1) * f * (f - 2) / 2,
        (f + 1) * f * (f - 1) / 6,
    )


COEFF = [[math.floor(16384 * value + Fraction(1, 2)) for value in lagrange(Fraction(phase, 64))] for phase in range(64)]


def contribution(samples, offset, phase, weight):
    """z of one channel-line from the 24 window samples."""
    acc = sum(COEFF[phase][k] * samples[offset + k] for k in range(4))
    y = (acc + 8192) >> 14
    assert -10240 <= y <= 10240
    return (y * weight + 1024) >> 11


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


class Transfer:
    def __init__(self, rng, sample, channel, window_id, last, zero_weight, extremes):
        self.sample = sample
        self.channel = channel
        self.window_id = window_id
        self.last = last
        if extremes:
            self.samples = [rng.choice((-8192, 8191)) for _ in range(WINDOW_SAMPLES)]
        else:
            self.samples = [rng.randrange(-8192, 8192) for _ in range(WINDOW_SAMPLES)]
        self.offsets = [rng.randrange(MAX_TAP_OFFSET + 1) for _ in range(NUM_LINES)]
        self.phases = [rng.randrange(64) for _ in range(NUM_LINES)]
        if zero_weight:
            self.weight = 0
        else:
            self.weight = rng.choice((1, 32767, rng.randrange(1, 32768)))

    @property
    def tag(self):
        return (self.window_id << 16) | (self.sample << 1) | int(self.last)

    def window_bits(self):
        word = 0
        for index, value in enumerate(self.samples):
            word |= (value & 0x3FFF) << (SAMPLE_BITS * index)
        return word

    def z(self, line):
        return contribution(self.samples, self.offsets[line], self.phases[line], self.weight)


# ============================================================================
# Helpers
# ============================================================================


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("abandon", "valid", "tag", "channel", "window", "tap_offset", "phase", "weight", "acc_stop"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def drive(dut, transfer):
    dut.valid.value = 1
    dut.tag.value = transfer.tag
    dut.channel.value = transfer.channel
    dut.window.value = transfer.window_bits()
    dut.tap_offset.value = sum(offset << (5 * line) for line, offset in enumerate(transfer.offsets))
    dut.phase.value = sum(phase << (6 * line) for line, phase in enumerate(transfer.phases))
    dut.weight.value = transfer.weight


async def fill_under_stop(dut, rng):
    """Fill the engines and the accumulator queue under the cascade stop,
    leaving a transfer offered and held."""
    pending = deque(Transfer(rng, index // 8, index % 8, 0, False, False, False) for index in range(40))
    held = False
    for _ in range(60):
        await FallingEdge(dut.clk)
        dut.acc_stop.value = 1
        if not held:
            if pending:
                drive(dut, pending.popleft())
            else:
                dut.valid.value = 0
        held = bool(int(dut.stop.value))
    assert held and int(dut.acc_full.value) == 1, "engines and accumulator not full"
    for line in range(NUM_LINES):
        assert int(dut.line_valid[line].value) == 1, f"engine {line} holds no output"
    assert int(dut.acc_valid.value) == 1, "accumulator holds no partial"


def check_empty(dut, when):
    for line in range(NUM_LINES):
        assert int(dut.line_stop[line].value) == 0, f"{when}: engine {line} stop high"
        assert int(dut.line_valid[line].value) == 0, f"{when}: engine {line} valid high"
    assert int(dut.acc_full.value) == 0, f"{when}: accumulator stop high"
    assert int(dut.acc_valid.value) == 0, f"{when}: partial valid"
    assert int(dut.issue_count.value) == 0, f"{when}: issue count {int(dut.issue_count.value)}"


async def run_samples(dut, rng, samples, zero_fraction, gap_fraction, stop_fraction, extremes=False):
    """Stream samples of eight channels and check every partial."""
    pending = deque()
    expected = deque()
    for sample in range(samples):
        zero_sample = rng.random() < 0.1
        partials = [0] * NUM_LINES
        issued = 0
        for channel in range(CHANNELS_PER_SLICE):
            zero = zero_sample or rng.random() < zero_fraction
            transfer = Transfer(rng, sample, channel, sample % 4, sample == samples - 1, zero, extremes)
            pending.append(transfer)
            if transfer.weight:
                issued += NUM_LINES
                for line in range(NUM_LINES):
                    partials[line] += transfer.z(line)
        expected.append((pending[-1].tag, partials, issued))

    issue_total = 0
    issue_expected = sum(item[2] for item in expected)
    received = 0
    cycles = 0
    held = False
    offered = False
    while received < samples:
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < samples * CHANNELS_PER_SLICE * 20, "no progress"
        issue_total += int(dut.issue_count.value)

        # Partial taken at the next edge when valid and not stopped
        acc_stop = rng.random() < stop_fraction
        dut.acc_stop.value = int(acc_stop)
        if int(dut.acc_valid.value) and not acc_stop:
            tag, partials, _ = expected.popleft()
            assert int(dut.acc_tag.value) == tag, f"sample {received}: tag {int(dut.acc_tag.value):#x}, expected {tag:#x}"
            word = int(dut.acc_partial.value)
            for line in range(NUM_LINES):
                got = to_signed((word >> (PARTIAL_BITS * line)) & ((1 << PARTIAL_BITS) - 1), PARTIAL_BITS)
                assert got == partials[line], f"sample {received} line {line}: partial {got}, expected {partials[line]}"
            received += 1

        # A transfer offered in the last cycle under stop is offered again
        if not held:
            offered = bool(pending) and rng.random() >= gap_fraction
            if offered:
                drive(dut, pending.popleft())
            else:
                dut.valid.value = 0
        held = offered and bool(int(dut.stop.value))

    dut.valid.value = 0
    dut.acc_stop.value = 0
    for _ in range(12):
        await FallingEdge(dut.clk)
        issue_total += int(dut.issue_count.value)
        assert int(dut.acc_valid.value) == 0, "partial after the last sample"
    assert issue_total == issue_expected, f"issued {issue_total}, expected {issue_expected}"
    return issue_total


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def arithmetic(dut):
    """Random samples, taps, phases and weights with no stop."""
    await start(dut)
    rng = random.Random(simulation.seed())
    await run_samples(dut, rng, 300, zero_fraction=0.3, gap_fraction=1 / 9, stop_fraction=0)


@cocotb.test()
async def extremes(dut):
    """Full-scale samples and weights, every channel issued."""
    await start(dut)
    rng = random.Random(simulation.seed() + 1)
    await run_samples(dut, rng, 200, zero_fraction=0, gap_fraction=0, stop_fraction=0, extremes=True)


@cocotb.test()
async def backpressure(dut):
    """Stop from the cascade side and gaps from the scheduler side."""
    await start(dut)
    rng = random.Random(simulation.seed() + 2)
    await run_samples(dut, rng, 300, zero_fraction=0.5, gap_fraction=0.3, stop_fraction=0.6)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with samples in flight, then a clean run from the first cycle."""
    await start(dut)
    rng = random.Random(simulation.seed() + 3)
    for index in range(12):
        await FallingEdge(dut.clk)
        drive(dut, Transfer(rng, index // 8, index % 8, 0, False, False, False))
        dut.acc_stop.value = 1
    dut.rst_n.value = 0
    dut.valid.value = 0
    dut.acc_stop.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.acc_valid.value) == 0, "partial valid in reset"
    dut.rst_n.value = 1
    await run_samples(dut, rng, 50, zero_fraction=0.3, gap_fraction=0, stop_fraction=0.2)


@cocotb.test()
async def reset_handshake_quiet(dut):
    """Reset with the engines and the accumulator full under stop, the
    scheduler side still offering and the cascade side free. From the first
    edge of the reset every valid and every stop of the engines and the
    accumulator is low, no offered transfer is taken, and a clean run
    follows."""
    await start(dut)
    rng = random.Random(simulation.seed() + 4)
    await fill_under_stop(dut, rng)

    # Reset with the transfer still offered and the cascade stop low
    dut.rst_n.value = 0
    dut.acc_stop.value = 0
    for edge in range(1, 4):
        await FallingEdge(dut.clk)
        check_empty(dut, f"edge {edge} of reset")

    # Nothing offered in reset comes out after it
    dut.valid.value = 0
    dut.rst_n.value = 1
    for _ in range(12):
        await FallingEdge(dut.clk)
        assert int(dut.line_valid[0].value) == 0, "a transfer offered in reset was taken"
        assert int(dut.acc_valid.value) == 0, "partial of a transfer offered in reset"
        assert int(dut.issue_count.value) == 0, "issue counted for a transfer offered in reset"
    await run_samples(dut, rng, 50, zero_fraction=0.3, gap_fraction=0.1, stop_fraction=0.3)


@cocotb.test()
async def abandon_with_stop_held(dut):
    """A one-cycle pipeline reset from a register, as an abandonment gives,
    with the engines and the accumulator full and the cascade stop held
    throughout. The edge that ends the reset empties them, nothing offered
    before it is taken, and a clean run follows."""
    await start(dut)
    rng = random.Random(simulation.seed() + 5)
    await fill_under_stop(dut, rng)

    # Abandon for one cycle, which the register turns into a reset from
    # the next edge to the one after
    dut.abandon.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.pipe_rst_n.value) == 0, "no pipeline reset after the abandon"
    assert int(dut.stop.value) == 1, "stop released in the cycle of reset"
    dut.abandon.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.pipe_rst_n.value) == 1, "pipeline reset longer than one cycle"
    check_empty(dut, "edge after the reset")

    # Stop still held, with the offer withdrawn as the buffer withdraws it
    dut.valid.value = 0
    for cycle in range(12):
        await FallingEdge(dut.clk)
        check_empty(dut, f"cycle {cycle} after the reset")
    await run_samples(dut, rng, 50, zero_fraction=0.3, gap_fraction=0.1, stop_fraction=0.3)


# ============================================================================
# Runner
# ============================================================================

TESTS = ["arithmetic", "extremes", "backpressure", "reset_in_traffic", "reset_handshake_quiet", "abandon_with_stop_held"]


@pytest.fixture(scope="module")
def runner():
    sources = simulation.read_file_list(simulation.DV / "unit" / "tb_line_engine.f")
    return simulation.build(TOPLEVEL, sources, name=BUILD_NAME)


@pytest.mark.parametrize("testcase", TESTS)
def test_line_engine(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_line_engine", testcase=testcase)


def test_tables_current():
    """The committed tables equal a fresh run of their generator."""
    script = simulation.RTL / "gen" / "gen_tables.py"
    result = subprocess.run([sys.executable, str(script), "--check"], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
