# ============================================================================
# test_iq_lanes.py  Both IQ demodulator lanes against the reference model
# ============================================================================

import random
from collections import defaultdict
from dataclasses import dataclass, field

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import simulation
from model.iq import IqSettings, demodulate, lowpass

TOPLEVEL = "tb_iq_lanes"
WATCHDOG_CYCLES = 200_000
LANES = 2
LANE_RECORDS = 8
PERIOD = 9
DRAIN = 120

# Lane fields, packed as lane_fields_t: compound, diverging, contrib (4),
# lines (5), incomplete, stored, most significant first
FIELD_WIDTHS = [("compound", 1), ("diverging", 1), ("contrib", 4), ("lines", 5), ("incomplete", 1), ("stored", 1)]
INCOMPLETE_BIT = 1

HEADER_WIDTHS = {"window": 2, "frame": 16, "tx_index": 12, "overlap": 1, "direction": 16, "angle": 16}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_fields(values):
    word = 0
    for name, width in FIELD_WIDTHS:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def pack_table(table):
    word = 0
    for index, value in enumerate(table):
        word |= (int(value) & 0x3FFFF) << (18 * index)
    return word


# ============================================================================
# Stimulus and expected outputs
# ============================================================================


@dataclass
class Record:
    lane: int
    record: int
    number: int
    settings: IqSettings
    values: list
    header: dict
    fields: dict
    last_fields: dict
    status: int = 0
    last_status: int = 0
    expected: list = field(default_factory=list)

    @property
    def length(self):
        return len(self.values)


def make_record(rng, lane, record, number, settings, length, lines):
    bits = rng.choice([14, 20, 24])
    values = [rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1)) for _ in range(length)]
    header = {name: rng.getrandbits(width) for name, width in HEADER_WIDTHS.items()}
    fields = {"compound": rng.getrandbits(1), "diverging": rng.getrandbits(1), "contrib": rng.randrange(1, 9),
              "lines": lines, "incomplete": 0, "stored": rng.getrandbits(1)}
    last_fields = dict(fields, incomplete=rng.getrandbits(1))
    return Record(lane, record, number, settings, values, header, fields, last_fields,
                  status=rng.choice([0, 1, 2]), last_status=rng.choice([0, 1, 2, 0x41]))


def expected_outputs(plan, tables):
    """Tokens a lane hands on for one record, in order, from the model."""
    if not plan.settings.iq:
        return [dict(open=int(n == 0), data=1, last=int(n == plan.length - 1), value=v, value_q=0, saturated=0)
                for n, v in enumerate(plan.values)]
    line = demodulate(plan.values, tables[plan.settings.bank], plan.settings.decim, plan.settings.phase_inc)
    tokens = [dict(open=1, data=0, last=0)]
    for m in range(line.outputs):
        tokens.append(dict(open=0, data=1, last=int(m == line.outputs - 1), value=int(line.i[m]),
                           value_q=int(line.q[m]), saturated=int(line.saturated_i[m] or line.saturated_q[m])))
    plan.ops = line.ops
    plan.saturations = line.saturations
    return tokens


# ============================================================================
# Environment
# ============================================================================


