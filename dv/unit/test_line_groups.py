# ============================================================================
# test_line_groups.py  Sixteen line engines and group tokens of the accumulator
# ============================================================================

import math
import random
from collections import deque
from fractions import Fraction

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import simulation

TOPLEVEL = "tb_line_groups"
BUILD_NAME = "compute_groups"

CHANNELS_PER_SLICE = 8
LINES_PER_GROUP = 4
MAX_GROUPS = 4
WINDOW_SAMPLES = 24
SAMPLE_BITS = 14
PARTIAL_BITS = 22
MAX_TAP_OFFSET = 20
WINDOW_BITS = WINDOW_SAMPLES * SAMPLE_BITS

# Line mode code and group count of each bank
LINE_MODES = {4: 0, 8: 1, 16: 2}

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
    """z of one channel-line from the 24 samples of its group window."""
    acc = sum(COEFF[phase][k] * samples[offset + k] for k in range(4))
    y = (acc + 8192) >> 14
    assert -10240 <= y <= 10240
    return (y * weight + 1024) >> 11


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


class Transfer:
    """One channel sample with a window per group and a delay per line."""

    def __init__(self, rng, sample, channel, window_id, last, zero_weight):
        self.sample = sample
        self.channel = channel
        self.window_id = window_id
        self.last = last
        self.windows = [[rng.randrange(-8192, 8192) for _ in range(WINDOW_SAMPLES)] for _ in range(MAX_GROUPS)]
        self.offsets = [rng.randrange(MAX_TAP_OFFSET + 1) for _ in range(LINES_PER_GROUP * MAX_GROUPS)]
        self.phases = [rng.randrange(64) for _ in range(LINES_PER_GROUP * MAX_GROUPS)]
        self.weight = 0 if zero_weight else rng.choice((1, 32767, rng.randrange(1, 32768)))

    @property
    def tag(self):
        return (self.window_id << 16) | (self.sample << 1) | int(self.last)

    def window_bits(self):
        word = 0
        for group, samples in enumerate(self.windows):
            for index, value in enumerate(samples):
                word |= (value & 0x3FFF) << (WINDOW_BITS * group + SAMPLE_BITS * index)
        return word

    def z(self, line):
        group = line // LINES_PER_GROUP
        return contribution(self.windows[group], self.offsets[line], self.phases[line], self.weight)


