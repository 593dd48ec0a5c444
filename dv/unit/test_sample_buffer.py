# ============================================================================
# test_sample_buffer.py  Ingress and sample buffer tests against a spec model
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import simulation

TOPLEVEL = "tb_sample_buffer"

# Time base and buffer geometry
PERIOD = 9
WRITE_SLOT = 8
TICK_LEAD = 5
READ_LAG = 272
WAKE_PERIOD = 242
CHANNELS = 8
LINES = 4
LANES = 16
SAMPLE_BITS = 14
WORD_SAMPLES = 8
WINDOW_SAMPLES = 24
BANKS = 3
ROWS = 22
RING_WORDS = BANKS * ROWS
MAX_TAP_OFFSET = WINDOW_SAMPLES - LINES
MAX_RELATIVE = 248
MAX_SPREAD = 13
RECORD_LEAD = 264
# Wake this far above R, so a read at the wake still reaches words that the
# lane wrote before the pause
EARLY_LEAD = 24


# ============================================================================
# Spec model
# ============================================================================


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (bits * index)
    return word


class Config:
    """Channel configuration of the bank bound to the window."""

    def __init__(self, rng, dead=()):
        self.remap = [rng.randrange(LANES) for _ in range(CHANNELS)]
        self.offset = [rng.randrange(-8192, 8192) for _ in range(CHANNELS)]
        self.dead = [c in dead for c in range(CHANNELS)]

    def corrected(self, beat, missing, channel):
        """Corrected sample of one channel from one captured beat."""
        if missing:
            return 0
        raw = to_signed(beat >> (16 * self.remap[channel]), SAMPLE_BITS)
        return saturate(raw - self.offset[channel], SAMPLE_BITS)


class Request:
    def __init__(self, sample, channel, delays, phases, weight, window=1):
        self.sample = sample
        self.channel = channel
        self.delays = list(delays)
        self.phases = list(phases)
        self.weight = weight
        self.window = window
        self.last = False
        self.late = False
        self.late_by = 0
        self.planned = None

    @property
    def key(self):
        return (self.sample, self.channel)


class Expected:
    def __init__(self, request, fault, window, offsets, reads, before_resume=False):
        self.request = request
        self.fault = fault
        self.window = window
        self.offsets = offsets
        self.reads = reads
        # Faulted only because a word read lies before the resume point
        self.before_resume = before_resume


class BufferModel:
    """Window bases, reads and faults of one slice as the spec states them."""

    def __init__(self, samples, resume=0):
        # samples[c][j] is the corrected sample j of channel c, and a nonzero
        # resume point R marks every word that starts before R as unwritten
        self.samples = samples
        self.resume = resume
        self.valid = [False] * CHANNELS
        self.base = [0] * CHANNELS
        self.reads = 0

    def sample_value(self, channel, index):
        if index < 0:
            return 0
        return self.samples[channel][index]

    def step(self, request):
        c = request.channel
        n = request.sample
        if request.weight == 0:
            return Expected(request, False, None, None, 0)
        if request.late:
            self.valid[c] = False
            return Expected(request, True, None, None, 0)

        low = min(request.delays)
        base = (low - 1 + c) // WORD_SAMPLES
        start = WORD_SAMPLES * base - c
        offsets = [d - 1 - start for d in request.delays]
        fault = any(o < 0 or o > MAX_TAP_OFFSET for o in offsets)

        if self.valid[c] and base == self.base[c]:
            words = []
        elif self.valid[c] and base == self.base[c] + 1:
            words = [base + 2]
        else:
            words = [base, base + 1, base + 2]
        words = [k for k in words if k >= 0]

        # Word k of channel c is written in period 8 k - c + 7 and the reads
        # for sample n are made in period n + L - 1.
        newest = (n + READ_LAG - 2 - (WORD_SAMPLES - 1) + c) // WORD_SAMPLES
        before_resume = False
        for k in words:
            written_period = WORD_SAMPLES * k - c + WORD_SAMPLES - 1
            if written_period > n + READ_LAG - 2:
                fault = True
            if newest - k > RING_WORDS - 1:
                fault = True
            if self.resume and WORD_SAMPLES * k - c < self.resume:
                before_resume = True

        self.valid[c] = True
        self.base[c] = base
        self.reads += len(words)
        window = pack([self.sample_value(c, start + s) for s in range(WINDOW_SAMPLES)], SAMPLE_BITS)
        return Expected(request, fault or before_resume, window, offsets, len(words),
                        before_resume=before_resume and not fault)


