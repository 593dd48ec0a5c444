# ============================================================================
# test_group_windows.py  Group windows of 8- and 16-line banks
# ============================================================================

import random

import cocotb
import pytest

import simulation
from group_window_rules import (
    CHANNELS,
    LINES_PER_GROUP,
    NEGATIVE_BOUND,
    POSITIVE_BOUND,
    GroupWindows,
    window_samples,
)
from test_group_rules import WAKE, constant_requests, tracking_requests
from test_sample_buffer import (
    PERIOD,
    READ_LAG,
    SAMPLE_BITS,
    Bench,
    BufferModel,
    Config,
    check_accepts,
    pack,
    to_signed,
)
from test_sample_buffer import Request as FourLineRequest

TOPLEVEL = "tb_group_windows"
MAX_LINES = 16
WINDOW_SAMPLES = 24

# Line mode code of each group count
LINE_MODE = {1: 0, 2: 1, 4: 2}


class GroupBench(Bench):
    """Bench of the sample buffer with the line mode, the fill flag and one
    window per group."""

    def __init__(self, dut, rng, groups):
        super().__init__(dut, rng)
        self.groups = groups

    async def start(self, config, clock=True):
        self.dut.line_mode.value = LINE_MODE[self.groups]
        self.dut.dly_fill.value = 0
        await super().start(config, clock)

    def drive_requests(self):
        presenting = super().drive_requests()
        if presenting:
            request = self.requests[self.request_index]
            self.dut.dly_int.value = pack(request.delays + [0] * (MAX_LINES - len(request.delays)), 16)
            self.dut.dly_phase.value = pack(request.phases + [0] * (MAX_LINES - len(request.phases)), 6)
            self.dut.dly_fill.value = int(getattr(request, "fill", False))
        return presenting

    def sample_engine(self):
        dut = self.dut
        valid = int(dut.eng_valid.value)
        dut.eng_stop.value = 0
        if valid and (self.previous_transfer or not self.previous_valid):
            self.presented.append(self.cycle)
        if valid:
            windows = int(dut.eng_window.value)
            self.transfers.append(
                {
                    "sample": int(dut.eng_sample.value),
                    "channel": int(dut.eng_channel.value),
                    "window_id": int(dut.eng_window_id.value),
                    "weight": int(dut.eng_weight.value),
                    "fault": int(dut.eng_fault.value),
                    "windows": [
                        [
                            to_signed(windows >> (SAMPLE_BITS * (WINDOW_SAMPLES * g + s)), SAMPLE_BITS)
                            for s in range(WINDOW_SAMPLES)
                        ]
                        for g in range(self.groups)
                    ],
                    "offsets": [(int(dut.eng_tap_offset.value) >> (5 * l)) & 31 for l in range(MAX_LINES)],
                    "phases": [(int(dut.eng_phase.value) >> (6 * l)) & 63 for l in range(MAX_LINES)],
                    "presented": self.presented[-1],
                }
            )
        self.previous_valid = bool(valid)
        self.previous_transfer = bool(valid)


async def run_group_window(dut, groups, requests, seed_offset=0):
    rng = random.Random(simulation.seed() + seed_offset)
    config = Config(rng)
    bench = GroupBench(dut, rng, groups)
    bench.wake_sample = requests[0].sample
    await bench.start(config)
    first_tick = await bench.align()
    length = requests[-1].sample + 1
    bench.open_window(first_tick, 3, length)
    bench.requests = requests
    periods = length + READ_LAG
    end = bench.window_start_cycle + PERIOD * (periods + 2) + 60
    await bench.run(end - bench.cycle)
    check_accepts(bench)
    samples, _ = bench.captured_samples(config, periods)
    return bench, samples


def check_group_transfers(bench, samples, results):
    """Every request leaves once, in its slot, with the reference's fault,
    tap offsets and group windows."""
    assert len(bench.transfers) == len(results), f"{len(bench.transfers)} transfers for {len(results)} requests"
    lines = LINES_PER_GROUP * bench.groups
    checked = 0
    for transfer, expected in zip(bench.transfers, results):
        request = expected.request
        where = f"sample {request.sample} channel {request.channel}"
        assert transfer["sample"] == request.sample, where
        assert transfer["channel"] == request.channel, where
        assert transfer["weight"] == request.weight, where
        scheduled = bench.window_start_cycle + PERIOD * (request.sample + READ_LAG) + request.channel
        assert transfer["presented"] == scheduled, f"{where}: presented {transfer['presented']}, slot {scheduled}"
        assert transfer["fault"] == int(expected.fault), f"{where}: fault {transfer['fault']}, reference {expected.fault}"
        if not expected.issued or expected.fault:
            continue
        assert transfer["offsets"][:lines] == expected.offsets, f"{where}: tap offsets"
        assert transfer["phases"][:lines] == request.phases[:lines], f"{where}: phases"
        for g in range(bench.groups):
            want = window_samples(expected.windows[g], request.channel, samples[request.channel])
            assert transfer["windows"][g] == want, f"{where}: window of group {g}"
        checked += 1
    assert checked > 0, "no unfaulted weighted sample was compared"
    return checked