class Env:
    def __init__(self, dut, tables):
        self.dut = dut
        self.tables = tables
        self.cycle = 0
        self.received = defaultdict(list)
        self.ops_seen = 0
        self.sat_seen = 0
        self.holds = []
        self.edges = Counter3()
        self.in_reset = True
        self.reset_edges = Counter3()
        self.pending_tables = None

    async def start(self):
        dut = self.dut
        for lane in range(LANES):
            self.idle(lane)
        dut.coeff0.value = pack_table(self.tables[0])
        dut.coeff1.value = pack_table(self.tables[1])
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        for name, handle in (("lane1", dut.u_lane1.lane_clk), ("lane1_iq", dut.u_lane1.iq_clk),
                             ("lane0_upper", dut.u_lane0.u_filter.g_upper_clock.upper_clk),
                             ("lane1_upper", dut.u_lane1.u_filter.g_upper_clock.upper_clk)):
            cocotb.start_soon(self.count(name, handle))
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.in_reset = False

    async def count(self, name, handle):
        while True:
            await RisingEdge(handle)
            if self.in_reset:
                self.reset_edges[name] += 1
            else:
                self.edges[name] += 1

    def idle(self, lane):
        getattr(self.dut, f"in{lane}_valid").value = 0

    def drive(self, lane, plan, n):
        dut = self.dut
        prefix = f"in{lane}_"
        first, last = n == 0, n == plan.length - 1
        values = {"valid": 1, "record": plan.record, "first": int(first), "last": int(last), "sample": n,
                  "value": plan.values[n] & 0xFFFFFF, "iq": int(plan.settings.iq), "decim": plan.settings.decim,
                  "phase_inc": plan.settings.phase_inc, "format16": int(plan.settings.format16),
                  "bank": plan.settings.bank, "number": plan.number, "length": plan.length,
                  "status": plan.last_status if last else plan.status,
                  "fields": pack_fields(plan.last_fields if last else plan.fields)}
        values.update(plan.header)
        for name, value in values.items():
            getattr(dut, prefix + name).value = value

    async def step(self, tokens, reset=False):
        """One cycle with a token per lane, given as (plan, n) or None."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "watchdog: cycle limit reached"
        dut.rst_n.value = 0 if reset else 1
        if self.pending_tables is not None:
            self.tables = self.pending_tables
            dut.coeff0.value = pack_table(self.tables[0])
            dut.coeff1.value = pack_table(self.tables[1])
            self.pending_tables = None
        for lane in range(LANES):
            token = tokens[lane] if tokens else None
            if token is None:
                self.idle(lane)
            else:
                self.drive(lane, *token)
        await ReadOnly()
        self.in_reset = reset
        self.sample()

    def sample(self):
        dut = self.dut
        ops = int(dut.ops_increment.value)
        saturations = int(dut.sat_increment.value)
        assert ops <= 16 and saturations <= 20, f"cycle {self.cycle}: counts {ops} and {saturations}"
        self.ops_seen += ops
        self.sat_seen += saturations
        self.holds.append(int(dut.bank_hold.value))
        for lane in range(LANES):
            prefix = f"out{lane}_"
            if not int(getattr(dut, prefix + "valid").value):
                continue
            token = {name: int(getattr(dut, prefix + name).value) for name in ("record", "open", "data", "last")}
            if token["data"]:
                token["value"] = signed(int(getattr(dut, prefix + "value").value), 24)
                token["value_q"] = signed(int(getattr(dut, prefix + "value_q").value), 24)
                token["saturated"] = int(getattr(dut, prefix + "saturated").value)
            token["number"] = int(getattr(dut, prefix + "number").value)
            token["fields"] = int(getattr(dut, prefix + "fields").value)
            token["status"] = int(getattr(dut, prefix + "status").value)
            token["cycle"] = self.cycle
            self.received[(lane, token["record"])].append(token)

    async def idle_cycles(self, count):
        for _ in range(count):
            await self.step(None)

    def check(self, plans):
        """Every record's tokens in order, with its header fields and counts."""
        ops = sum(getattr(plan, "ops", 0) for plan in plans)
        saturations = sum(getattr(plan, "saturations", 0) for plan in plans)
        for plan in plans:
            got = self.received.pop((plan.lane, plan.record))
            want = plan.expected
            where = f"lane {plan.lane} record {plan.record} (line {plan.number})"
            assert len(got) >= len(want), f"{where}: {len(got)} tokens, want {len(want)}"
            got, rest = got[:len(want)], got[len(want):]
            if rest:
                self.received[(plan.lane, plan.record)] = rest
            for index, (token, expect) in enumerate(zip(got, want)):
                for name, value in expect.items():
                    assert token[name] == value, f"{where}, token {index}: {name} {token[name]}, want {value}"
            opened, closed = got[0], got[-1]
            assert opened["number"] == plan.number, f"{where}: number {opened['number']}"
            assert opened["fields"] == pack_fields(plan.fields), f"{where}: fields {opened['fields']:#x}"
            assert closed["fields"] == pack_fields(plan.last_fields), f"{where}: last fields {closed['fields']:#x}"
            assert closed["status"] == plan.last_status, f"{where}: status {closed['status']}"
        assert not any(self.received.values()), f"tokens left over: {dict(self.received)}"
        assert self.ops_seen == ops, f"{self.ops_seen} operations counted, model {ops}"
        assert self.sat_seen == saturations, f"{self.sat_seen} saturations counted, model {saturations}"
        self.ops_seen = 0
        self.sat_seen = 0