def expected_tokens(transfers, lines):
    """Group tokens in the order of sample, then group, with their issue count."""
    tokens = []
    issued = 0
    for start in range(0, len(transfers), CHANNELS_PER_SLICE):
        sample = transfers[start : start + CHANNELS_PER_SLICE]
        partials = [0] * lines
        for transfer in sample:
            if transfer.weight:
                issued += lines
                for line in range(lines):
                    partials[line] += transfer.z(line)
        for group in range(lines // LINES_PER_GROUP):
            tokens.append((sample[-1].tag, group, partials[LINES_PER_GROUP * group : LINES_PER_GROUP * (group + 1)]))
    return tokens, issued


# ============================================================================
# Helpers
# ============================================================================


async def start(dut, lines):
    """Reset, then a wake with the line mode and the clocks of the groups in use."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("valid", "tag", "channel", "window", "tap_offset", "phase", "weight", "acc_stop", "wake"):
        getattr(dut, name).value = 0
    dut.line_mode.value = LINE_MODES[lines]
    dut.group_en.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await wake(dut, lines)


async def wake(dut, lines):
    groups = lines // LINES_PER_GROUP
    dut.group_en.value = (1 << groups) - 1
    dut.line_mode.value = LINE_MODES[lines]
    dut.wake.value = 1
    await FallingEdge(dut.clk)
    dut.wake.value = 0


def drive(dut, transfer):
    dut.valid.value = 1
    dut.tag.value = transfer.tag
    dut.channel.value = transfer.channel
    dut.window.value = transfer.window_bits()
    dut.tap_offset.value = sum(offset << (5 * line) for line, offset in enumerate(transfer.offsets))
    dut.phase.value = sum(phase << (6 * line) for line, phase in enumerate(transfer.phases))
    dut.weight.value = transfer.weight


def group_edges(dut):
    word = int(dut.group_edges.value)
    return [(word >> (16 * group)) & 0xFFFF for group in range(MAX_GROUPS)]


def make_transfers(rng, samples, zero_fraction, window_id=1):
    transfers = []
    for sample in range(samples):
        zero_sample = rng.random() < 0.1
        for channel in range(CHANNELS_PER_SLICE):
            zero = zero_sample or rng.random() < zero_fraction
            transfers.append(Transfer(rng, sample, channel, window_id, sample == samples - 1, zero))
    return transfers


async def run_samples(dut, rng, lines, transfers, gap_fraction, stop_fraction):
    """Stream the transfers and compare every group token."""
    pending = deque(transfers)
    tokens, issue_expected = expected_tokens(transfers, lines)
    expected = deque(tokens)
    issue_total = 0
    cycles = 0
    stopped = 0
    held = False
    offered = False
    while expected:
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < len(transfers) * 40, "no progress"
        issue_total += int(dut.issue_count.value)

        acc_stop = rng.random() < stop_fraction
        dut.acc_stop.value = int(acc_stop)
        if int(dut.acc_valid.value) and not acc_stop:
            tag, group, partials = expected.popleft()
            got_tag = int(dut.acc_tag.value)
            got_group = int(dut.acc_group.value)
            assert (got_tag, got_group) == (tag, group), f"token {got_tag:#x} group {got_group}, expected {tag:#x} group {group}"
            word = int(dut.acc_partial.value)
            for line in range(LINES_PER_GROUP):
                got = to_signed((word >> (PARTIAL_BITS * line)) & ((1 << PARTIAL_BITS) - 1), PARTIAL_BITS)
                want = partials[line]
                assert got == want, f"tag {tag:#x} line {LINES_PER_GROUP * group + line}: partial {got}, expected {want}"

        if not held:
            offered = bool(pending) and rng.random() >= gap_fraction
            if offered:
                drive(dut, pending.popleft())
            else:
                dut.valid.value = 0
        held = offered and bool(int(dut.stop.value))
        stopped += int(held)

    dut.valid.value = 0
    dut.acc_stop.value = 0
    for _ in range(12):
        await FallingEdge(dut.clk)
        issue_total += int(dut.issue_count.value)
        assert int(dut.acc_valid.value) == 0, "group token after the last sample"
    assert issue_total == issue_expected, f"issued {issue_total}, expected {issue_expected}"
    return stopped


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def eight_lines(dut):
    """Two group tokens per sample, groups 2 and 3 never clocked."""
    await start(dut, 8)
    rng = random.Random(simulation.seed() + 10)
    await run_samples(dut, rng, 8, make_transfers(rng, 200, 0.3), gap_fraction=1 / 9, stop_fraction=0)
    edges = group_edges(dut)
    assert edges[2] == 0 and edges[3] == 0, f"groups 2 and 3 took {edges[2]} and {edges[3]} edges"


@cocotb.test()
async def sixteen_lines(dut):
    """Four group tokens per sample at the pace of one transfer per cycle."""
    await start(dut, 16)
    rng = random.Random(simulation.seed() + 11)
    await run_samples(dut, rng, 16, make_transfers(rng, 200, 0.3), gap_fraction=0, stop_fraction=0)


@cocotb.test()
async def sixteen_lines_backpressure(dut):
    """Stop on the group tokens and gaps in the transfers fill every queue."""
    await start(dut, 16)
    rng = random.Random(simulation.seed() + 12)
    stopped = await run_samples(dut, rng, 16, make_transfers(rng, 200, 0.5), gap_fraction=0.2, stop_fraction=0.7)
    assert stopped > 0, "the queues never filled, so the engines never stopped"


@cocotb.test()
async def four_lines_unclocked_groups(dut):
    """A four-line window gives one token per sample and clocks no other group."""
    await start(dut, 4)
    rng = random.Random(simulation.seed() + 13)
    await run_samples(dut, rng, 4, make_transfers(rng, 100, 0.3), gap_fraction=0, stop_fraction=0.3)
    edges = group_edges(dut)
    assert edges[1:] == [0, 0, 0], f"groups 1 to 3 took {edges[1:]} edges"


@cocotb.test()
async def mode_change(dut):
    """Windows of 16, 4 and 8 lines back to back, each from its own wake."""
    await start(dut, 16)
    rng = random.Random(simulation.seed() + 14)
    for index, lines in enumerate((16, 4, 8)):
        if index:
            await wake(dut, lines)
        await run_samples(dut, rng, lines, make_transfers(rng, 60, 0.3, window_id=index), gap_fraction=0.1, stop_fraction=0.4)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with group tokens queued under stop, then a clean run."""
    await start(dut, 16)
    rng = random.Random(simulation.seed() + 15)
    for transfer in make_transfers(rng, 3, 0)[:20]:
        await FallingEdge(dut.clk)
        drive(dut, transfer)
        dut.acc_stop.value = 1
    dut.rst_n.value = 0
    dut.valid.value = 0
    dut.acc_stop.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.acc_valid.value) == 0, "group token valid in reset"
    dut.rst_n.value = 1
    await wake(dut, 16)
    await run_samples(dut, rng, 16, make_transfers(rng, 50, 0.3), gap_fraction=0, stop_fraction=0.2)


# ============================================================================
# Runner
# ============================================================================

TESTS = ["eight_lines", "sixteen_lines", "sixteen_lines_backpressure", "four_lines_unclocked_groups", "mode_change", "reset_in_traffic"]


@pytest.fixture(scope="module")
def runner():
    rtl = simulation.RTL
    sources = [
        rtl / "gmb_pkg.sv",
        rtl / "common" / "gmb_sync_fifo.sv",
        rtl / "common" / "gmb_clock_gate.sv",
        rtl / "engine" / "gmb_coeff_table.sv",
        rtl / "engine" / "gmb_line_engine.sv",
        rtl / "engine" / "gmb_slice_acc.sv",
        simulation.DV / "unit" / "tb_line_groups.sv",
    ]
    return simulation.build(TOPLEVEL, sources, name=BUILD_NAME)


@pytest.mark.parametrize("testcase", TESTS)
def test_line_groups(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_line_groups", testcase=testcase)
