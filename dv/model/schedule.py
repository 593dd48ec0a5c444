# ============================================================================
# schedule.py  Wake samples, resume points and recorded buffer words
# ============================================================================

from .arithmetic import aperture_floor, aperture_products
from .build import CHANNELS_PER_SLICE, READ_LAG, WAKE_LEAD

# ============================================================================
# Constants
# ============================================================================

RECORD_DEADLINE = 240
WAKE_PERIOD     = RECORD_DEADLINE + 2
NEVER_WAKE      = (1 << 15) - 1
RECORD_LEAD     = 264
WORD_SAMPLES    = 8


# ============================================================================
# Wake samples
# ============================================================================


def first_samples(record, bank, build):
    """f_k of every slice from its live channel nearest the array centre, None when all are dead.

    The depth floor of the bank's line mode is a lower bound. In 8- and
    16-line banks it moves no wake sample.
    """
    products = aperture_products(record, bank)
    result = []
    for index in range(build.slices):
        members = slice(CHANNELS_PER_SLICE * index, CHANNELS_PER_SLICE * (index + 1))
        live = ~bank.dead[members]
        if not live.any():
            result.append(None)
            continue
        result.append(max(int(products[members][live].min()) // 256 + 1, aperture_floor(bank)))
    return result


def wake_schedule(record, bank, build, skip=False):
    """w_k of every slice as published by the power controller.

    A dead slice, a slice whose first nonzero weight lies at or past W and every
    slice of a skipped window get NEVER_WAKE.
    """
    if skip:
        return [NEVER_WAKE] * build.slices
    result = []
    for first in first_samples(record, bank, build):
        if first is None or first >= bank.window:
            result.append(NEVER_WAKE)
        else:
            result.append(max(first - WAKE_LEAD, 0))
    return result


# ============================================================================
# Resume points
# ============================================================================


def resume_point(wake):
    """R_k of one slice: w_k - 264 when that lies past period 242, else 0."""
    if wake == NEVER_WAKE:
        return 0
    start = max(0, wake - RECORD_LEAD)
    return start if start > WAKE_PERIOD else 0


def resume_points(wake):
    return [resume_point(sample) for sample in wake]


# ============================================================================
# Recorded words
# ============================================================================


def last_word(channel_slot, last_period):
    """Newest word of a channel complete by the end of ``last_period``."""
    return (last_period - (WORD_SAMPLES - 1) + channel_slot) // WORD_SAMPLES


def first_word_from(channel_slot, sample):
    """Oldest word of a channel whose first sample is at or after ``sample``."""
    return (sample + channel_slot + WORD_SAMPLES - 1) // WORD_SAMPLES


def word_period(word, channel_slot):
    """Period in whose slot 8 word ``word`` of the channel is written."""
    return WORD_SAMPLES * word - channel_slot + WORD_SAMPLES - 1


def recorded_words(bank, wake):
    """Word ranges (first, last) each channel writes in one window.

    A slice that wakes with R_k zero records the whole window. One that never
    wakes records periods 0 to 241. One with R_k nonzero records those
    periods and the words that start at or after R_k.
    """
    window_end = bank.window + READ_LAG - 1
    result = []
    for channel in range(bank.channels):
        slot = channel % CHANNELS_PER_SLICE
        sample = wake[channel // CHANNELS_PER_SLICE]
        if bank.dead[channel]:
            result.append([])
            continue
        if sample != NEVER_WAKE and resume_point(sample) == 0:
            result.append([(0, last_word(slot, window_end))])
            continue
        ranges = [(0, last_word(slot, WAKE_PERIOD - 1))]
        resume = resume_point(sample)
        if resume:
            ranges.append((first_word_from(slot, resume), last_word(slot, window_end)))
        result.append(ranges)
    return result


def write_periods(bank, wake, index):
    """Sorted periods in which slice ``index`` writes a buffer word."""
    words = recorded_words(bank, wake)
    periods = []
    for slot in range(CHANNELS_PER_SLICE):
        for first, last in words[CHANNELS_PER_SLICE * index + slot]:
            periods += [word_period(word, slot) for word in range(first, last + 1)]
    return sorted(periods)
