# ============================================================================
# test_iq_demod.py  IQ demodulator against the reference model
# ============================================================================

import random
import subprocess
import sys
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import simulation
from model.iq import MAX_LATENCY, PUSH_LATENCY, QUEUE_DEPTH, TAIL, IqSettings, IqStream, IqToken, lowpass

TOPLEVEL = "tb_iq_demod"
WATCHDOG_CYCLES = 400_000
DROPPED = 1 << 2
RECORDS = 6

# Tokens leave at most 43 cycles after the cycle in which the corrector
# presented them. The queue adds one output stage to the push latency.
LATENCY_LIMIT = MAX_LATENCY + 1
ENTRY_LATENCY_LIMIT = PUSH_LATENCY + 2

# Gated edges are allowed for this many edges after the capture of an IQ
# token, which covers the gated stages (push latency 10) and the enable stage.
GATE_MARGIN = PUSH_LATENCY + 2

# Random stimulus keeps the queue backlog at or below this, as the
# corrector's pace of six tokens per period does.
BACKLOG_BUDGET = QUEUE_DEPTH - 4

# Six last tokens at D = 1 in consecutive cycles push five entries each,
# and the queue pops one in every cycle of the burst but the first.
BURST_PUSH = TAIL + 1
BURST_DEPTH = RECORDS * BURST_PUSH - (RECORDS - 1)

# A record number is used again only once the tokens of its previous record
# have left the unit. The design asserts this, and windows of one record
# number lie hundreds of periods apart at the corrector.
REUSE_GAP = LATENCY_LIMIT + 1

HEADER_WIDTHS = {
    "window":    2,
    "frame":     16,
    "tx_index":  12,
    "number":    2,
    "overlap":   1,
    "direction": 16,
    "angle":     16,
    "length":    15,
    "status":    8,
}

STATUS_CHOICES = [0, 0, 0, 1 << 0, 1 << 1, 1 << 4, 1 << 5, 1 << 6, (1 << 0) | (1 << 6)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_table(table):
    word = 0
    for index, value in enumerate(table):
        word |= (int(value) & 0x3FFFF) << (18 * index)
    return word


# ============================================================================
# Stimulus
# ============================================================================


@dataclass
class RecordPlan:
    settings: IqSettings
    header: dict
    values: list
    dropped: bool = False

    @property
    def length(self):
        return 1 if self.dropped else len(self.values)


@dataclass
class Step:
    """One cycle of stimulus: a token, a reset cycle or a coefficient change."""

    token: IqToken = None
    reset: bool = False
    tables: tuple = None
    table: tuple = None
    scramble: IqSettings = None


def random_settings(rng, iq=None, decim=None, bank=None):
    return IqSettings(
        iq=rng.random() < 0.75 if iq is None else iq,
        decim=rng.randrange(4) if decim is None else decim,
        phase_inc=rng.randrange(1 << 16),
        format16=rng.random() < 0.5,
        bank=rng.randrange(2) if bank is None else bank,
    )


def random_header(rng, length, status=None):
    header = {name: rng.randrange(1 << width) for name, width in HEADER_WIDTHS.items()}
    header["length"] = length
    header["status"] = rng.choice(STATUS_CHOICES) if status is None else status
    return header


def random_values(rng, length, bits=None):
    bits = rng.choice([12, 18, 22, 24]) if bits is None else bits
    return [rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1)) for _ in range(length)]


def random_record(rng, length=None, **options):
    length = rng.choice([256, 264, 512]) if length is None else length
    return RecordPlan(random_settings(rng, **options), random_header(rng, length), random_values(rng, length))


def dropped_record(rng, iq=True):
    settings = random_settings(rng, iq=iq)
    header = random_header(rng, rng.choice([256, 512]), status=DROPPED | rng.choice([0, 1 << 4]))
    return RecordPlan(settings, header, [], dropped=True)


def random_table(rng, bits=None):
    bits = rng.choice([8, 12, 14, 16, 18]) if bits is None else bits
    return [rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1)) for _ in range(64)]


