# ============================================================================
# power.py  Gated clock runs and SRAM accesses of every slice
# ============================================================================

from dataclasses import dataclass

import numpy as np

from .arithmetic import weights
from .build import CHANNELS_PER_SLICE, READ_LAG
from .fixed import buffer_schedule
from .schedule import (NEVER_WAKE, WAKE_PERIOD, recorded_words, resume_points, wake_schedule,
                       write_periods)

# ============================================================================
# Constants
# ============================================================================

CYCLES_PER_PERIOD = 9
WRITE_SLOT        = 8
BEAT_SLOT         = 1
LAST_READ_SLOT    = CHANNELS_PER_SLICE - 1


def period_cycle(period, slot=0):
    """Cycle of a slot counted from the tick of period 0 of the window."""
    return CYCLES_PER_PERIOD * period + slot


# ============================================================================
# SRAM accesses of each slice
# ============================================================================


def slice_writes(bank, build, wake):
    """Buffer words each slice writes in one window under its recording schedule."""
    words = recorded_words(bank, wake)
    result = []
    for index in range(build.slices):
        members = words[CHANNELS_PER_SLICE * index:CHANNELS_PER_SLICE * (index + 1)]
        result.append(sum(last - first + 1 for ranges in members for first, last in ranges))
    return result


def slice_reads(delays, weight, build):
    """Fill and advance reads of each slice's read scheduler in one window."""
    result = []
    for index in range(build.slices):
        members = slice(CHANNELS_PER_SLICE * index, CHANNELS_PER_SLICE * (index + 1))
        _, _, counts = buffer_schedule(delays[members], weight[members])
        result.append(counts["fill_reads"] + counts["advance_reads"])
    return result


# ============================================================================
# Clock spans of one window
# ============================================================================


@dataclass
class SlicePower:
    wake: int
    resume: int             # R_k, 0 when the slice does not pause
    compute_first: int      # first compute-enabled cycle, None when the slice never wakes
    compute_last_min: int   # earliest cycle the handover of sample W - 1 can fall in
    writes: int
    reads: int
    write_periods: list     # periods with a buffer write, in slot 8

    @property
    def awake(self):
        return self.wake != NEVER_WAKE

    @property
    def paused(self):
        return self.resume != 0

    @property
    def compute_cycles_min(self):
        if not self.awake:
            return 0
        return self.compute_last_min - self.compute_first + 1


@dataclass
class WindowPower:
    """Gate enables of every slice for one window.

    Cycles count from the tick of period 0. ``recording`` is high from the
    cycle after the accepted trigger until the tick of period W + L, where it
    falls. The recording clock of a slice that wakes with R_k zero follows it.
    That of a slice with R_k nonzero stops at the tick of period 242 and
    restarts at the tick of period R_k, and that of a slice that never wakes
    stops at the same tick and restarts when ``recording`` falls. After the
    fall every recording clock runs until the
    first beat, that beat's cycle included, and for at most 18 cycles. The
    ingress front presents a beat in slot 1 of every period while the block
    is enabled, so the run ends in slot 1 of period W + L. The compute clock
    of an awake slice starts exactly at the tick of period w_k + 242 and ends
    with the handover of sample W - 1, whose cycle depends on the cascade's
    stop, so only its earliest cycle is given: slot 7 of period W - 1 + L, in
    which the last channel sample is presented to the line engines.
    """

    length: int
    skip: bool
    record_stop: int        # first cycle a slice that never wakes records no more
    record_fall: int        # first cycle with recording low
    record_last: int        # cycle of the first beat after the fall
    slices: list

    @property
    def wake(self):
        return [item.wake for item in self.slices]

    @property
    def resume(self):
        return [item.resume for item in self.slices]

    def record_runs(self, index, accept_offset):
        """Recording-clock runs of slice ``index``, with the trigger accepted
        ``accept_offset`` cycles from the tick of period 0 (a negative number)."""
        first = accept_offset + 1
        item = self.slices[index]
        if item.awake and not item.paused:
            return [(first, self.record_last)]
        restart = period_cycle(item.resume) if item.paused else self.record_fall
        return [(first, self.record_stop - 1), (restart, self.record_last)]

    def record_cycles(self, accept_offset):
        """Recording-clock cycles summed over every slice."""
        return sum(end - start + 1
                   for index in range(len(self.slices))
                   for start, end in self.record_runs(index, accept_offset))

    @property
    def compute_cycles_min(self):
        return sum(item.compute_cycles_min for item in self.slices)

    @property
    def sram_accesses(self):
        return sum(item.writes + item.reads for item in self.slices)


def window_power(record, bank, build, result=None, skip=False):
    """Power schedule of one window. result is the fixed-point model's Beamformed
    output, needed for the read counts of a window that is not skipped."""
    window = bank.window
    wake = wake_schedule(record, bank, build, skip=skip)
    resume = resume_points(wake)
    writes = slice_writes(bank, build, wake)
    if skip:
        reads = [0] * build.slices
    else:
        if result is None:
            raise ValueError("the read counts need the model's delays and weights")
        reads = slice_reads(result.delays, result.weights, build)

    slices = []
    for index in range(build.slices):
        awake = wake[index] != NEVER_WAKE
        slices.append(SlicePower(
            wake=wake[index],
            resume=resume[index],
            compute_first=period_cycle(wake[index] + WAKE_PERIOD) if awake else None,
            compute_last_min=period_cycle(window - 1 + READ_LAG, LAST_READ_SLOT) if awake else None,
            writes=writes[index],
            reads=reads[index],
            write_periods=write_periods(bank, wake, index),
        ))
        if not awake and reads[index]:
            raise AssertionError(f"slice {index} reads without waking")
    return WindowPower(
        length=window,
        skip=skip,
        record_stop=period_cycle(WAKE_PERIOD),
        record_fall=period_cycle(window + READ_LAG),
        record_last=period_cycle(window + READ_LAG, BEAT_SLOT),
        slices=slices,
    )


def issued_before_wake(record, bank, build, wake):
    """Channel samples with a nonzero weight before their slice's wake sample, which must be none."""
    n = np.arange(bank.window, dtype=np.int64)
    weight = weights(record, bank, n) != 0
    count = 0
    for index, sample in enumerate(wake):
        members = weight[CHANNELS_PER_SLICE * index:CHANNELS_PER_SLICE * (index + 1)]
        count += int(np.count_nonzero(members[:, :min(sample, bank.window)]))
    return count