class Counter3(defaultdict):
    def __init__(self):
        super().__init__(int)


def lockstep(plans_by_lane):
    """Cycles of a window: per sample, one token of each lane's records in turn, both lanes together."""
    length = plans_by_lane[0][0].length
    steps = []
    for n in range(length):
        count = max(len(plans) for plans in plans_by_lane)
        for index in range(count):
            steps.append([(plans[index], n) if index < len(plans) else None for plans in plans_by_lane])
        steps.extend([None] * (PERIOD - count))
    return steps


async def start(dut, tables):
    env = Env(dut, tables)
    await env.start()
    return env


def window_plans(rng, lines, settings, length, tables):
    plans = [[], []]
    for line in range(lines):
        plan = make_record(rng, line % 2, line >> 1, line, settings, length, lines)
        plan.expected = expected_outputs(plan, tables)
        plans[line % 2].append(plan)
    return plans


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def sixteen_lines_lockstep(dut):
    """Sixteen IQ lines at D = 2, 4 and 8, eight records per lane, line pairs in one cycle."""
    rng = random.Random(simulation.seed() + 31)
    tables = (lowpass(1, 0.2), lowpass(2, 0.1))
    env = await start(dut, tables)
    for decim, bank in ((1, 0), (2, 1), (3, 0)):
        tables = (lowpass(decim, 0.2), lowpass(decim, 0.15))
        env.pending_tables = tables
        await env.step(None)
        settings = IqSettings(iq=True, decim=decim, phase_inc=rng.randrange(1 << 16), bank=bank)
        plans = window_plans(rng, 16, settings, 256, tables)
        for tokens in lockstep(plans):
            await env.step(tokens)
        await env.idle_cycles(DRAIN)
        env.check(plans[0] + plans[1])
    assert env.edges["lane1_upper"] > 0, "records 6 and 7 of lane 1 gave their accumulators no edge"


@cocotb.test()
async def eight_lines_at_d1(dut):
    """Eight IQ lines at D = 1, four records per lane, and an RF window of eight lines."""
    rng = random.Random(simulation.seed() + 32)
    tables = (lowpass(0, 0.3), lowpass(0, 0.2))
    env = await start(dut, tables)
    settings = IqSettings(iq=True, decim=0, phase_inc=rng.randrange(1 << 16), bank=1)
    plans = window_plans(rng, 8, settings, 264, tables)
    for tokens in lockstep(plans):
        await env.step(tokens)
    await env.idle_cycles(DRAIN)
    env.check(plans[0] + plans[1])

    plans = window_plans(rng, 8, IqSettings(iq=False, bank=0), 256, tables)
    for tokens in lockstep(plans):
        await env.step(tokens)
    await env.idle_cycles(DRAIN)
    env.check(plans[0] + plans[1])


@cocotb.test()
async def four_line_bank_on_lane_0(dut):
    """Six records on lane 0 alone: lane 1 and the accumulators of records 6 and 7 take no edge."""
    rng = random.Random(simulation.seed() + 33)
    tables = (lowpass(1, 0.2), lowpass(0, 0.3))
    env = await start(dut, tables)
    plans = []
    for record in range(6):
        iq = record != 2
        settings = IqSettings(iq=iq, decim=1 if record % 2 else 0, phase_inc=rng.randrange(1 << 16),
                              bank=record % 2)
        plan = make_record(rng, 0, record, record % 4, settings, 256, 0)
        plan.expected = expected_outputs(plan, tables)
        plans.append(plan)
    for tokens in lockstep([plans, []]):
        await env.step(tokens)
    await env.idle_cycles(DRAIN)
    env.check(plans)
    assert env.edges["lane1"] == 0, f"lane 1 took {env.edges['lane1']} edges outside reset"
    assert env.edges["lane1_iq"] == 0, f"lane 1's IQ clock took {env.edges['lane1_iq']} edges outside reset"
    assert env.edges["lane0_upper"] == 0, f"records 6 and 7 of lane 0 took {env.edges['lane0_upper']} edges"
    assert env.reset_edges["lane1"] > 0, "the lane 1 gate was not open in reset"