class Interleaver:
    """Tokens of records, up to six open at once, in random order.

    Each token's queue entries are counted with the model, and idle cycles are
    put in wherever the backlog would pass the budget.
    """

    def __init__(self, rng, idle=0.0, scramble=False, budget=BACKLOG_BUDGET, rewrite=0.0):
        self.rng = rng
        self.idle = idle
        self.scramble = scramble
        self.budget = budget
        self.rewrite = rewrite
        self.bank_used = [0, 0]
        self.steps = []
        self.counter = IqStream()
        self.backlog = 0
        self.peak = 0
        self.zero_tables = ([0] * 64, [0] * 64)
        self.released = [0] * RECORDS

    def _advance(self, pushes):
        self.backlog = max(0, self.backlog - 1) + pushes
        self.peak = max(self.peak, self.backlog)

    def idle_cycles(self, count):
        for _ in range(count):
            self.steps.append(Step())
            self._advance(0)

    def reset(self, cycles):
        for _ in range(cycles):
            self.steps.append(Step(reset=True))
        self.counter.reset()
        self.backlog = 0

    def tables(self, tables):
        self.steps.append(Step(tables=tables))
        self._advance(0)

    def token(self, token, check_budget=True):
        pushes = len(self.counter.token(token, self.zero_tables)[0])
        while check_budget and max(0, self.backlog - 1) + pushes > self.budget:
            self.idle_cycles(1)
        scramble = None
        if self.scramble and not token.first:
            scramble = random_settings(self.rng)
        self.steps.append(Step(token=token, scramble=scramble))
        self._advance(pushes)
        if token.last:
            self.released[token.record] = len(self.steps) + REUSE_GAP
        self.bank_used[token.settings.bank] = len(self.steps)

    def rewrite_idle_bank(self, active):
        """New coefficients for a bank that no record has used for a while, as a host write to the shadow bank."""
        for bank in range(2):
            busy = any(plan.settings.bank == bank for plan, _ in active.values())
            if not busy and len(self.steps) - self.bank_used[bank] > REUSE_GAP and self.rng.random() < self.rewrite:
                self.steps.append(Step(table=(bank, random_table(self.rng))))
                self._advance(0)
                return True
        return False

    def free_records(self, active):
        return [r for r in range(RECORDS) if r not in active and self.released[r] <= len(self.steps)]

    def run(self, plans, concurrency=RECORDS, check_budget=True):
        """Tokens of the plans; a record starts when fewer than `concurrency` are open."""
        waiting = deque(plans)
        active = {}
        while waiting or active:
            while waiting and len(active) < concurrency and self.free_records(active):
                active[self.rng.choice(self.free_records(active))] = [waiting.popleft(), 0]
            if self.rewrite and self.rewrite_idle_bank(active):
                continue
            if not active or (self.idle and self.rng.random() < self.idle):
                self.idle_cycles(1)
                continue
            record = self.rng.choice(sorted(active))
            plan, n = active[record]
            self.token(make_token(record, plan, n), check_budget)
            active[record][1] += 1
            if active[record][1] == plan.length:
                del active[record]


def make_token(record, plan, n):
    if plan.dropped:
        return IqToken(record, True, True, 0, 0, plan.settings, plan.header)
    return IqToken(record, n == 0, n == plan.length - 1, n, plan.values[n], plan.settings, plan.header)


def round_robin(interleaver, plans, records=None):
    """Records of equal length, one token of each in turn, so their last tokens come in consecutive cycles."""
    records = list(range(len(plans))) if records is None else records
    for n in range(plans[0].length):
        for record, plan in zip(records, plans):
            interleaver.token(make_token(record, plan, n), check_budget=False)


# ============================================================================
# Environment
# ============================================================================


@dataclass
class Holding:
    bank: int
    start: int
    end: int = None
    reset_end: int = None


@dataclass
class Expected:
    output: object
    cycle: int
    holding: Holding
    iq: bool


@dataclass
class Segment:
    """Counts between resets."""

    ops_model: list = field(default_factory=list)
    sat_model: list = field(default_factory=list)
    ops_total: int = 0
    sat_total: int = 0
    ops_seen: int = 0
    sat_seen: int = 0
    cut: int = None

    def add(self, cycle, ops, saturations):
        self.ops_model.append((cycle, ops))
        self.sat_model.append((cycle, saturations))
        self.ops_total += ops
        self.sat_total += saturations

    def before(self, cycle):
        """Model counts of the tokens presented before this cycle."""
        ops, saturations = self.ops_total, self.sat_total
        if self.ops_model and self.ops_model[-1][0] == cycle:
            ops -= self.ops_model[-1][1]
            saturations -= self.sat_model[-1][1]
        return ops, saturations


