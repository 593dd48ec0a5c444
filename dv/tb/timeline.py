# ============================================================================
# timeline.py  Cycle-exact AFE transport model and trigger driver
# ============================================================================

from collections import Counter

import numpy as np
from cocotb.triggers import RisingEdge

from tb import regs

PERIOD = regs.CYCLES_PER_PERIOD
LANES = 16
EXTRA_LEAD = 3


class WatchdogExpired(AssertionError):
    """The test ran past its cycle budget."""


class Timeline:
    """Drives every AFE stream and the trigger from one per-cycle loop.

    Stream ``s`` delivers beat ``k`` in stream cycle ``9 k + phase[s]``,
    counted from the origin set by ``start_streams``. The block places its
    tick five cycles after the first beat, so tick ``k`` falls in stream
    cycle ``9 k + 5`` when the earliest phase is 0.
    """

    def __init__(self, dut, num_streams, phases, noise_seed=1, cover=None):
        if len(phases) != num_streams:
            raise ValueError("one phase per stream is needed")
        if min(phases) != 0 or max(phases) > regs.MAX_SKEW:
            raise ValueError(f"phases {phases} must start at 0 and span at most {regs.MAX_SKEW}")
        self.dut = dut
        self.clock = dut.clk
        self.num_streams = num_streams
        self.phases = list(phases)
        self.valid = [getattr(dut, f"afe{s}_tvalid") for s in range(num_streams)]
        self.data = [getattr(dut, f"afe{s}_tdata") for s in range(num_streams)]
        self.trig_valid = dut.trig_valid
        self.trig_tx_index = dut.trig_tx_index
        self.trig_frame_start = dut.trig_frame_start
        self.noise = np.random.default_rng(noise_seed)

        self.cycle = 0
        self.origin = None
        self.windows = []
        self.missing = set()
        self.extra = set()
        self.triggers = {}
        self.trigger_log = []
        self.actions = {}
        self.cover = Counter() if cover is None else cover
        if max(self.phases) == regs.MAX_SKEW:
            self.cover["C3 skew of 4 cycles"] += 1
        if num_streams > 1 and sorted(self.phases)[1] - min(self.phases) == regs.MAX_SKEW:
            self.cover["C3 skew of -4 cycles"] += 1
        self.beats_sent = [0] * num_streams
        self.limit = None
        self.limit_reason = ""
        self.expired = None
        self._valid_state = [0] * num_streams

        for s in range(num_streams):
            self.valid[s].value = 0
            self.data[s].value = 0
        self.trig_valid.value = 0
        self.trig_tx_index.value = 0
        self.trig_frame_start.value = 0

    # ========================================================================
    # Control
    # ========================================================================

    def set_watchdog(self, cycles, reason="test"):
        self.limit = self.cycle + int(cycles)
        self.limit_reason = reason

    def start_streams(self, delay=2):
        """Beat 0 of the earliest stream arrives ``delay`` cycles from now."""
        self.origin = self.cycle + delay
        self.windows = []
        self.missing = set()
        self.extra = set()
        self.beats_sent = [0] * self.num_streams

    def stop_streams(self):
        self.origin = None

    def stream_cycle(self):
        return None if self.origin is None else self.cycle - self.origin

    def tick_cycle(self, beat):
        """Stream cycle of the tick that captures ``beat``."""
        return PERIOD * beat + regs.TICK_LEAD

    def first_sample_beat(self, stream_cycle):
        """Beat taken as sample 0 by a trigger accepted in ``stream_cycle``."""
        return max(0, -(-(stream_cycle - regs.TICK_LEAD + 1) // PERIOD))

    def current_beat(self):
        return self.stream_cycle() // PERIOD

    # ========================================================================
    # Stimulus
    # ========================================================================

    def add_window(self, first_beat, lanes):
        """Deliver ``lanes[s][m]`` (16 containers of 16 bits) as beat ``first_beat + m``."""
        streams = []
        count = None
        for s in range(self.num_streams):
            block = np.asarray(lanes[s], dtype=np.int64)
            if block.ndim != 2 or block.shape[1] != LANES:
                raise ValueError("each stream needs a beats x 16 container block")
            containers = (block & 0xFFFF).astype("<u2")
            streams.append([int.from_bytes(row.tobytes(), "little") for row in containers])
            count = block.shape[0] if count is None else min(count, block.shape[0])
        self.windows.append((first_beat, count, streams))

    def drop_beat(self, stream, beat):
        self.missing.add((stream, beat))

    def add_extra_beat(self, stream, beat):
        """A discarded beat of noise three cycles ahead of the real one."""
        self.extra.add((stream, beat))

    def schedule_trigger(self, stream_cycle, tx_index, frame_start):
        if stream_cycle <= self.stream_cycle():
            raise ValueError("trigger scheduled in the past")
        self.triggers[stream_cycle] = (tx_index & 0xFFF, int(bool(frame_start)))

    def next_trigger_cycle(self, earliest, margin=2):
        """First stream cycle from ``earliest`` at least ``margin`` cycles from a tick."""
        cycle = earliest
        while True:
            offset = (cycle - regs.TICK_LEAD) % PERIOD
            if margin <= offset <= PERIOD - margin:
                return cycle
            cycle += 1

    def beat_word(self, stream, beat):
        for first, count, streams in self.windows:
            if first <= beat < first + count:
                return streams[stream][beat - first]
        lanes = self.noise.integers(-512, 512, LANES).astype("<u2")
        return int.from_bytes(lanes.tobytes(), "little")

    def noise_word(self):
        return int.from_bytes(self.noise.bytes(32), "little")

    # ========================================================================
    # Per-cycle loop
    # ========================================================================

    async def run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            if self.limit is not None and self.cycle > self.limit and self.expired is None:
                self.expired = f"cycle watchdog expired after {self.cycle} cycles ({self.limit_reason})"
                self.dut._log.error(self.expired)
                raise WatchdogExpired(self.expired)
            tau = self.stream_cycle()
            if tau is not None and tau in self.actions:
                self.actions.pop(tau)()
            self._drive_streams()
            self._drive_trigger()

    def _drive_streams(self):
        tau = self.stream_cycle()
        for s in range(self.num_streams):
            want = 0
            if tau is not None and tau >= 0:
                offset = tau - self.phases[s]
                if offset >= 0 and offset % PERIOD == 0:
                    beat = offset // PERIOD
                    if (s, beat) not in self.missing:
                        self.data[s].value = self.beat_word(s, beat)
                        self.beats_sent[s] += 1
                        want = 1
                    else:
                        self.cover[f"C1 missing beat on stream {s}"] += 1
                elif offset + EXTRA_LEAD >= 0 and (offset + EXTRA_LEAD) % PERIOD == 0:
                    beat = (offset + EXTRA_LEAD) // PERIOD
                    if (s, beat) in self.extra:
                        self.cover[f"C2 extra beat on stream {s}"] += 1
                        self.data[s].value = self.noise_word()
                        self.beats_sent[s] += 1
                        want = 1
            if want != self._valid_state[s]:
                self.valid[s].value = want
                self._valid_state[s] = want

    def _drive_trigger(self):
        tau = self.stream_cycle()
        request = self.triggers.pop(tau, None) if tau is not None else None
        if request is not None:
            tx_index, frame_start = request
            self.trig_valid.value = 1
            self.trig_tx_index.value = tx_index
            self.trig_frame_start.value = frame_start
            self.trigger_log.append((tau, tx_index, frame_start))
            self._trigger_high = True
        elif getattr(self, "_trigger_high", False):
            self.trig_valid.value = 0
            self.trig_frame_start.value = 0
            self._trigger_high = False
