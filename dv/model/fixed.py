# ============================================================================
# fixed.py  Bit-exact ingress, engine, cascade and corrector arithmetic
# ============================================================================

from dataclasses import dataclass

import numpy as np

from .arithmetic import coefficient_table, line_delays, weights
from .build import (CHANNELS_PER_SLICE, LANES_PER_STREAM, LINES_PER_GROUP, READ_LAG,
                    RING_WORDS, WAKE_LEAD)
from .schedule import first_samples, recorded_words, resume_points, wake_schedule


def saturate(value, bits):
    limit = 1 << (bits - 1)
    return np.clip(value, -limit, limit - 1)


def to_signed(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


# ============================================================================
# Ingress
# ============================================================================


def corrected_samples(lanes, bank, missing=None):
    """Corrected samples x of every channel, shape (channels, samples).

    lanes holds the captured 16-bit containers, shape (streams, samples, 16). missing is
    an optional boolean (streams, samples) array of missing beats, which read as zero.
    """
    lanes = np.asarray(lanes, dtype=np.int64)
    channels = np.arange(bank.channels)
    raw = to_signed(lanes[channels // LANES_PER_STREAM, :, bank.lane[channels]], 14)
    x = saturate(raw - bank.offset[:, None], 14)
    if missing is not None:
        flags = np.zeros((lanes.shape[0], x.shape[1]), dtype=bool)
        missing = np.asarray(missing, dtype=bool)[:, : x.shape[1]]
        flags[:, : missing.shape[1]] = missing
        x = np.where(flags[channels // LANES_PER_STREAM], 0, x)
    return x


# ============================================================================
# Line engines and slice accumulators
# ============================================================================


@dataclass
class Beamformed:
    delays: np.ndarray        # D_l, (channels, lines, W)
    weights: np.ndarray       # w, (channels, W)
    partials: np.ndarray      # P_l,k, (slices, lines, W)
    lines: np.ndarray         # V_l, (lines, W)
    issued: int               # issued channel-line operations
    window_fault: bool
    fault_samples: int        # channel samples with a window fault
    sram: dict                # buffer accesses of the window

    @property
    def group_sums(self):
        """Chain tokens in the order of sample, then group: (W, G, 4), V of lines 4 g to 4 g + 3."""
        return group_tokens(self.lines)

    @property
    def group_partials(self):
        """Slice accumulator tokens of every slice: (slices, W, G, 4)."""
        return np.stack([group_tokens(partials) for partials in self.partials])

    @property
    def integer_delays(self):
        return self.delays >> 6

    @property
    def phases(self):
        return self.delays & 63


def group_tokens(values):
    """Values of shape (lines, W) as group tokens (W, G, 4), line 4 g + j at [n, g, j]."""
    lines, window = values.shape
    groups = max(lines // LINES_PER_GROUP, 1)
    return values.reshape(groups, LINES_PER_GROUP, window).transpose(2, 0, 1)


def engine_outputs(x_channel, delays_channel, weight_channel):
    """z of one channel for its four lines, shape (lines, W)."""
    coefficients = coefficient_table()
    integer = delays_channel >> 6
    phase = delays_channel & 63
    index = integer[:, :, None] + np.arange(-1, 3)[None, None, :]
    inside = (index >= 0) & (index < x_channel.shape[0])
    taps = np.where(inside, x_channel[np.clip(index, 0, x_channel.shape[0] - 1)], 0)
    accumulator = np.sum(coefficients[phase] * taps, axis=2)
    y = (accumulator + 8192) >> 14
    z = (y * weight_channel[None, :] + 1024) >> 11
    return np.where(weight_channel[None, :] != 0, z, 0)


def beamform(x, record, bank, build):
    """Fixed-point line values V_l(n) of one window from corrected samples x."""
    window = bank.window
    n = np.arange(window, dtype=np.int64)
    delays = line_delays(record, bank.positions(), n)
    weight = weights(record, bank, n)
    count = len(record.sine)
    partials = np.zeros((build.slices, count, window), dtype=np.int64)
    for channel in range(build.channels):
        if not weight[channel].any():
            continue
        partials[channel // CHANNELS_PER_SLICE] += engine_outputs(x[channel], delays[channel], weight[channel])
    assert np.all(np.abs(partials) < 1 << 21), "partial sum exceeds 22 bits"
    lines = partials.sum(axis=0)
    assert np.all(np.abs(lines) < 1 << 26), "line value exceeds 27 bits"
    wake = wake_schedule(record, bank, build)
    resume = np.repeat(resume_points(wake), CHANNELS_PER_SLICE)
    if count > LINES_PER_GROUP:
        wake_samples_of = np.repeat(np.minimum(wake, window), CHANNELS_PER_SLICE)
        faults, fault_samples, sram = group_schedule(delays, weight, resume, fill_flags(record, bank, n),
                                                     wake_samples_of)
    else:
        faults, fault_samples, sram = buffer_schedule(delays, weight, resume)
    sram["writes"] = buffer_writes(bank, wake)
    sram["per_channel_sample"] = (sram["writes"] + sram["fill_reads"] + sram["advance_reads"]) / (
        build.channels * (window + READ_LAG))
    return Beamformed(
        delays=delays,
        weights=weight,
        partials=partials,
        lines=lines,
        issued=int(np.count_nonzero(weight)) * count,
        window_fault=faults,
        fault_samples=fault_samples,
        sram=sram,
    )


# ============================================================================
# Sample buffer schedule
# ============================================================================


def buffer_schedule(delays, weight, resume=None):
    """Window faults and SRAM accesses of the read scheduler for one window.

    Returns (any fault, faulted channel samples, access counts). Reads follow the
    buffer's rules: a fill of three words at the first issued sample, then one read per
    window advance. Words with a negative index are neither read nor counted. resume
    gives R_k of each channel's slice, and a word that starts before a nonzero R_k
    counts as not written.
    """
    channels = delays.shape[0]
    if resume is None:
        resume = np.zeros(channels, dtype=np.int64)
    fill_reads = advance_reads = 0
    fault_samples = 0
    for channel in range(channels):
        slot = channel % CHANNELS_PER_SLICE
        issued = np.nonzero(weight[channel])[0]
        if issued.size == 0:
            continue
        n = issued
        integer = delays[channel][:, n] >> 6
        base = (integer.min(axis=0) - 1 + slot) >> 3
        offsets = integer - 1 - (8 * base - slot)[None, :]
        fault = np.any((offsets < 0) | (offsets > 20), axis=0)

        # Words read per sample: fill at the first, the new top word on an advance
        jump = np.diff(base, prepend=base[0] - 3)
        fill = (jump > 1) | (np.arange(n.size) == 0)
        advance = jump == 1
        fault |= (jump < 0)
        newest = (n + READ_LAG - 2 + slot - 7) >> 3
        for first, mask in ((0, fill), (2, advance)):
            for word_offset in range(first, 3):
                word = base + word_offset
                real = mask & (word >= 0)
                fault |= real & ((word > newest) | (word < newest - (RING_WORDS - 1)))
                if resume[channel]:
                    fault |= real & (8 * word - slot < resume[channel])
                count = int(np.count_nonzero(real))
                if first == 0:
                    fill_reads += count
                else:
                    advance_reads += count
        fault_samples += int(np.count_nonzero(fault))
    return fault_samples > 0, fault_samples, {"fill_reads": fill_reads, "advance_reads": advance_reads}


FILL_LEAD     = 8
WINDOW_WORDS  = 4
REQUEST_SLOT  = READ_LAG - 2


def group_schedule(delays, weight, resume=None, fill=None, wake=None):
    """Window faults and SRAM reads of the group windows of every channel.

    A four-line window is the single window of release 1.1 (buffer_schedule).
    With two or four groups every channel follows the steps of a request in
    turn: tracking from the first request with the fill flag or a weight at
    or after its slice's wake sample, refill, advance or hold per group, a
    read of at most three readable words by the turn group, shared by every
    group whose lowest missing word it covers, and a fault for a weighted
    sample whose group lacks a word or a tap. ``fill`` is the fill flag of
    every channel and sample, ``wake`` the wake sample of each channel's
    slice. Returns (any fault, faulted channel samples, access counts).
    """
    channels, lines, window = delays.shape
    if lines <= LINES_PER_GROUP:
        return buffer_schedule(delays, weight, resume)
    groups = lines // LINES_PER_GROUP
    if resume is None:
        resume = np.zeros(channels, dtype=np.int64)
    if fill is None:
        fill = weight != 0
    if wake is None:
        wake = np.zeros(channels, dtype=np.int64)
    integer = delays >> 6
    fault_samples = 0
    counts = {"fill_reads": 0, "advance_reads": 0}
    for channel in range(channels):
        slot = channel % CHANNELS_PER_SLICE
        live = np.nonzero(fill[channel] | (weight[channel] != 0))[0]
        live = live[live >= wake[channel]]
        if live.size == 0:
            continue
        start = int(live[0])
        minimum = integer[channel].reshape(groups, LINES_PER_GROUP, window).min(axis=1)
        bases = ((minimum - 1 + slot) >> 3)[:, start:]
        group_delays = integer[channel, :, start:].reshape(groups, LINES_PER_GROUP, -1)
        offsets = group_delays - 1 - (8 * bases[:, None, :] - slot)
        tap_fault = np.any((offsets < 0) | (offsets > 20), axis=(0, 1))
        base = [0] * groups
        held = [0] * groups
        filling = [True] * groups
        tracking = False
        limit = int(resume[channel])
        for step, n in enumerate(range(start, window)):

            # Refill, advance or hold
            for group in range(groups):
                new = int(bases[group, step])
                if not tracking or not base[group] <= new <= base[group] + 1:
                    base[group], held[group] = new, 1 if new == -1 else 0
                    filling[group] = True
                elif new == base[group] + 1:
                    base[group], held[group] = new, max(held[group] - 1, 0)
            tracking = True

            # Read of the turn group, shared by every window it completes
            turn = (n + READ_LAG - 1) % groups
            first = base[turn] + held[turn]
            count = 0
            while count < min(3, WINDOW_WORDS - held[turn]):
                word = first + count
                start_sample = 8 * word - slot
                if not (start_sample + 7 <= n + REQUEST_SLOT and start_sample >= n - 264
                        and (limit == 0 or start_sample >= limit)):
                    break
                count += 1
            counts["fill_reads" if filling[turn] else "advance_reads"] += count
            if count:
                for group in range(groups):
                    missing = base[group] + held[group]
                    if first <= missing < first + count:
                        held[group] = min(WINDOW_WORDS, first + count - base[group])
            for group in range(groups):
                filling[group] = filling[group] and held[group] < WINDOW_WORDS

            # Fault of a weighted sample
            if weight[channel, n] and (tap_fault[step] or min(held) < 3):
                fault_samples += 1
    return fault_samples > 0, fault_samples, counts


def fill_flags(record, bank, n):
    """Fill flag of every channel: live and A_g < 256 (n + FILL_LEAD)."""
    n = np.asarray(n, dtype=np.int64)
    products = int(record.fnumber) * np.abs(bank.positions())
    return (~bank.dead)[:, None] & (products[:, None] < 256 * (n[None, :] + FILL_LEAD))


def buffer_writes(bank, wake):
    """Words written into the buffer during one window, over every live channel,
    as the recording schedule of the slices allows."""
    return sum(last - first + 1 for ranges in recorded_words(bank, wake) for first, last in ranges)


def wake_samples(record, bank, build):
    """Wake sample of every slice, or None for a slice whose channels are all dead."""
    return [None if first is None else max(first - WAKE_LEAD, 0) for first in first_samples(record, bank, build)]


# ============================================================================
# Corrector and output formats
# ============================================================================


def depth_table(table, n):
    """Linear interpolation of a 65-point table at depths n."""
    n = np.asarray(n, dtype=np.int64)
    table = np.asarray(table, dtype=np.int64)
    index = n >> 8
    fraction = n & 255
    return table[index] + (((table[index + 1] - table[index]) * fraction + 128) >> 8)


def gain_products(lines, bank):
    """p_l = (V_l g_l + 8192) >>> 14 of every line, before saturation."""
    n = np.arange(lines.shape[1])
    tables = bank.gains(lines.shape[0])
    gains = np.stack([depth_table(tables[line], n) for line in range(lines.shape[0])])
    return (lines * gains + 8192) >> 14


def equalize(lines, bank):
    """No-overlap mode: out_l = sat_24((V_l g_l + 8192) >>> 14)."""
    return saturate(gain_products(lines, bank), 24)


def combine(own, stored, bank):
    """Overlap mode: sat_24((v A + (32768 - v) B + 16384) >>> 15)."""
    v = depth_table(bank.depth_weight, np.arange(own.shape[-1]))
    return saturate((v * own + (32768 - v) * stored + 16384) >> 15, 24)


def format16(out):
    return saturate((np.asarray(out, dtype=np.int64) + 128) >> 8, 16)


def delay_extremes(record, bank):
    """Smallest and largest i_l - n over the issued channel-lines of a window."""
    n = np.arange(bank.window, dtype=np.int64)
    issued = weights(record, bank, n) != 0
    if not issued.any():
        return None
    relative = (line_delays(record, bank.positions(), n) >> 6) - n[None, None, :]
    relative = np.where(issued[:, None, :], relative, 0)
    mask = np.broadcast_to(issued[:, None, :], relative.shape)
    return int(relative[mask].min()), int(relative[mask].max())