class Env:
    def __init__(self, dut, tables, noise=None):
        self.dut = dut
        self.noise = noise
        self.tables = tuple(list(table) for table in tables)
        self.model = IqStream()
        self.expected = deque()
        self.cycle = 0
        self.gate_edges = 0
        self.edges = []
        self.holds = []
        self.holdings = []
        self.open_holdings = {}
        self.iq_cycles = []
        self.reset_cycles = []
        self.in_reset = False
        self.segments = [Segment()]
        self.matched = 0
        self.latency = None
        self.previous_out = None
        self.max_latency = 0
        self.previous_reset = False
        self.rewrites = 0
        self.cover = Counter()
        self.previous_low_writes = 0
        self.previous_low_record = 0
        self.record_modes = {}
        self.open_iq = 0
        self.tail_run = 0
        self.burst = False
        self.queue_peak = 0

    # ------------------------------------------------------------------------
    # Driving
    # ------------------------------------------------------------------------

    def idle_inputs(self):
        """No token. With noise every other field carries random bits, which the unit must ignore."""
        dut = self.dut
        dut.line_valid.value = 0
        fields = {"line_record": 3, "line_first": 1, "line_last": 1, "line_sample": 15, "line_value": 24,
                  "line_iq": 1, "line_decim": 2, "line_phase_inc": 16, "line_format16": 1, "line_bank": 1}
        fields.update({f"line_{name}": width for name, width in HEADER_WIDTHS.items()})
        for name, width in fields.items():
            getattr(dut, name).value = self.noise.getrandbits(width) if self.noise else 0

    def drive_token(self, token, scramble):
        dut = self.dut
        settings = scramble if scramble is not None else token.settings
        dut.line_valid.value = 1
        dut.line_record.value = token.record
        dut.line_first.value = int(token.first)
        dut.line_last.value = int(token.last)
        dut.line_sample.value = token.sample
        dut.line_value.value = token.value & 0xFFFFFF
        dut.line_iq.value = int(settings.iq)
        dut.line_decim.value = settings.decim
        dut.line_phase_inc.value = settings.phase_inc
        dut.line_format16.value = int(settings.format16)
        dut.line_bank.value = settings.bank
        for name, width in HEADER_WIDTHS.items():
            getattr(dut, f"line_{name}").value = token.header[name] & ((1 << width) - 1)

    def load_tables(self):
        self.dut.coeff0.value = pack_table(self.tables[0])
        self.dut.coeff1.value = pack_table(self.tables[1])

    async def start(self):
        dut = self.dut
        self.idle_inputs()
        self.load_tables()
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        cocotb.start_soon(self.count_gate())

        # Reset is driven from time 0. Gated edges before the first clock edge,
        # from the random start state, count as edges in reset.
        self.reset_cycles.append(0)
        await self.run([Step(reset=True)] * 4)

    async def count_gate(self):
        gate = self.dut.u_iq.iq_clk
        while True:
            await RisingEdge(gate)
            self.gate_edges += 1

    async def run(self, steps, drain=80):
        for step in list(steps) + [Step()] * drain:
            await self.cycle_step(step)

    async def cycle_step(self, step):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        assert cycle < WATCHDOG_CYCLES, "watchdog: cycle limit reached"

        if step.tables is not None:
            self.tables = tuple(list(table) for table in step.tables)
            self.load_tables()
        if step.table is not None:
            bank, table = step.table
            self.tables = tuple(list(table) if index == bank else self.tables[index] for index in range(2))
            self.load_tables()
            self.rewrites += 1

        dut.rst_n.value = 0 if step.reset else 1
        first_reset = step.reset and not self.in_reset
        if step.reset:
            self.reset_cycles.append(cycle)
        self.in_reset = step.reset

        self.idle_inputs()
        token = step.token
        iq_token = False
        if token is not None:
            self.drive_token(token, step.scramble)
            iq_token = step.scramble is not None and step.scramble.iq
            if not step.reset:
                iq_token = self.take(token, cycle) or iq_token
        self.iq_cycles.append(iq_token)

        await ReadOnly()
        self.sample(cycle)

        if first_reset:
            self.cut(cycle)

    def take(self, token, cycle):
        """Model the token presented in this cycle. Returns whether it belongs to an IQ record."""
        if token.first:
            holding = Holding(token.settings.bank, cycle)
            self.holdings.append(holding)
            self.open_holdings[token.record] = holding
        holding = self.open_holdings.get(token.record)
        state = self.model.open.get(token.record)
        settings = token.settings if token.first or state is None else state.settings
        outputs, ops, saturations = self.model.token(token, self.tables)
        self.segments[-1].add(cycle, ops, saturations)
        for output in outputs:
            self.expected.append(Expected(output, cycle, holding, settings.iq))
        if token.last:
            self.open_holdings.pop(token.record, None)
        return bool(settings.iq)

    def cut(self, cycle):
        """Reset seen at the next edge: open records, pipeline and queue are cleared."""
        self.model.reset()
        self.expected.clear()
        for holding in self.holdings:
            if holding.end is None:
                holding.end = cycle
                holding.reset_end = True
        self.open_holdings.clear()
        self.segments[-1].cut = cycle
        self.segments.append(Segment())
        self.previous_out = None

    # ------------------------------------------------------------------------
    # Monitor
    # ------------------------------------------------------------------------

    def sample(self, cycle):
        dut = self.dut
        self.edges.append(self.gate_edges)
        self.holds.append(int(dut.bank_hold.value))

        ops = int(dut.ops_increment.value)
        saturations = int(dut.sat_increment.value)
        valid = int(dut.out_valid.value)
        assert ops <= 8, f"cycle {cycle}: ops increment {ops}"
        assert saturations <= 10, f"cycle {cycle}: saturation increment {saturations}"

        # The edge that began this cycle saw reset
        if self.previous_reset:
            assert not (valid or ops or saturations), f"cycle {cycle}: token or count in reset"
        self.previous_reset = str(dut.rst_n.value) != "1"

        segment = self.segments[-1]
        segment.ops_seen += ops
        segment.sat_seen += saturations
        ops_before, sat_before = segment.before(cycle)
        assert segment.ops_seen <= ops_before, (
            f"cycle {cycle}: {segment.ops_seen} operations counted, {ops_before} from tokens captured so far")
        assert segment.sat_seen <= sat_before, (
            f"cycle {cycle}: {segment.sat_seen} saturated values counted, {sat_before} from tokens captured so far")

        self.count_events()
        if valid:
            self.check_output(cycle)

    def check_output(self, cycle):
        dut = self.dut
        assert self.expected, f"cycle {cycle}: unexpected token for record {int(dut.out_record.value)}"
        entry = self.expected.popleft()
        self.count_output_events()
        want = entry.output
        where = f"cycle {cycle}, token {self.matched} (record {want.record}, from cycle {entry.cycle})"
        got = {
            "record": int(dut.out_record.value),
            "open": int(dut.out_open.value),
            "data": int(dut.out_data.value),
            "last": int(dut.out_last.value),
        }
        assert got == {"record": want.record, "open": int(want.open), "data": int(want.data),
                       "last": int(want.last)}, f"{where}: flags {got}, want {want}"
        if want.data:
            value = signed(int(dut.out_value.value), 24)
            value_q = signed(int(dut.out_value_q.value), 24)
            saturated = int(dut.out_saturated.value)
            assert (value, value_q, saturated) == (want.value, want.value_q if entry.iq else 0, int(want.saturated)), (
                f"{where}: sample {want.sample} I {value} Q {value_q} saturated {saturated}, "
                f"want {want.value} {want.value_q if entry.iq else 0} {int(want.saturated)}")
        else:
            assert not int(dut.out_saturated.value), f"{where}: saturated on a token without a sample"
        if want.open:
            settings = {"format16": int(dut.out_format16.value), "iq": int(dut.out_iq.value),
                        "decim": int(dut.out_decim.value)}
            expected = {"format16": int(want.settings.format16), "iq": int(want.settings.iq),
                        "decim": want.settings.decim}
            assert settings == expected, f"{where}: open settings {settings}, want {expected}"
            for name, width in HEADER_WIDTHS.items():
                got_field = int(getattr(dut, f"out_{name}").value)
                want_field = want.header[name] & ((1 << width) - 1)
                assert got_field == want_field, f"{where}: {name} {got_field}, want {want_field}"
        if want.last and entry.holding is not None:
            entry.holding.end = cycle

        # Latency, and the fixed push latency behind a one-per-cycle queue
        latency = cycle - entry.cycle
        self.max_latency = max(self.max_latency, latency)
        assert latency <= LATENCY_LIMIT, f"{where}: latency {latency} cycles"
        if self.latency is None:
            self.latency = latency
            assert latency <= ENTRY_LATENCY_LIMIT, f"{where}: latency {latency} through an empty queue"
        predicted = entry.cycle + self.latency
        if self.previous_out is not None:
            predicted = max(predicted, self.previous_out + 1)
        assert cycle == predicted, (
            f"{where}: left in cycle {cycle}, a fixed latency of {self.latency} and one pop per cycle give {predicted}")
        self.previous_out = cycle
        self.matched += 1

    # ------------------------------------------------------------------------
    # Cover points
    # ------------------------------------------------------------------------

    def count_events(self):
        """Events of the cycle from the unit's record table, filter and queue."""
        unit = self.dut.u_iq
        queue = int(unit.u_queue.count_r.value)
        self.queue_peak = max(self.queue_peak, queue)

        # Six open IQ records
        open_records = int(unit.open_r.value)
        count = 0
        if open_records == (1 << RECORDS) - 1:
            for record in range(RECORDS):
                settings = unit.settings_r[record].value
                count += int(settings) >> (len(settings) - 1) & 1
        if count == RECORDS and self.open_iq < RECORDS:
            self.cover["C26 six IQ records open at once"] += 1
        self.open_iq = count

        # Six tails at D = 1 in a row, then the queue at its burst depth
        if self.burst and queue >= BURST_DEPTH:
            self.cover["C28 tail of six records with the queue at its depth"] += 1
        pushes = int(unit.push_count.value)
        self.tail_run = self.tail_run + 1 if pushes == BURST_PUSH else 0
        self.burst = self.tail_run >= RECORDS

        # Accumulator slot of one record written in two cycles in a row, so
        # the second read takes the value written the cycle before
        stage = unit.u_filter
        low_writes = int(stage.s6_write_r.value)
        low_record = int(stage.i_low_record.value)
        if low_writes & self.previous_low_writes and low_record == self.previous_low_record:
            self.cover["C27 accumulator slot updated in consecutive cycles"] += 1
        self.previous_low_writes = low_writes
        self.previous_low_record = low_record

        # Saturated I and Q values among the emitted outputs
        if int(stage.i_active.value) >> (len(stage.i_active.value) - 1) & 1:
            emitted = int(stage.s8_count_r.value)
            saturated_i = int(stage.saturated_i.value)
            saturated_q = int(stage.saturated_q.value)
            for entry in range(emitted):
                if saturated_i >> entry & 1:
                    self.cover["C29 I saturated"] += 1
                if saturated_q >> entry & 1:
                    self.cover["C29 Q saturated"] += 1

    def count_output_events(self):
        """Events of the token in the output register, with the queue behind it."""
        dut = self.dut
        record = int(dut.out_record.value)
        if int(dut.out_open.value):
            self.record_modes[record] = (int(dut.out_iq.value), int(dut.out_decim.value))
        iq, decim = self.record_modes.get(record, (None, None))

        if iq and int(dut.out_last.value) and int(dut.out_data.value):
            self.cover[f"C25 IQ record at D = {1 << decim}"] += 1

        # The queue holds the next entries of the model's order
        if iq == 0 and int(dut.out_data.value):
            waiting = int(dut.u_iq.u_queue.count_r.value)
            behind = [self.expected[index] for index in range(min(waiting, len(self.expected)))]
            if any(other.iq and other.output.data and other.output.record != record for other in behind):
                self.cover["C30 RF token beside IQ outputs"] += 1

    def require_cover(self, events):
        for event in events:
            assert self.cover[event] > 0, f"cover {event} not hit"

    # ------------------------------------------------------------------------
    # Final checks
    # ------------------------------------------------------------------------

    def finish(self):
        for event in sorted(self.cover):
            self.dut._log.info("cover %s: %d", event, self.cover[event])
        assert not self.expected, f"{len(self.expected)} tokens never left, first {self.expected[0].output}"
        self.check_counts()
        self.check_holds()
        self.check_gate()
        self.dut._log.info(
            f"{self.matched} tokens, latency {self.latency} through an empty queue, largest {self.max_latency}, "
            f"{self.rewrites} coefficient rewrites")

    def check_counts(self):
        for index, segment in enumerate(self.segments):
            ops = segment.ops_total
            saturations = segment.sat_total
            if segment.cut is None:
                assert segment.ops_seen == ops, f"segment {index}: {segment.ops_seen} operations counted, model {ops}"
                assert segment.sat_seen == saturations, (
                    f"segment {index}: {segment.sat_seen} saturated values counted, model {saturations}")
                continue
            settled = segment.cut - LATENCY_LIMIT
            ops_settled = sum(count for at, count in segment.ops_model if at < settled)
            assert ops_settled <= segment.ops_seen <= ops, (
                f"segment {index}: {segment.ops_seen} operations counted before the reset, "
                f"model {ops_settled} to {ops}")

    def check_holds(self):
        """The unit holds a bank from the capture of a first token until the record's last token left it.

        A cycle of slack is allowed at each end: hold may rise in the cycle the
        token is presented and fall one cycle after the last token left.
        """
        last = len(self.holds)
        must = [[False] * (last + 2) for _ in range(2)]
        may = [[False] * (last + 2) for _ in range(2)]
        for holding in self.holdings:
            assert holding.end is not None, f"record from cycle {holding.start} never ended"
            end = holding.end
            slack_end = end + 1
            if holding.reset_end:
                while slack_end in self.reset_cycles:
                    slack_end += 1
            for cycle in range(holding.start + 1, end + 1):
                must[holding.bank][cycle] = True
            for cycle in range(holding.start, min(slack_end, last) + 1):
                may[holding.bank][cycle] = True
        for cycle in range(1, last + 1):
            hold = self.holds[cycle - 1]
            for bank in range(2):
                bit = hold >> bank & 1
                if must[bank][cycle]:
                    assert bit, f"cycle {cycle}: bank {bank} not held while a record of it is in the unit"
                elif not may[bank][cycle] and cycle not in self.reset_cycles:
                    assert not bit, f"cycle {cycle}: bank {bank} held with no record of it in the unit"

    def check_gate(self):
        """No gated edge unless an IQ token was captured within the margin, or reset is asserted."""
        edges = [self.edges[0]] + [b - a for a, b in zip(self.edges, self.edges[1:])]
        resets = set(self.reset_cycles)
        for cycle in range(1, len(edges) + 1):
            count = edges[cycle - 1]
            if not count:
                continue
            if any(c in resets for c in range(cycle - 2, cycle)):
                continue
            recent = any(self.iq_cycles[c - 1] for c in range(max(1, cycle - GATE_MARGIN), cycle))
            assert recent, f"cycle {cycle}: gated clock edge with no IQ token in the unit"

        # Forced on while reset is asserted
        runs = []
        for cycle in sorted(resets):
            if runs and runs[-1][-1] == cycle - 1:
                runs[-1].append(cycle)
            else:
                runs.append([cycle])
        for run in runs:
            if len(run) >= 2:
                during = sum(edges[c - 1] for c in run[1:] if c <= len(edges))
                assert during > 0, f"reset in cycles {run[0]} to {run[-1]} gave the gated clock no edge"