@cocotb.test()
async def lane_1_after_idle_and_bank_hold(dut):
    """After a long idle gap lane 1 is exact from its first token, stops again, and both lanes hold their banks."""
    rng = random.Random(simulation.seed() + 34)
    tables = (lowpass(2, 0.1), lowpass(1, 0.2))
    env = await start(dut, tables)
    await env.idle_cycles(500)
    edges_before = env.edges["lane1"]
    lane0 = make_record(rng, 0, 7, 14, IqSettings(iq=True, decim=2, phase_inc=777, bank=0), 256, 16)
    lane1 = make_record(rng, 1, 6, 13, IqSettings(iq=True, decim=1, phase_inc=4321, bank=1), 256, 16)
    for plan in (lane0, lane1):
        plan.expected = expected_outputs(plan, tables)
    steps = lockstep([[lane0], [lane1]])
    start_cycle = env.cycle + 1
    for tokens in steps:
        await env.step(tokens)
    end_cycle = env.cycle
    await env.idle_cycles(DRAIN)
    env.check([lane0, lane1])
    assert env.edges["lane1"] > edges_before, "lane 1 took no edge for its record"
    for cycle in range(start_cycle + 1, end_cycle + 1):
        assert env.holds[cycle - 1] == 3, f"cycle {cycle}: bank hold {env.holds[cycle - 1]}, both banks are in use"
    settled = env.edges["lane1"]
    await env.idle_cycles(100)
    assert env.edges["lane1"] == settled, "lane 1 kept its clock running with nothing in it"
    assert env.holds[-1] == 0, "a bank is still held with both lanes empty"


@cocotb.test()
async def reset_with_both_lanes_busy(dut):
    """Reset in mid-window with both lanes open, and a first token in the first cycle after it."""
    rng = random.Random(simulation.seed() + 35)
    tables = (lowpass(1, 0.2), lowpass(1, 0.2))
    env = await start(dut, tables)
    settings = IqSettings(iq=True, decim=1, phase_inc=1000, bank=0)
    plans = window_plans(rng, 16, settings, 256, tables)
    for tokens in lockstep(plans)[:900]:
        await env.step(tokens)
    for _ in range(3):
        await env.step(None, reset=True)
    env.received.clear()
    env.ops_seen = 0
    env.sat_seen = 0
    plans = window_plans(rng, 8, IqSettings(iq=True, decim=2, phase_inc=55, bank=1), 256, tables)
    for tokens in lockstep(plans):
        await env.step(tokens)
    await env.idle_cycles(DRAIN)
    env.check(plans[0] + plans[1])


# ============================================================================
# Runner
# ============================================================================

TESTS = ["sixteen_lines_lockstep", "eight_lines_at_d1", "four_line_bank_on_lane_0",
         "lane_1_after_idle_and_bank_hold", "reset_with_both_lanes_busy"]


@pytest.fixture(scope="module")
def runner():
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "common" / "gmb_clock_gate.sv",
    ] + sorted((simulation.RTL / "iq").glob("*.sv")) + [
        simulation.FORMAL / "gmb_fv_bind_iq.sv", simulation.DV / "unit" / "tb_iq_lanes.sv"]
    sources += simulation.read_file_list(simulation.RTL / "sim_models.f")
    return simulation.build(TOPLEVEL, sources, name="iq_lanes")


@pytest.mark.parametrize("testcase", TESTS)
def test_iq_lanes(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_iq_lanes", testcase=testcase)