def written_words(resume, periods):
    """Bank and bank address of the word written in each period of a window
    without dead channels. Channel (7 - p) mod 8 completes word k in period
    p = 8 k - c + 7, which goes to bank k mod 3 at row 22 c + (k / 3) mod 22.
    A slice with a resume point R writes nothing from period 242 to R + 6."""
    words = {}
    for period in range(periods):
        if resume and WAKE_PERIOD <= period < resume + WORD_SAMPLES - 1:
            continue
        c = (CHANNELS - 1 - period) % CHANNELS
        k = (period + c - (WORD_SAMPLES - 1)) // WORD_SAMPLES
        words[period] = (k % BANKS, ROWS * c + (k // BANKS) % ROWS)
    return words


# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.beats = {}
        self.stream_on = False
        self.next_beat = None
        self.beat_jitter = 0
        self.skip_beats = set()
        self.extra_beats = set()
        self.beat_index = 0
        self.requests = []
        self.request_index = 0
        self.request_present = None
        self.accepted = {}
        self.window_start_cycle = None
        self.wake_sample = 0
        self.resume_sample = 0
        # Compute clock enabled from reset on, or only from the wake cycle
        self.gate_from_wake = False
        self.compute_until = None
        self.abandon_cycle = None
        self.recording_until = None
        self.recording_from = None
        self.transfers = []
        self.presented = []
        self.previous_valid = False
        self.previous_transfer = False
        self.stop_probability = 0.0
        self.reads = 0
        self.writes = 0
        self.write_log = []
        self.access_errors = []
        self.fault_events = 0
        self.missing_events = 0
        self.extra_total = 0
        self.ticks = []
        self.early_max = 10

    async def start(self, config, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.afe_tvalid.value = 0
        dut.afe_tdata.value = 0
        dut.enable.value = 1
        dut.recording.value = 0
        dut.record_enable.value = 1
        dut.window_start.value = 0
        dut.wake.value = 0
        dut.wake_sample.value = 0
        dut.resume.value = 0
        dut.resume_sample.value = 0
        dut.abandon.value = 0
        dut.compute_enable.value = 1
        dut.remap.value = pack(config.remap, 4)
        dut.offset.value = pack(config.offset, SAMPLE_BITS)
        dut.dead.value = pack([int(d) for d in config.dead], 1)
        dut.dly_valid.value = 0
        dut.dly_window.value = 0
        dut.dly_sample.value = 0
        dut.dly_last.value = 0
        dut.dly_channel.value = 0
        dut.dly_int.value = 0
        dut.dly_phase.value = 0
        dut.dly_weight.value = 0
        dut.eng_stop.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert int(dut.afe_tready.value) == 0, "tready high in reset"
        dut.rst_n.value = 1

    # ------------------------------------------------------------------
    # Per-cycle drivers
    # ------------------------------------------------------------------

    def drive_stream(self):
        dut = self.dut
        send = False
        if self.stream_on and self.cycle == self.next_beat:
            index = self.beat_index
            self.beat_index += 1
            self.next_beat = self.cycle + PERIOD
            if index in self.extra_beats:
                self.extra_pending = self.cycle + 2
            send = index not in self.skip_beats
        if getattr(self, "extra_pending", None) == self.cycle:
            send = True
            self.extra_pending = None
        if send:
            data = self.rng.getrandbits(256)
            self.beats[self.cycle] = data
            dut.afe_tdata.value = data
        dut.afe_tvalid.value = int(send)

    def drive_window(self):
        dut = self.dut
        dut.window_start.value = int(self.cycle == self.window_start_cycle)
        wake = self.window_start_cycle is not None and self.cycle == self.wake_cycle()
        dut.wake.value = int(wake)
        dut.wake_sample.value = self.wake_sample if wake else 0

        # A nonzero resume point is published by slot 7 of period 241 and
        # held, the recording clock stops from the tick of period 242, and
        # the resume pulse restarts it at the tick of period R.
        opened = self.window_start_cycle is not None
        published = opened and self.cycle >= self.period_cycle(WAKE_PERIOD - 1) + 7
        dut.resume_sample.value = self.resume_sample if published else 0
        pausing = opened and self.resume_sample != 0
        paused = pausing and self.period_cycle(WAKE_PERIOD) <= self.cycle < self.period_cycle(self.resume_sample)
        dut.resume.value = int(pausing and self.cycle == self.period_cycle(self.resume_sample))
        dut.record_enable.value = int(not paused)
        dut.abandon.value = int(self.cycle == self.abandon_cycle)
        enabled = True
        if self.gate_from_wake:
            enabled = self.window_start_cycle is not None and self.cycle >= self.wake_cycle()
            # The schedule counter steps every period on a running clock
            if self.cycle > 2 and not enabled:
                assert int(dut.u_buffer.u_scheduler.accept_sample_r.value) == 0, "compute clock ran before the wake"
        if self.compute_until is not None and self.cycle >= self.compute_until:
            enabled = False
        dut.compute_enable.value = int(enabled)
        recording = (
            self.recording_from is not None
            and self.recording_from <= self.cycle < self.recording_until
        )
        dut.recording.value = int(recording)

    def period_cycle(self, period):
        return self.window_start_cycle + PERIOD * period

    def wake_cycle(self):
        return self.window_start_cycle + PERIOD * (self.wake_sample + WAKE_PERIOD)

    def due_cycle(self, request):
        return self.window_start_cycle + PERIOD * (request.sample + READ_LAG - 2) + request.channel

    def drive_requests(self):
        dut = self.dut
        if self.request_present is None and self.request_index < len(self.requests):
            request = self.requests[self.request_index]
            early = self.rng.randrange(self.early_max + 1)
            present = self.due_cycle(request) - early
            if request.late_by:
                present = self.due_cycle(request) + request.late_by
            request.planned = present
            self.request_present = max(present, self.cycle)
        if self.request_present is not None and self.cycle >= self.request_present:
            request = self.requests[self.request_index]
            dut.dly_valid.value = 1
            dut.dly_window.value = request.window
            dut.dly_sample.value = request.sample
            dut.dly_last.value = int(request.last)
            dut.dly_channel.value = request.channel
            dut.dly_int.value = pack(request.delays, 16)
            dut.dly_phase.value = pack(request.phases, 6)
            dut.dly_weight.value = request.weight
            return True
        dut.dly_valid.value = 0
        return False

    def sample_engine(self):
        dut = self.dut
        valid = int(dut.eng_valid.value)
        stop = valid and self.rng.random() < self.stop_probability
        dut.eng_stop.value = int(stop)
        if valid and (self.previous_transfer or not self.previous_valid):
            self.presented.append(self.cycle)
        if valid and not stop:
            self.transfers.append(
                {
                    "cycle": self.cycle,
                    "sample": int(dut.eng_sample.value),
                    "window_id": int(dut.eng_window_id.value),
                    "last": int(dut.eng_last.value),
                    "channel": int(dut.eng_channel.value),
                    "window": int(dut.eng_window.value),
                    "offsets": [
                        (int(dut.eng_tap_offset.value) >> (5 * l)) & 31 for l in range(LINES)
                    ],
                    "phases": [(int(dut.eng_phase.value) >> (6 * l)) & 63 for l in range(LINES)],
                    "weight": int(dut.eng_weight.value),
                    "fault": int(dut.eng_fault.value),
                    "presented": self.presented[-1],
                }
            )
        self.previous_valid = bool(valid)
        self.previous_transfer = bool(valid and not stop)

    def sample_banks(self):
        dut = self.dut
        slot = int(dut.slot.value)
        enables = int(dut.bank_en.value)
        writes = int(dut.bank_we.value)
        addresses = int(dut.bank_addr.value)
        for bank in range(BANKS):
            if not (enables >> bank) & 1:
                continue
            address = (addresses >> (8 * bank)) & 0xFF
            if (writes >> bank) & 1:
                self.writes += 1
                self.write_log.append((self.cycle, bank, address))
                if slot != WRITE_SLOT:
                    self.access_errors.append(f"cycle {self.cycle}: write in slot {slot}")
            else:
                self.reads += 1
                if slot != address // ROWS:
                    self.access_errors.append(
                        f"cycle {self.cycle}: read of channel {address // ROWS} in slot {slot}"
                    )

    def sample_front(self):
        dut = self.dut
        if int(dut.tick.value):
            self.ticks.append(self.cycle)
        self.fault_events += int(dut.fault_event.value)
        self.missing_events += int(dut.missing_event.value)
        self.extra_total += int(dut.extra_count.value)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.sample_front()
            self.sample_banks()
            self.sample_engine()
            self.drive_stream()
            self.drive_window()
            presenting = self.drive_requests()
            await Timer(1, unit="ns")
            if presenting and not int(dut.dly_stop.value):
                request = self.requests[self.request_index]
                self.accepted[request.key] = self.cycle
                self.request_index += 1
                self.request_present = None
            self.cycle += 1

    # ------------------------------------------------------------------
    # Window set-up
    # ------------------------------------------------------------------

    async def align(self):
        """Start the stream and check the tick lands TICK_LEAD cycles after
        the first beat."""
        self.stream_on = True
        self.next_beat = self.cycle + 3
        first = self.next_beat
        await self.run(40)
        expected = [first + TICK_LEAD + PERIOD * m for m in range(3)]
        seen = [t for t in self.ticks if t >= first]
        assert seen[:3] == expected, f"ticks {seen[:3]}, expected {expected}"
        assert int(self.dut.tick_locked.value) == 1
        return expected[0]

    def open_window(self, first_tick, periods_ahead, length, accept_lead=5):
        """Period 0 starts at a tick periods_ahead periods from now, and the
        trigger is accepted accept_lead cycles before that tick."""
        passed = (self.cycle - first_tick) // PERIOD + 1
        self.window_start_cycle = first_tick + PERIOD * (passed + periods_ahead)
        self.recording_from = self.window_start_cycle - accept_lead + 1
        self.recording_until = self.window_start_cycle + PERIOD * (length + READ_LAG)
        self.length = length

    def captured_samples(self, config, periods):
        """Corrected samples per channel from the beats each tick captures."""
        samples = [[0] * periods for _ in range(CHANNELS)]
        missing = []
        for j in range(periods):
            tick = self.window_start_cycle + PERIOD * j
            window = [t for t in self.beats if tick - PERIOD <= t < tick]
            beat = self.beats[max(window)] if window else 0
            if not window:
                missing.append(j)
            for c in range(CHANNELS):
                samples[c][j] = config.corrected(beat, not window, c)
        return samples, missing

    def expected_writes(self, config, periods):
        return sum(1 for p in range(periods) if not config.dead[CHANNELS - 1 - p % CHANNELS])


# ============================================================================
# Checks
# ============================================================================


def check_transfers(bench, model_results, clean_channels=None, exact_timing=True):
    """Every request leaves once, in order, with the model's fields."""
    transfers = bench.transfers
    assert len(transfers) == len(model_results), (
        f"{len(transfers)} transfers for {len(model_results)} requests"
    )
    data_checked = 0
    for transfer, expected in zip(transfers, model_results):
        request = expected.request
        where = f"sample {request.sample} channel {request.channel}"
        assert transfer["sample"] == request.sample, f"{where}: sample {transfer['sample']}"
        assert transfer["channel"] == request.channel, f"{where}: channel {transfer['channel']}"
        assert transfer["window_id"] == request.window, f"{where}: window id"
        assert transfer["weight"] == request.weight, f"{where}: weight"
        scheduled = bench.window_start_cycle + PERIOD * (request.sample + READ_LAG) + request.channel
        late = transfer["presented"] > scheduled
        if exact_timing:
            assert transfer["presented"] == scheduled, (
                f"{where}: presented in cycle {transfer['presented']}, scheduled {scheduled}"
            )
        fault = expected.fault or (late and request.weight != 0)
        assert transfer["fault"] == int(fault), f"{where}: fault {transfer['fault']}, model {fault}"
        if request.weight == 0 or fault:
            continue
        if clean_channels is not None and request.channel not in clean_channels:
            continue
        assert transfer["phases"] == request.phases, f"{where}: phases"
        assert transfer["offsets"] == expected.offsets, (
            f"{where}: tap offsets {transfer['offsets']}, model {expected.offsets}"
        )
        got = [to_signed(transfer["window"] >> (SAMPLE_BITS * s), SAMPLE_BITS) for s in range(WINDOW_SAMPLES)]
        want = [to_signed(expected.window >> (SAMPLE_BITS * s), SAMPLE_BITS) for s in range(WINDOW_SAMPLES)]
        assert got == want, f"{where}: window samples {got}, model {want}"
        data_checked += 1
    return data_checked


def check_writes(bench, resume, periods):
    """Bank writes of one window against the packing and storage rules, and
    the first word of every channel after the resume point."""
    where = f"R {resume}"
    seen = {}
    for cycle, bank, address in bench.write_log:
        seen.setdefault((cycle - bench.window_start_cycle) // PERIOD, []).append((bank, address))

    # Nothing in the pause or in the seven periods after the resume
    quiet = sorted(p for p in seen if WAKE_PERIOD <= p < resume + WORD_SAMPLES - 1)
    assert not quiet, f"{where}: writes in periods {quiet[:8]}"

    # First word of each channel
    for c in range(CHANNELS):
        k = (resume + c + WORD_SAMPLES - 1) >> 3
        period = WORD_SAMPLES * k - c + WORD_SAMPLES - 1
        assert resume + 7 <= period <= resume + 14, f"{where}: channel {c} first word {k} in period {period}"
        after = [p for p in sorted(seen) if p >= resume and any(a // ROWS == c for _, a in seen[p])]
        assert after and after[0] == period, f"{where}: channel {c} first written in {after[:1]}, expected {period}"
        row = ROWS * c + (k // BANKS) % ROWS
        assert seen[period] == [(k % BANKS, row)], (
            f"{where}: channel {c} word {k} written to {seen[period]}, expected bank {k % BANKS} row {row}"
        )

    # Every period, bank and row
    expected = {p: [word] for p, word in written_words(resume, periods).items()}
    wrong = [(p, seen.get(p), expected.get(p)) for p in sorted(set(seen) | set(expected))
             if seen.get(p) != expected.get(p)]
    assert not wrong, f"{where}: (period, written, expected) {wrong[:4]}"
    return len(expected)


def check_accepts(bench):
    """A request is taken in its own slot of period n + L - 2, or at once
    when it comes later. The ones taken after their slot are late."""
    previous = None
    for request in bench.requests:
        assert request.planned is not None, f"request {request.key} never presented"
        present = request.planned if previous is None else max(request.planned, previous + 1)
        due = bench.due_cycle(request)
        expected = max(due, present)
        accepted = bench.accepted.get(request.key)
        assert accepted == expected, f"request {request.key}: taken in {accepted}, expected {expected}"
        request.late = expected > due
        previous = expected


def tracking_requests(rng, first, count, relative, spread, start, dead):
    """Delays that advance by zero or one sample per output sample."""
    requests = []
    state = list(relative)
    for n in range(first, first + count):
        for c in range(CHANNELS):
            if n > first and rng.random() < 0.3 and state[c] > -MAX_RELATIVE:
                state[c] -= 1
            low = n + state[c]
            delays = [low + d for d in spread[c]]
            weight = 0
            if not dead[c] and n >= start[c] and low >= 1:
                weight = rng.randrange(1, 1 << 15)
            phases = [rng.randrange(64) for _ in range(LINES)]
            requests.append(Request(n, c, [max(d, 0) for d in delays], phases, weight))
    return requests


async def run_window(bench, config, requests, length, extra_cycles=60):
    first_tick = await bench.align()
    bench.open_window(first_tick, 3, length)
    bench.requests = requests
    periods = length + READ_LAG
    end = bench.window_start_cycle + PERIOD * (periods + 2) + extra_cycles
    await bench.run(end - bench.cycle)
    check_accepts(bench)
    samples, missing = bench.captured_samples(config, periods)
    model = BufferModel(samples, resume=bench.resume_sample)
    results = [model.step(r) for r in requests]
    return model, results, periods, missing


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def window_tracking(dut):
    """Skewed packing, advances and fills, zero weights and a dead channel."""
    rng = random.Random(simulation.seed())
    config = Config(rng, dead=(5,))
    bench = Bench(dut, rng)
    await bench.start(config)

    relative = [rng.randrange(-30, MAX_RELATIVE - 20) for _ in range(CHANNELS)]
    relative[0] = 0
    spread = [[0] + [rng.randrange(14) for _ in range(LINES - 1)] for _ in range(CHANNELS)]
    rng.shuffle(spread[1])
    start = [rng.randrange(0, 40) for _ in range(CHANNELS)]
    start[2] = 0
    dead = config.dead
    length = 96
    requests = tracking_requests(rng, 0, length, relative, spread, start, dead)
    # One sample of channel 3 drops out of the aperture and comes back
    for request in requests:
        if request.channel == 3 and request.sample == 60:
            request.weight = 0

    model, results, periods, missing = await run_window(bench, config, requests, length)
    assert not missing, f"samples {missing} missing"
    assert not bench.access_errors, bench.access_errors[:5]
    checked = check_transfers(bench, results)
    assert checked > 400, f"only {checked} windows compared"
    assert bench.reads == model.reads, f"{bench.reads} reads, model {model.reads}"
    assert bench.writes == bench.expected_writes(config, periods), f"{bench.writes} writes"
    assert bench.fault_events == 0
    assert not any(r.fault for r in results)


@cocotb.test()
async def delay_bounds(dut):
    """Delays at +248 and -248 samples with the 272-period lag, no fault."""
    rng = random.Random(simulation.seed() + 1)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)

    first = MAX_RELATIVE + 2
    count = 40
    requests = []
    plans = {
        0: (MAX_RELATIVE, [0, 0, 0, 0]),
        1: (-MAX_RELATIVE, [0, 0, 0, 0]),
        2: (MAX_RELATIVE - 13, [0, 13, 5, 13]),
        3: (-MAX_RELATIVE, [13, 0, 7, 2]),
        4: (MAX_RELATIVE, [0, 0, 0, 0]),
        5: (-MAX_RELATIVE, [0, 1, 2, 3]),
        6: (MAX_RELATIVE - 13, [13, 13, 0, 13]),
        7: (-MAX_RELATIVE, [0, 13, 13, 13]),
    }
    for n in range(first, first + count):
        for c in range(CHANNELS):
            relative, spread = plans[c]
            delays = [n + relative + d for d in spread]
            phases = [rng.randrange(64) for _ in range(LINES)]
            requests.append(Request(n, c, delays, phases, rng.randrange(1, 1 << 15)))

    model, results, periods, _ = await run_window(bench, config, requests, first + count)
    assert not bench.access_errors, bench.access_errors[:5]
    assert not any(r.fault for r in results), "model flags a fault inside the bounds"
    checked = check_transfers(bench, results)
    assert checked == len(requests)
    assert bench.reads == model.reads
    assert bench.fault_events == 0


@cocotb.test()
async def window_faults(dut):
    """Out-of-range delays, a spread past the window and a late request."""
    rng = random.Random(simulation.seed() + 2)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)

    first = 300
    count = 24
    plans = {
        0: (MAX_RELATIVE + 1, [0, 0, 0, 0]),
        1: (-MAX_RELATIVE - 24, [0, 0, 0, 0]),
        2: (0, [0, 21, 3, 4]),
        3: (0, [0, 1, 2, 3]),
        4: (MAX_RELATIVE + 8, [0, 0, 0, 0]),
        5: (-MAX_RELATIVE - 16, [0, 0, 0, 0]),
        6: (10, [0, 2, 4, 6]),
        7: (-5, [0, 0, 0, 0]),
    }
    requests = []
    for n in range(first, first + count):
        for c in range(CHANNELS):
            relative, spread = plans[c]
            delays = [n + relative + d for d in spread]
            phases = [rng.randrange(64) for _ in range(LINES)]
            requests.append(Request(n, c, delays, phases, rng.randrange(1, 1 << 15)))
    late = next(r for r in requests if r.sample == first + 10 and r.channel == 3)
    late.late_by = 2

    model, results, periods, _ = await run_window(bench, config, requests, first + count)
    assert not bench.access_errors, bench.access_errors[:5]
    faulted = {(r.request.channel) for r in results if r.fault}
    assert {0, 1, 2, 4, 5} <= faulted, f"faulted channels {sorted(faulted)}"
    check_transfers(bench, results, clean_channels={6, 7})
    assert bench.fault_events == sum(r.fault for r in results)
    assert bench.reads == model.reads


@cocotb.test()
async def engine_stop(dut):
    """Short stops from the engines: order kept, late issues flagged."""
    rng = random.Random(simulation.seed() + 3)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)

    relative = [rng.randrange(-200, 200) for _ in range(CHANNELS)]
    spread = [[0] + [rng.randrange(14) for _ in range(LINES - 1)] for _ in range(CHANNELS)]
    start = [rng.randrange(210, 230) for _ in range(CHANNELS)]
    count = 40
    requests = tracking_requests(rng, 220, count, relative, spread, start, config.dead)
    first_tick = await bench.align()
    bench.open_window(first_tick, 3, 220 + count)
    bench.requests = requests
    periods = 220 + count + READ_LAG
    end = bench.window_start_cycle + PERIOD * (periods + 2) + 60

    # Stops of one to three cycles, each followed by enough periods for the
    # backlog to drain
    first_issue = bench.window_start_cycle + PERIOD * (220 + READ_LAG)
    for burst in range(4):
        await bench.run(first_issue + PERIOD * (2 + 8 * burst) + rng.randrange(PERIOD) - bench.cycle)
        bench.stop_probability = 1.0
        await bench.run(1 + burst % 3)
        bench.stop_probability = 0.0
    await bench.run(end - bench.cycle)

    check_accepts(bench)
    samples, _ = bench.captured_samples(config, periods)
    model = BufferModel(samples)
    results = [model.step(r) for r in requests]
    checked = check_transfers(bench, results, exact_timing=False)
    assert checked > 100
    assert any(t["fault"] for t in bench.transfers), "no stop made an issue late"
    assert bench.fault_events == sum(t["fault"] for t in bench.transfers)


@cocotb.test()
async def late_wake(dut):
    """Compute clock from the wake at sample 60: empty windows, schedule and
    range checks from there, quiet outputs once the clock stops."""
    rng = random.Random(simulation.seed() + 7)
    config = Config(rng)
    bench = Bench(dut, rng)
    bench.wake_sample = 60
    bench.gate_from_wake = True
    await bench.start(config)

    first = 60
    count = 32
    plans = {
        0: (MAX_RELATIVE, [0, 0, 0, 0]),
        1: (-MAX_RELATIVE, [0, 3, 6, 13]),
        2: (MAX_RELATIVE + 1, [0, 0, 0, 0]),
        3: (-MAX_RELATIVE - 24, [0, 0, 0, 0]),
        4: (0, [0, 1, 2, 22]),
        5: (-40, [13, 0, 7, 2]),
        6: (MAX_RELATIVE - 13, [13, 13, 0, 13]),
        7: (17, [0, 0, 0, 0]),
    }
    requests = []
    for n in range(first, first + count):
        for c in range(CHANNELS):
            relative, spread = plans[c]
            delays = [max(n + relative + d, 0) for d in spread]
            phases = [rng.randrange(64) for _ in range(LINES)]
            weight = rng.randrange(1, 1 << 15) if n >= first + c else 0
            requests.append(Request(n, c, delays, phases, weight))

    model, results, periods, _ = await run_window(bench, config, requests, first + count)
    assert not bench.access_errors, bench.access_errors[:5]
    faulted = {r.request.channel for r in results if r.fault}
    # Channel 2 reads a word not yet written, channel 4 spreads past the
    # window, and channel 3 clips to sample 0, which is still held.
    assert faulted == {2, 4}, f"faulted channels {sorted(faulted)}"
    checked = check_transfers(bench, results, clean_channels={0, 1, 3, 5, 6, 7})
    assert checked > 150
    assert bench.reads == model.reads, f"{bench.reads} reads, model {model.reads}"
    assert bench.fault_events == sum(r.fault for r in results)

    # Once the compute clock stops, everything that leaves the scheduler is low
    bench.compute_until = bench.cycle + 3
    for _ in range(3 * PERIOD):
        await bench.run(1)
        assert int(dut.eng_valid.value) == 0
        assert int(dut.fault_event.value) == 0
        assert int(dut.bank_en.value) == 0
        assert int(dut.u_buffer.u_scheduler.o_issue_valid.value) == 0
        assert int(dut.u_buffer.u_scheduler.o_load_valid.value) == 0


def resume_requests(rng, wake, count, resume, lead):
    """Delays of one window from its wake at sample w, with resume point R.

    With R = w - 264 every channel but 7 starts at the lowest delay that
    rule V9 allows, w - 248, and channel 7 starts with its base word just
    below R. With a later R (lead below 264) each channel starts with its
    base word on one side of R, alternating by channel and phase. With
    R = w - 24 that word below R is the newest one written before the
    pause. Every channel then keeps its delay relative to n.
    """
    requests = []
    start = []
    for c in range(CHANNELS):
        below = (c + resume) % 2 == 0
        if lead == RECORD_LEAD and c < CHANNELS - 1:
            low = wake - MAX_RELATIVE
        elif lead == EARLY_LEAD and below:
            word = (WAKE_PERIOD - WORD_SAMPLES + c) // WORD_SAMPLES
            low = WORD_SAMPLES * word - c + 1
        elif lead == RECORD_LEAD or below:
            word = (resume - 1 + c) // WORD_SAMPLES
            low = WORD_SAMPLES * word - c + 1
        else:
            word = (resume + c + WORD_SAMPLES - 1) // WORD_SAMPLES
            low = WORD_SAMPLES * word - c + 1
        start.append(low - wake)
    spread = [[0] + [rng.randrange(MAX_SPREAD + 1) for _ in range(LINES - 1)] for _ in range(CHANNELS)]
    for c in range(CHANNELS):
        rng.shuffle(spread[c])
    for n in range(wake, wake + count):
        for c in range(CHANNELS):
            delays = [n + start[c] + d for d in spread[c]]
            phases = [rng.randrange(64) for _ in range(LINES)]
            requests.append(Request(n, c, delays, phases, rng.randrange(1, 1 << 15)))
    return requests


@cocotb.test()
async def resume_point(dut):
    """A pause from period 242 to a resume at R, in every phase of R mod 8:
    writes against the packing and storage rules, words before R faulted
    at the read, and the lowest delay at the wake clean when R = w - 264."""
    rng = random.Random(simulation.seed() + 10)
    count = 24
    clock = True
    cover = 0
    for phase in range(WORD_SAMPLES):
        for lead in (RECORD_LEAD, RECORD_LEAD - 3 * WORD_SAMPLES, EARLY_LEAD):
            config = Config(rng)
            bench = Bench(dut, rng)
            resume = WORD_SAMPLES * rng.randrange(31, 40) + phase
            wake = resume + lead
            bench.wake_sample = wake
            bench.resume_sample = resume
            bench.gate_from_wake = True
            await bench.start(config, clock=clock)
            clock = False
            requests = resume_requests(rng, wake, count, resume, lead)
            where = f"R {resume}, w {wake}"

            model, results, periods, _ = await run_window(bench, config, requests, wake + count)
            assert not bench.access_errors, f"{where}: {bench.access_errors[:5]}"
            written = check_writes(bench, resume, periods)
            assert bench.writes == written, f"{where}: {bench.writes} writes, expected {written}"
            first = {r.request.channel: r for r in results if r.request.sample == wake}
            if lead == RECORD_LEAD:
                faulted = [c for c in range(CHANNELS - 1) if first[c].fault]
                assert not faulted, f"{where}: model faults channels {faulted} at delay w - 248"
                assert first[CHANNELS - 1].fault, f"{where}: model does not fault a word before R"
            else:
                expected = {c for c in range(CHANNELS) if (c + resume) % 2 == 0}
                faulted = {c for c, r in first.items() if r.before_resume}
                assert faulted == expected, f"{where}: model faults {sorted(faulted)} before R"
            if lead == EARLY_LEAD:
                # The faulted base words were written in this window
                for c in expected:
                    base = (min(first[c].request.delays) - 1 + c) // WORD_SAMPLES
                    period = WORD_SAMPLES * base - c + WORD_SAMPLES - 1
                    assert period < WAKE_PERIOD, f"{where}: channel {c} base word written in period {period}"
            # Data after a fault is not specified, so only channels without one are compared
            clean = {c for c in range(CHANNELS)} - {r.request.channel for r in results if r.fault}
            checked = check_transfers(bench, results, clean_channels=clean)
            assert checked == count * len(clean), f"{where}: {checked} windows compared"
            assert bench.reads == model.reads, f"{where}: {bench.reads} reads, model {model.reads}"
            assert bench.fault_events == sum(r.fault for r in results), f"{where}: fault events"
            cover += sum(1 for r, t in zip(results, bench.transfers) if r.before_resume and t["fault"])
    dut._log.info(f"cover C24 read faulted before the resume point: {cover}")
    assert cover > 0


@cocotb.test()
async def backlog_overflow(dut):
    """Stops longer than the backlog, one of them over the window's last
    sample: every request leaves once and in order, a lost one with weight
    zero and the fault flag, one fault event per lost or late weighted
    transfer."""
    rng = random.Random(simulation.seed() + 6)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)

    relative = [rng.randrange(-50, 100) for _ in range(CHANNELS)]
    spread = [[0] + [rng.randrange(14) for _ in range(LINES - 1)] for _ in range(CHANNELS)]
    first, count = 100, 24
    last_sample = first + count - 1
    requests = tracking_requests(rng, first, count, relative, spread, [first] * CHANNELS, config.dead)
    for request in requests:
        request.last = request.sample == last_sample
    first_tick = await bench.align()
    bench.open_window(first_tick, 3, first + count)
    bench.requests = requests
    periods = first + count + READ_LAG
    # The lost ones leave at one per cycle after the last stop
    end = bench.window_start_cycle + PERIOD * (periods + 2) + 60 + 8 * CHANNELS * PERIOD

    def slot_cycle(request):
        return bench.window_start_cycle + PERIOD * (request.sample + READ_LAG) + request.channel

    # A stop of 20 cycles while every channel issues, then one from six
    # periods before the last sample's slots to two periods after them
    first_issue = bench.window_start_cycle + PERIOD * (first + READ_LAG)
    stops = [(first_issue + PERIOD * 4 + 2, 20)]
    stops.append((first_issue + PERIOD * (count - 7), PERIOD * 9))
    for start, length in stops:
        await bench.run(start - bench.cycle)
        bench.stop_probability = 1.0
        await bench.run(length)
        bench.stop_probability = 0.0
    await bench.run(end - bench.cycle)
    check_accepts(bench)

    keys = [(t["sample"], t["channel"]) for t in bench.transfers]
    wanted = [r.key for r in requests]
    differ = next((i for i, (a, b) in enumerate(zip(keys, wanted)) if a != b), min(len(keys), len(wanted)))
    assert keys == wanted, (f"{len(keys)} transfers for {len(wanted)} requests, first difference at "
                            f"{differ}: {keys[differ:differ + 3]}, requests {wanted[differ:differ + 3]}")
    lost = [t for t in bench.transfers if t["fault"] and t["weight"] == 0]
    faulted = sum(t["fault"] for t in bench.transfers)
    assert bench.fault_events == faulted, f"{bench.fault_events} fault events, {faulted} faulted transfers"
    for transfer, request in zip(bench.transfers, requests):
        where = f"sample {request.sample} channel {request.channel}"
        assert transfer["last"] == int(request.last), f"{where}: last flag {transfer['last']}"
        assert transfer["window_id"] == request.window, f"{where}: window id"
        if transfer not in lost:
            assert transfer["weight"] == request.weight, f"{where}: weight"

    # Each stop loses a run of channel samples. The first crosses a sample
    # boundary, and the second takes every channel sample whose slot falls
    # in the stop past the eight of the backlog and the one of the stage.
    for start, length in stops:
        due = [r.key for r in requests if start <= slot_cycle(r) < start + length]
        run = [(t["sample"], t["channel"]) for t in lost if start <= slot_cycle(requests[keys.index(
            (t["sample"], t["channel"]))]) < start + length]
        assert run, f"stop at cycle {start}: nothing lost"
        assert run == due[len(due) - len(run):], f"stop at cycle {start}: lost {run} are not the last due"
        assert len(run) >= len(due) - 9, f"stop at cycle {start}: {len(run)} lost of {len(due)} due"
    assert len({t["sample"] for t in lost if t["sample"] < last_sample - 6}) >= 2, "no loss across a sample"
    assert (last_sample, CHANNELS - 1) in [(t["sample"], t["channel"]) for t in lost], \
        "channel 7 of the last sample not lost"

    # Transfers before the first stop are exact, and late weighted ones faulted
    samples, _ = bench.captured_samples(config, periods)
    model = BufferModel(samples)
    results = {r.key: model.step(r) for r in requests}
    clean = [t for t in bench.transfers if t["presented"] < stops[0][0]]
    assert len(clean) > 8
    for transfer in clean:
        expected = results[(transfer["sample"], transfer["channel"])]
        assert transfer["fault"] == int(expected.fault)
        if expected.window is not None and not expected.fault:
            assert transfer["window"] == expected.window
    late = [t for t in bench.transfers if t["presented"] >= stops[0][0] and t["weight"]]
    assert all(t["fault"] for t in late if t["presented"] > slot_cycle(requests[keys.index(
        (t["sample"], t["channel"]))])), "late weighted transfer not faulted"


@cocotb.test()
async def backlog_abandon(dut):
    """A stop held from ten periods before the window's last sample past its
    last slot leaves a full backlog and a run of lost transfers. An
    abandonment pulse while they wait clears both: nothing more leaves, no
    fault event follows, and every transfer handed on before it is a prefix of
    the requests in order."""
    rng = random.Random(simulation.seed() + 12)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)

    relative = [rng.randrange(-50, 100) for _ in range(CHANNELS)]
    spread = [[0] + [rng.randrange(14) for _ in range(LINES - 1)] for _ in range(CHANNELS)]
    first, count = 100, 24
    requests = tracking_requests(rng, first, count, relative, spread, [first] * CHANNELS, config.dead)
    for request in requests:
        request.last = request.sample == first + count - 1
    first_tick = await bench.align()
    bench.open_window(first_tick, 3, first + count)
    bench.requests = requests
    issue = bench.window_start_cycle + PERIOD * (first + READ_LAG)
    last_slot = issue + PERIOD * (count - 1) + CHANNELS - 1
    stop_start = issue + PERIOD * (count - 10)
    bench.abandon_cycle = last_slot + 40

    await bench.run(stop_start - bench.cycle)
    bench.stop_probability = 1.0
    await bench.run(bench.abandon_cycle - bench.cycle)
    issue_unit = dut.u_buffer.u_scheduler.u_issue
    assert int(issue_unit.lost_r.value) >> (len(issue_unit.lost_r.value) - 1) == 1, "no lost run waits"
    assert int(issue_unit.backlog_empty.value) == 0, "the backlog is empty before the abandonment"
    handed_on = len(bench.transfers)
    events = bench.fault_events
    await bench.run(6)
    bench.stop_probability = 0.0
    await bench.run(300)

    assert len(bench.transfers) == handed_on, f"{len(bench.transfers) - handed_on} transfers after the abandonment"
    assert bench.fault_events == events, f"{bench.fault_events - events} fault events after the abandonment"
    keys = [(t["sample"], t["channel"]) for t in bench.transfers]
    wanted = [r.key for r in requests]
    assert keys == wanted[:len(keys)], "the transfers before the abandonment are not the requests in order"
    dropped = len(wanted) - len(keys)
    faulted = sum(t["fault"] for t in bench.transfers)
    assert dropped > 8, f"only {dropped} requests dropped"
    assert faulted <= events <= faulted + dropped, (
        f"{events} fault events for {faulted} faulted transfers and {dropped} dropped")


@cocotb.test()
async def idle_hold(dut):
    """The beat hold register and the arrival count keep their values while
    the block is disabled."""
    rng = random.Random(simulation.seed() + 8)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)
    hold = dut.u_front.g_stream[0].hold_r

    first = rng.getrandbits(256)
    dut.afe_tvalid.value = 1
    dut.afe_tdata.value = first
    await FallingEdge(dut.clk)
    assert int(hold.value) == first, "beat not held while enabled"

    dut.enable.value = 0
    await FallingEdge(dut.clk)
    count = int(dut.u_front.g_stream[0].count_r.value)
    for _ in range(3 * PERIOD):
        dut.afe_tvalid.value = 1
        dut.afe_tdata.value = rng.getrandbits(256)
        await FallingEdge(dut.clk)
        assert int(hold.value) == first, "hold register loaded while disabled"
        assert int(dut.u_front.g_stream[0].count_r.value) == count, "arrival count moved while disabled"

    last = rng.getrandbits(256)
    dut.enable.value = 1
    dut.afe_tdata.value = last
    await FallingEdge(dut.clk)
    dut.afe_tvalid.value = 0
    assert int(hold.value) == last, "beat not held after enable"


@cocotb.test()
async def trigger_phase(dut):
    """Triggers accepted one to nine cycles before the tick of period 0, so
    the beat of sample 0 arrives before or after the trigger."""
    rng = random.Random(simulation.seed() + 9)
    length = 12
    for accept_lead in range(1, PERIOD + 1):
        config = Config(rng)
        bench = Bench(dut, rng)
        await bench.start(config, clock=accept_lead == 1)
        spread = [[0, 1, 2, 3] for _ in range(CHANNELS)]
        requests = tracking_requests(rng, 0, length, [1] * CHANNELS, spread, [0] * CHANNELS, config.dead)
        first_tick = await bench.align()
        bench.open_window(first_tick, 3, length, accept_lead=accept_lead)
        bench.requests = requests
        periods = length + READ_LAG
        await bench.run(bench.window_start_cycle + PERIOD * (periods + 2) + 40 - bench.cycle)
        check_accepts(bench)

        # The beat of sample 0 arrives five cycles before the tick
        first_beat = max(t for t in bench.beats if t < bench.window_start_cycle)
        where = f"trigger {accept_lead} cycles before the tick, sample 0 beat {bench.window_start_cycle - first_beat} before"
        samples, missing = bench.captured_samples(config, periods)
        assert not missing, f"{where}: samples {missing} missing"
        assert bench.missing_events == 0, f"{where}: {bench.missing_events} missing events"
        model = BufferModel(samples)
        results = [model.step(r) for r in requests]
        checked = check_transfers(bench, results)
        assert checked > 6 * length, f"{where}: {checked} windows compared"


@cocotb.test()
async def stream_errors(dut):
    """Missing and extra beats while recording, and zero samples for a gap."""
    rng = random.Random(simulation.seed() + 4)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)
    bench.skip_beats = {12, 20}
    bench.extra_beats = {16}

    relative = [rng.randrange(-10, 10) for _ in range(CHANNELS)]
    spread = [[0, 1, 2, 3] for _ in range(CHANNELS)]
    start = [20] * CHANNELS
    requests = tracking_requests(rng, 20, 24, relative, spread, start, config.dead)
    model, results, periods, missing = await run_window(bench, config, requests, 44)
    assert len(missing) == 2, f"missing samples {missing}"
    assert bench.missing_events == 2
    assert bench.extra_total == 1
    checked = check_transfers(bench, results)
    assert checked > 100


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset mid-window, then a beat in the first cycle after reset."""
    rng = random.Random(simulation.seed() + 5)
    config = Config(rng)
    bench = Bench(dut, rng)
    await bench.start(config)
    relative = [0] * CHANNELS
    spread = [[0, 1, 2, 3] for _ in range(CHANNELS)]
    requests = tracking_requests(rng, 0, 20, relative, spread, [1] * CHANNELS, config.dead)
    first_tick = await bench.align()
    bench.open_window(first_tick, 1, 20)
    bench.requests = requests
    await bench.run(PERIOD * 280)
    assert bench.transfers, "no transfer before the reset"

    # Reset with the stream running and a request waiting
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.afe_tready.value) == 0
        assert int(dut.dly_stop.value) == 1, "request accepted in reset"
    assert int(dut.eng_valid.value) == 0
    assert int(dut.tick_locked.value) == 0
    dut.afe_tvalid.value = 1
    dut.afe_tdata.value = rng.getrandbits(256)
    dut.recording.value = 0
    dut.window_start.value = 0
    dut.dly_valid.value = 0
    dut.rst_n.value = 1

    # The beat in the first cycle after reset aligns the tick
    await FallingEdge(dut.clk)
    assert int(dut.afe_tready.value) == 1
    dut.afe_tvalid.value = 0
    ticks = []
    for cycle in range(1, 20):
        if int(dut.tick.value):
            ticks.append(cycle)
        assert int(dut.eng_valid.value) == 0
        assert int(dut.bank_en.value) == 0
        await FallingEdge(dut.clk)
    assert ticks[:2] == [TICK_LEAD, TICK_LEAD + PERIOD], f"ticks after reset {ticks}"
    assert int(dut.tick_locked.value) == 1


class RecordGatedBench(Bench):
    """Recording clock enabled as the power controller drives it: stopped
    from the end of reset, running while recording outside a pause, and
    after recording falls until the first beat or for two periods."""

    def __init__(self, dut, rng):
        super().__init__(dut, rng)
        self.tail_left = 0

    async def start(self, config, clock=True):
        await super().start(config, clock)
        self.dut.record_enable.value = 0

    def drive_window(self):
        super().drive_window()
        recording = (
            self.recording_from is not None
            and self.recording_from <= self.cycle < self.recording_until
        )
        paused = (
            self.window_start_cycle is not None
            and self.resume_sample != 0
            and self.period_cycle(WAKE_PERIOD) <= self.cycle < self.period_cycle(self.resume_sample)
        )
        enabled = (recording and not paused) or (not recording and self.tail_left > 0)
        if recording:
            self.tail_left = 2 * PERIOD
        elif self.tail_left:
            self.tail_left = 0 if int(self.dut.beat_valid.value) else self.tail_left - 1
        self.dut.record_enable.value = int(enabled)


@cocotb.test()
async def record_clock_after_reset(dut):
    """Reset in a window after its resume pulse, then a window whose trigger
    is accepted one cycle before the tick, so the recording clock takes its
    first edge after reset in the cycle of window_start. Every write of the
    new window lands at its bank and row and every window read matches."""
    rng = random.Random(simulation.seed() + 11)

    # Window with a resume point, reset after the resume
    config = Config(rng)
    bench = RecordGatedBench(dut, rng)
    resume = WORD_SAMPLES * rng.randrange(31, 40) + rng.randrange(1, WORD_SAMPLES)
    bench.resume_sample = resume
    bench.wake_sample = resume + RECORD_LEAD
    await bench.start(config)
    first_tick = await bench.align()
    bench.open_window(first_tick, 3, bench.wake_sample + 8)
    await bench.run(bench.period_cycle(resume + 2 * WORD_SAMPLES) - bench.cycle)
    resumed = [address % ROWS for cycle, _, address in bench.write_log if cycle >= bench.period_cycle(resume)]
    assert resumed and all(resumed), f"rows {resumed} written after the resume at R {resume}"

    # New window from the first recording edge after reset
    config = Config(rng)
    bench = RecordGatedBench(dut, rng)
    await bench.start(config, clock=False)
    length = 20
    spread = [[0] + [rng.randrange(MAX_SPREAD + 1) for _ in range(LINES - 1)] for _ in range(CHANNELS)]
    requests = tracking_requests(rng, 0, length, [1] * CHANNELS, spread, [0] * CHANNELS, config.dead)
    first_tick = await bench.align()
    bench.open_window(first_tick, 3, length, accept_lead=1)
    bench.requests = requests
    periods = length + READ_LAG
    await bench.run(bench.window_start_cycle + PERIOD * (periods + 2) + 40 - bench.cycle)
    check_accepts(bench)

    assert not bench.access_errors, bench.access_errors[:5]
    seen = {}
    for cycle, bank, address in bench.write_log:
        seen.setdefault((cycle - bench.window_start_cycle) // PERIOD, []).append((bank, address))
    expected = {p: [word] for p, word in written_words(0, periods).items()}
    wrong = [(p, seen.get(p), expected.get(p)) for p in sorted(set(seen) | set(expected))
             if seen.get(p) != expected.get(p)]
    assert not wrong, f"(period, written, expected) {wrong[:4]}"
    samples, missing = bench.captured_samples(config, periods)
    assert not missing, f"samples {missing} missing"
    model = BufferModel(samples)
    results = [model.step(r) for r in requests]
    checked = check_transfers(bench, results)
    assert checked > 6 * length, f"{checked} windows compared"
    assert bench.reads == model.reads, f"{bench.reads} reads, model {model.reads}"
    assert bench.fault_events == 0


# ============================================================================
# Runner
# ============================================================================

TESTS = [
    "window_tracking",
    "delay_bounds",
    "window_faults",
    "engine_stop",
    "backlog_overflow",
    "backlog_abandon",
    "late_wake",
    "resume_point",
    "idle_hold",
    "trigger_phase",
    "stream_errors",
    "reset_in_traffic",
    "record_clock_after_reset",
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
        simulation.DV / "unit" / "tb_sample_buffer.sv",
        simulation.FORMAL / "gmb_fv_bind_buffer.sv",
    ]
    return simulation.build(TOPLEVEL, sources, name="sample_buffer")


@pytest.mark.parametrize("testcase", TESTS)
def test_sample_buffer(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_sample_buffer", testcase=testcase)