async def start(dut, tables, noise=None):
    env = Env(dut, tables, noise)
    await env.start()
    return env


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def random_interleaved(dut):
    """Up to six records at one token per cycle, every D, RF beside IQ, settings only on first tokens."""
    rng = random.Random(simulation.seed() + 1)
    env = await start(dut, (random_table(rng, 16), random_table(rng, 14)), noise=random.Random(simulation.seed()))
    for round_index in range(4):
        stimulus = Interleaver(rng, idle=0.02, scramble=True, rewrite=0.02)
        bank = rng.randrange(2)
        plans = [random_record(rng, bank=bank if index < 6 else None) for index in range(10)]
        plans.insert(rng.randrange(len(plans)), dropped_record(rng))
        stimulus.run(plans)
        await env.run(stimulus.steps)

        # New coefficients for the next round while no record is open
        await env.run([Step(tables=(random_table(rng), random_table(rng)))], drain=2)
    assert env.rewrites > 0, "no bank was rewritten while the other was in use"
    env.finish()
    env.require_cover(["C30 RF token beside IQ outputs"])


@cocotb.test()
async def one_record_back_to_back(dut):
    """One IQ record with a token in every cycle and in every second cycle, at every D."""
    rng = random.Random(simulation.seed() + 2)
    env = await start(dut, (random_table(rng, 18), random_table(rng, 18)))
    for decim in range(4):
        for gap in (0, 1):
            stimulus = Interleaver(rng)
            plan = random_record(rng, length=256, iq=True, decim=decim)
            plan.values = random_values(rng, 256, bits=18)
            for n in range(plan.length):
                stimulus.token(make_token(decim % RECORDS, plan, n))
                stimulus.idle_cycles(gap)
            await env.run(stimulus.steps)
    env.finish()
    env.require_cover([f"C25 IQ record at D = {1 << decim}" for decim in range(4)]
                      + ["C27 accumulator slot updated in consecutive cycles"])