async def compare(dut, groups, requests, resume=0):
    bench, samples = await run_group_window(dut, groups, requests)
    model = GroupWindows(groups, resume)
    results = [model.step(r) for r in requests]
    check_group_transfers(bench, samples, results)
    assert not bench.access_errors, bench.access_errors[:3]
    assert bench.reads == model.reads, f"{bench.reads} reads, reference {model.reads}"
    return bench, results


def with_phases(rng, requests):
    for request in requests:
        request.phases = [rng.randrange(64) for _ in request.delays]
    return requests


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def fill_before_first_weight(dut):
    """Windows filled from the fill flag, complete at the first weight."""
    rng = random.Random(simulation.seed())
    for groups in (2, 4):
        requests = with_phases(rng, constant_requests(groups, 60, length=120))
        _, results = await compare(dut, groups, requests)
        assert not any(r.fault for r in results if r.issued)


@cocotb.test()
async def positive_bounds(dut):
    """The bound of each line mode without a fault, one sample beyond it
    faulted, in every turn phase of the eight channels."""
    rng = random.Random(simulation.seed() + 1)
    for groups in (2, 4):
        for relative, faults in ((POSITIVE_BOUND[groups], False), (POSITIVE_BOUND[groups] + 1, True)):
            requests = with_phases(rng, constant_requests(groups, relative, groups - 1, length=120))
            _, results = await compare(dut, groups, requests)
            assert any(r.fault for r in results if r.issued) == faults


@cocotb.test()
async def negative_bound(dut):
    rng = random.Random(simulation.seed() + 2)
    for groups in (2, 4):
        requests = with_phases(rng, constant_requests(groups, NEGATIVE_BOUND, length=120))
        _, results = await compare(dut, groups, requests)
        assert not any(r.fault for r in results if r.issued)


@cocotb.test()
async def next_word_and_turns(dut):
    """Tracking delays with a group spread, advances in every turn phase."""
    rng = random.Random(simulation.seed() + 3)
    for groups in (2, 4):
        requests = with_phases(rng, tracking_requests(rng, groups, length=160))
        _, results = await compare(dut, groups, requests)
        assert not any(r.fault for r in results if r.issued)


@cocotb.test()
async def refill_after_late_request(dut):
    rng = random.Random(simulation.seed() + 4)
    for groups in (2, 4):
        requests = with_phases(rng, constant_requests(groups, POSITIVE_BOUND[groups], length=120))
        target = next(r for r in requests if r.sample == WAKE + 60 and r.channel == 3)
        target.late_by = 4
        await compare(dut, groups, requests)


@cocotb.test()
async def four_line_mode(dut):
    """A four-line bank on the 16-line build follows the released rules
    with group 0 alone."""
    rng = random.Random(simulation.seed() + 5)
    requests = []
    for n in range(WAKE, WAKE + 120):
        for c in range(CHANNELS):
            low = n + 100
            delays = [low + rng.randrange(13) for _ in range(LINES_PER_GROUP)]
            weight = rng.randrange(1, 1 << 15) if n >= WAKE + 16 else 0
            requests.append(FourLineRequest(n, c, delays, [rng.randrange(64) for _ in delays], weight))
    bench, samples = await run_group_window(dut, 1, requests)
    model = BufferModel(samples)
    results = [model.step(r) for r in requests]
    assert len(bench.transfers) == len(results)
    for transfer, expected in zip(bench.transfers, results):
        assert transfer["fault"] == int(expected.fault)
        if expected.window is None or expected.fault:
            continue
        want = [to_signed(expected.window >> (SAMPLE_BITS * s), SAMPLE_BITS) for s in range(WINDOW_SAMPLES)]
        assert transfer["windows"][0] == want
        assert transfer["offsets"][:LINES_PER_GROUP] == expected.offsets


# ============================================================================
# Runner
# ============================================================================

TESTS = [
    "fill_before_first_weight",
    "positive_bounds",
    "negative_bound",
    "next_word_and_turns",
    "refill_after_late_request",
    "four_line_mode",
]


@pytest.fixture(scope="module")
def runner():
    sources = simulation.read_file_list(simulation.RTL / "sim_models.f") + [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "common" / "gmb_ram_1rw.sv",
        simulation.RTL / "common" / "gmb_sync_fifo.sv",
        simulation.RTL / "common" / "gmb_clock_gate.sv",
        simulation.RTL / "ingress" / "gmb_ingress_front.sv",
        simulation.RTL / "ingress" / "gmb_ingress_lane.sv",
        simulation.RTL / "buffer" / "gmb_group_windows.sv",
        simulation.RTL / "buffer" / "gmb_read_address.sv",
        simulation.RTL / "buffer" / "gmb_read_base.sv",
        simulation.RTL / "buffer" / "gmb_read_issue.sv",
        simulation.RTL / "buffer" / "gmb_read_scheduler.sv",
        simulation.RTL / "buffer" / "gmb_sample_buffer.sv",
        simulation.DV / "unit" / "tb_group_windows.sv",
    ]
    return simulation.build(TOPLEVEL, sources, name="group_windows")


@pytest.mark.parametrize("testcase", TESTS)
def test_group_windows(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_group_windows", testcase=testcase)