@cocotb.test()
async def six_records_end_together(dut):
    """Six IQ records whose last tokens come in six consecutive cycles, at every D."""
    rng = random.Random(simulation.seed() + 3)
    env = await start(dut, (lowpass(0, 0.2), random_table(rng, 14)))
    for decim in (0, 1, 2, 3, 0):
        tables = (lowpass(decim, 0.2), random_table(rng, 14))
        stimulus = Interleaver(rng)
        stimulus.tables(tables)
        plans = [random_record(rng, length=256, iq=True, decim=decim) for _ in range(RECORDS)]
        round_robin(stimulus, plans, rng.sample(range(RECORDS), RECORDS))
        assert stimulus.peak <= QUEUE_DEPTH
        dut._log.info(f"D = {1 << decim}: backlog of the model queue reaches {stimulus.peak} entries")
        env.queue_peak = 0
        await env.run(stimulus.steps)
        assert env.queue_peak == stimulus.peak, (
            f"D = {1 << decim}: queue count reached {env.queue_peak}, model {stimulus.peak}")
    env.finish()
    env.require_cover(["C26 six IQ records open at once", "C28 tail of six records with the queue at its depth"])


@cocotb.test()
async def saturation_of_i_and_of_q(dut):
    """Saturated I alone, Q alone and both, counted apart."""
    rng = random.Random(simulation.seed() + 4)
    big = [1 << 16] * 64
    env = await start(dut, (big, [-(1 << 17)] * 64))
    stimulus = Interleaver(rng)

    # P = 0 makes sin zero, so only I saturates
    only_i = RecordPlan(IqSettings(iq=True, decim=0, phase_inc=0, bank=0), random_header(rng, 256),
                        [rng.randrange(1 << 22, 1 << 23) for _ in range(256)])

    # A quarter turn per sample puts the large samples on Q
    pattern = [1000, (1 << 23) - 1, -1000, -(1 << 23)]
    only_q = RecordPlan(IqSettings(iq=True, decim=1, phase_inc=1 << 14, bank=0), random_header(rng, 256),
                        pattern * 64)
    both = RecordPlan(IqSettings(iq=True, decim=2, phase_inc=1234, bank=1), random_header(rng, 256),
                      random_values(rng, 256, bits=24))
    stimulus.run([only_i, only_q, both], concurrency=3)
    await env.run(stimulus.steps)
    counts = [sum(count for _, count in segment.sat_model) for segment in env.segments]
    assert sum(counts) > 0
    env.finish()
    env.require_cover(["C29 I saturated", "C29 Q saturated"])


@cocotb.test()
async def rf_records_and_idle_gate(dut):
    """RF records alone give the gated clock no edge. After a long gap an IQ record is exact from its first token."""
    rng = random.Random(simulation.seed() + 5)
    env = await start(dut, (random_table(rng, 14), random_table(rng, 14)), noise=random.Random(simulation.seed()))
    stimulus = Interleaver(rng, idle=0.1)
    stimulus.idle_cycles(40)
    stimulus.run([random_record(rng, iq=False) for _ in range(8)] + [dropped_record(rng, iq=False)])
    stimulus.idle_cycles(400)
    await env.run(stimulus.steps, drain=0)
    edges_before = env.gate_edges
    stimulus = Interleaver(rng)
    stimulus.run([random_record(rng, length=256, iq=True, decim=rng.randrange(4))])
    await env.run(stimulus.steps)
    assert env.gate_edges > edges_before, "an IQ record gave the gated clock no edge"

    # RF and IQ records side by side
    stimulus = Interleaver(rng)
    stimulus.run([random_record(rng, iq=index % 2 == 0) for index in range(8)])
    await env.run(stimulus.steps)
    env.finish()


@cocotb.test()
async def dropped_tokens(dut):
    """Dropped records of both modes among open records: one open token with last, no terms."""
    rng = random.Random(simulation.seed() + 6)
    env = await start(dut, (random_table(rng, 14), random_table(rng, 14)))
    stimulus = Interleaver(rng)
    plans = [random_record(rng, length=256, iq=True), dropped_record(rng, iq=True), random_record(rng, iq=False),
             dropped_record(rng, iq=False), dropped_record(rng, iq=True), random_record(rng, iq=True)]
    stimulus.run(plans, concurrency=4)

    # A dropped token alone, then one in the cycle after another record's last token
    stimulus.idle_cycles(60)
    stimulus.run([dropped_record(rng)])
    stimulus.run([random_record(rng, length=256, iq=True, decim=0), dropped_record(rng)], concurrency=1)
    await env.run(stimulus.steps)
    env.finish()


@cocotb.test()
async def reset_in_mid_record(dut):
    """Reset with records open, a token during reset, and a first token in the first cycle after it."""
    rng = random.Random(simulation.seed() + 7)
    env = await start(dut, (random_table(rng, 14), random_table(rng, 14)))
    for cut in (300, 700, 1210):
        stimulus = Interleaver(rng)
        stimulus.run([random_record(rng, iq=index != 3, decim=index % 4) for index in range(6)])
        stimulus.steps = stimulus.steps[:cut]
        stimulus.reset(2)

        # A token while reset is asserted is not taken
        stimulus.steps.append(Step(token=make_token(2, random_record(rng, length=256, iq=True), 0), reset=True))
        after = Interleaver(rng, idle=0.05)
        after.run([random_record(rng, iq=index != 1) for index in range(6)])
        while after.steps[0].token is None:
            after.steps.pop(0)
        await env.run(stimulus.steps + after.steps, drain=80)
        assert env.segments[-2].cut is not None
    env.finish()


@cocotb.test()
async def corrector_pace(dut):
    """Windows of four lines and two stored lines at six tokens per period, back to back."""
    rng = random.Random(simulation.seed() + 8)
    env = await start(dut, (random_table(rng, 16), random_table(rng, 16)))
    stimulus = Interleaver(rng, budget=QUEUE_DEPTH)
    for window in range(3):
        bank = window % 2
        settings = random_settings(rng, iq=True, bank=bank)
        length = rng.choice([256, 264])
        plans = [RecordPlan(settings, random_header(rng, length), random_values(rng, length)) for _ in range(RECORDS)]
        plans[4].settings = plans[5].settings = random_settings(rng, bank=bank)
        for n in range(length):
            for record, plan in enumerate(plans):
                stimulus.token(make_token(record, plan, n), check_budget=False)
            stimulus.idle_cycles(3)
        stimulus.idle_cycles(REUSE_GAP)
    assert stimulus.peak <= QUEUE_DEPTH
    dut._log.info(f"backlog of the model queue reaches {stimulus.peak} entries")
    await env.run(stimulus.steps)
    env.finish()


@cocotb.test()
async def longest_window(dut):
    """An IQ record of 16,384 samples beside RF records, so the sample index and phase run their whole range."""
    rng = random.Random(simulation.seed() + 9)
    env = await start(dut, (lowpass(0, 0.3), random_table(rng, 14)))
    stimulus = Interleaver(rng)
    iq = RecordPlan(IqSettings(iq=True, decim=0, phase_inc=rng.randrange(1 << 16) | 1, bank=0),
                    random_header(rng, 16384), random_values(rng, 16384, bits=24))
    rf = [random_record(rng, length=512, iq=False) for _ in range(4)]
    stimulus.run([iq] + rf, concurrency=2)
    await env.run(stimulus.steps)
    env.finish()


# ============================================================================
# Runner
# ============================================================================

TESTS = ["random_interleaved", "one_record_back_to_back", "six_records_end_together", "saturation_of_i_and_of_q",
         "rf_records_and_idle_gate", "dropped_tokens", "reset_in_mid_record", "corrector_pace", "longest_window"]


def demodulator_sources():
    """The demodulator's folder, found by the file of its top module."""
    tops = sorted(simulation.RTL.rglob("gmb_iq_demod.sv"))
    if len(tops) != 1:
        raise FileNotFoundError(f"gmb_iq_demod.sv found {len(tops)} times under {simulation.RTL}")
    return sorted(tops[0].parent.glob("*.sv"))


@pytest.fixture(scope="module")
def runner():
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "common" / "gmb_clock_gate.sv",
        simulation.RTL / "common" / "gmb_sync_fifo.sv",
        simulation.RTL / "common" / "gmb_ram_1rw.sv",
    ] + demodulator_sources() + [simulation.FORMAL / "gmb_fv_bind_iq.sv", simulation.DV / "unit" / "tb_iq_demod.sv"]
    sources += simulation.read_file_list(simulation.RTL / "sim_models.f")
    return simulation.build(TOPLEVEL, sources, name="iq_demod")


@pytest.mark.parametrize("testcase", TESTS)
def test_iq_demod(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_iq_demod", testcase=testcase)


def test_iq_table_current():
    """The committed quarter-wave table equals a fresh run of its generator."""
    script = simulation.RTL / "gen" / "gen_iq_table.py"
    result = subprocess.run([sys.executable, str(script), "--check"], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
