# ============================================================================
# iq.py  Fixed-point and double-precision IQ demodulation
# ============================================================================

import math
from dataclasses import dataclass, field

import numpy as np

# ============================================================================
# Constants
# ============================================================================

TABLE_AMPLITUDE  = 131071
QUARTER          = 256
TABLE_STEPS      = 1024
PHASE_BITS       = 16
MIX_SHIFT        = 17
COEFF_BITS       = 18
COEFF_FRACTION   = 16
MAX_TAPS         = 64
BRANCH_TAPS      = 8
LEAD             = 4
TAIL             = 4
TERM_SHIFT       = 8
OUT_SHIFT        = 8
ACC_BITS         = 40
OUT_BITS         = 24
QUEUE_DEPTH      = 32
PUSH_LATENCY     = 10
MAX_LATENCY      = PUSH_LATENCY + QUEUE_DEPTH

DROPPED_FLAG     = 1 << 2


def _saturate(value, bits):
    limit = 1 << (bits - 1)
    return min(max(value, -limit), limit - 1)


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# ============================================================================
# Phase and quarter-wave table
# ============================================================================


def quarter_table():
    """T[i] = round(131071 sin(pi i / 512)) for i = 0 to 256.

    Double precision is off by far less than 1e-6 here, so a value whose
    fraction lies that close to one half is refused instead of rounded.
    """
    table = []
    for i in range(QUARTER + 1):
        value = TABLE_AMPLITUDE * math.sin(math.pi * i / 512)
        fraction = value - math.floor(value)
        if abs(fraction - 0.5) < 1e-6:
            raise ArithmeticError(f"T[{i}] lies too close to a half for double precision")
        table.append(math.floor(value + 0.5))
    return np.array(table, dtype=np.int64)


QUARTER_TABLE = quarter_table()


def table_phase(n, phase_inc):
    """p = ((theta + 32) >> 6) mod 1024 with theta = (n P) mod 2^16."""
    n = np.asarray(n, dtype=np.int64)
    theta = (n * (phase_inc & 0xFFFF)) & 0xFFFF
    return ((theta + 32) >> 6) & (TABLE_STEPS - 1)


def trig(n, phase_inc):
    """cos and sin of sample n with 17 fraction bits, from the quarter-wave table."""
    p = table_phase(n, phase_inc)
    quadrant = p >> 8
    a = p & (QUARTER - 1)
    low = QUARTER_TABLE[a]
    high = QUARTER_TABLE[QUARTER - a]
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [high, -low, -high], low)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [low, high, -low], -high)
    return cos, sin


# ============================================================================
# Mixer
# ============================================================================


def mix(z, phase_inc, n=None):
    """xi and xq of line samples z, mixed with e^(-j theta)."""
    z = np.asarray(z, dtype=np.int64)
    if n is None:
        n = np.arange(z.shape[-1])
    limit = 1 << (OUT_BITS - 1)
    assert np.all((z >= -limit) & (z < limit)), "line sample outside 24 bits"
    cos, sin = trig(n, phase_inc)
    xi = (z * cos + (1 << 16)) >> MIX_SHIFT
    xq = (z * -sin + (1 << 16)) >> MIX_SHIFT
    return xi, xq


# ============================================================================
# Settings and coefficients
# ============================================================================


@dataclass(frozen=True)
class IqSettings:
    iq: bool = False
    decim: int = 0
    phase_inc: int = 0
    format16: bool = False
    bank: int = 0

    @property
    def factor(self):
        return 1 << (self.decim & 3)

    @property
    def taps(self):
        return BRANCH_TAPS * self.factor


def coefficients_signed(table):
    """IQ_COEFF entries as signed 18-bit integers."""
    return [_signed(int(value), COEFF_BITS) for value in table]


def output_count(length, decim):
    return length >> (decim & 3)


def lowpass(decim, cutoff, gain=2.0):
    """Low-pass of 8 D taps by the window method, scaled to 16 fraction bits with DC gain `gain`.

    cutoff is relative to the input Nyquist frequency, as scipy.signal.firwin takes it.
    """
    from scipy.signal import firwin

    taps = firwin(BRANCH_TAPS << decim, cutoff)
    scaled = np.round(taps * gain / taps.sum() * (1 << COEFF_FRACTION)).astype(np.int64)
    limit = 1 << (COEFF_BITS - 1)
    assert np.all((scaled >= -limit) & (scaled < limit))
    return list(scaled) + [0] * (MAX_TAPS - len(scaled))


# ============================================================================
# Filter, direct and transposed
# ============================================================================


def _check_acc(value):
    limit = 1 << (ACC_BITS - 1)
    assert -limit <= value < limit, f"accumulator {value} outside {ACC_BITS} bits"


def filter_direct(x, coefficients, decim):
    """acc(m) = sum over k of (h[k] x(m D + 4 D - k)) >>> 8, x zero outside the record."""
    x = np.asarray(x, dtype=np.int64)
    length = x.shape[-1]
    factor = 1 << decim
    taps = BRANCH_TAPS * factor
    h = np.asarray(coefficients_signed(coefficients[:taps]), dtype=np.int64)
    m = np.arange(length // factor)[:, None]
    k = np.arange(taps)[None, :]
    index = m * factor + LEAD * factor - k
    inside = (index >= 0) & (index < length)
    terms = np.where(inside, (h[None, :] * x[np.clip(index, 0, length - 1)]) >> TERM_SHIFT, 0)

    # Running sums in the order of the samples, which is the order of accumulation
    running = np.cumsum(terms[:, ::-1], axis=1)
    limit = 1 << (ACC_BITS - 1)
    assert np.all((running >= -limit) & (running < limit)), "accumulator outside 40 bits"
    return terms.sum(axis=1)


class TransposedFilter:
    """Transposed polyphase filter of one record, fed one sample at a time.

    Each sample adds its terms and returns the outputs that the emission rule
    releases, as (m, acc_i, acc_q).
    """

    def __init__(self, length, decim):
        self.length = length
        self.decim = decim & 3
        self.factor = 1 << self.decim
        self.outputs = length >> self.decim
        self.acc_i = [0] * self.outputs
        self.acc_q = [0] * self.outputs
        self.next_output = 0
        self.ops = 0

    def add(self, n, xi, xq, coefficients, last):
        u = (n + self.factor - 1) >> self.decim
        r = u * self.factor - n
        ops = 0
        for j in range(BRANCH_TAPS):
            m = u - LEAD + j
            if not 0 <= m < self.outputs:
                continue
            h = _signed(int(coefficients[j * self.factor + r]), COEFF_BITS)
            self.acc_i[m] += (int(xi) * h) >> TERM_SHIFT
            self.acc_q[m] += (int(xq) * h) >> TERM_SHIFT
            _check_acc(self.acc_i[m])
            _check_acc(self.acc_q[m])
            ops += 1
        self.ops += ops

        emitted = []
        if n & (self.factor - 1) == 0 and u >= LEAD:
            emitted.append(u - LEAD)
        if last:
            start = emitted[-1] + 1 if emitted else self.next_output
            emitted += range(start, self.outputs)
        for m in emitted:
            assert m == self.next_output, f"output {m} emitted out of order"
            self.next_output += 1
        return ops, [(m, self.acc_i[m], self.acc_q[m]) for m in emitted]


def filter_transposed(xi, xq, coefficients, decim):
    """Accumulators of a whole record in transposed form, with the IQ operation count."""
    length = len(xi)
    state = TransposedFilter(length, decim)
    for n in range(length):
        state.add(n, xi[n], xq[n], coefficients, n == length - 1)
    assert state.next_output == state.outputs
    return np.array(state.acc_i, dtype=np.int64), np.array(state.acc_q, dtype=np.int64), state.ops


def output_value(acc):
    """y = sat_24((acc + 128) >>> 8), with its saturation flag."""
    value = (int(acc) + 128) >> OUT_SHIFT
    limit = 1 << (OUT_BITS - 1)
    return _saturate(value, OUT_BITS), not -limit <= value < limit


def outputs(acc):
    acc = np.asarray(acc, dtype=np.int64)
    value = (acc + 128) >> OUT_SHIFT
    limit = 1 << (OUT_BITS - 1)
    return np.clip(value, -limit, limit - 1), (value < -limit) | (value >= limit)


def iq16(y):
    """Rounded 16-bit IQ sample, sat_16((y + 128) >>> 8)."""
    value = (np.asarray(y, dtype=np.int64) + 128) >> 8
    return np.clip(value, -(1 << 15), (1 << 15) - 1)


# ============================================================================
# Operation count and emission schedule
# ============================================================================


def operation_count(length, decim):
    """Terms with 0 <= m < M, counted from the direct form: for each output, the taps whose sample lies in the record."""
    factor = 1 << decim
    count = 0
    for m in range(length >> decim):
        newest = m * factor + LEAD * factor
        oldest = newest - BRANCH_TAPS * factor + 1
        count += min(newest, length - 1) - max(oldest, 0) + 1
    return count


def emission_schedule(length, decim):
    """Outputs emitted by each sample of a record, as a dict from sample to list of outputs."""
    factor = 1 << decim
    count = length >> decim
    schedule = {}
    emitted = 0
    for n in range(length):
        released = []
        if n % factor == 0 and n // factor >= LEAD:
            released.append(n // factor - LEAD)
        if n == length - 1:
            released += range(released[-1] + 1 if released else emitted, count)
        if released:
            schedule[n] = released
            emitted = released[-1] + 1
    return schedule


# ============================================================================
# Whole records
# ============================================================================


@dataclass
class IqLine:
    """Demodulated record: outputs, saturation and operation count."""

    i: np.ndarray
    q: np.ndarray
    saturated_i: np.ndarray
    saturated_q: np.ndarray
    acc_i: np.ndarray = field(repr=False)
    acc_q: np.ndarray = field(repr=False)
    ops: int = 0

    @property
    def saturations(self):
        return int(self.saturated_i.sum() + self.saturated_q.sum())

    @property
    def saturated(self):
        return self.saturations > 0

    @property
    def outputs(self):
        return self.i.shape[0]


def demodulate(z, coefficients, decim, phase_inc, form="transposed"):
    """IQ record of line samples z (sample 0 to W - 1) in the given form."""
    z = np.asarray(z, dtype=np.int64)
    xi, xq = mix(z, phase_inc)
    if form == "transposed":
        acc_i, acc_q, ops = filter_transposed(xi, xq, coefficients, decim)
    elif form == "direct":
        acc_i = filter_direct(xi, coefficients, decim)
        acc_q = filter_direct(xq, coefficients, decim)
        ops = operation_count(len(z), decim)
    else:
        raise ValueError(form)
    i, saturated_i = outputs(acc_i)
    q, saturated_q = outputs(acc_q)
    return IqLine(i, q, saturated_i, saturated_q, acc_i, acc_q, ops)


# ============================================================================
# Double-precision chain
# ============================================================================


def double_demodulate(line, coefficients, decim, phase_inc):
    """Complex outputs of a double-precision line with exact cos and sin and h / 2^16."""
    line = np.asarray(line, dtype=np.float64)
    length = line.shape[-1]
    factor = 1 << decim
    taps = BRANCH_TAPS * factor
    n = np.arange(length)
    x = line * np.exp(-2j * np.pi * n * (phase_inc & 0xFFFF) / (1 << PHASE_BITS))
    h = np.asarray(coefficients_signed(coefficients[:taps]), dtype=np.float64) / (1 << COEFF_FRACTION)
    m = np.arange(length // factor)[:, None]
    index = m * factor + LEAD * factor - np.arange(taps)[None, :]
    inside = (index >= 0) & (index < length)
    samples = np.where(inside, x[np.clip(index, 0, length - 1)], 0)
    return samples @ h


def iq_error_to_signal_db(i, q, reference):
    """10 log10 of the complex error energy over the reference energy."""
    fixed = np.asarray(i, dtype=np.float64) + 1j * np.asarray(q, dtype=np.float64)
    reference = np.asarray(reference)
    return 10 * np.log10(np.sum(np.abs(fixed - reference) ** 2) / np.sum(np.abs(reference) ** 2))


# ============================================================================
# Token stream of the demodulator
# ============================================================================


@dataclass
class IqToken:
    """One corrector token. header holds window, frame, tx_index, number, overlap,
    direction, angle, length and status."""

    record: int
    first: bool
    last: bool
    sample: int
    value: int
    settings: IqSettings
    header: dict


@dataclass
class IqOutput:
    """One token to the DMA. settings and header are those of the record, valid with open."""

    record: int
    open: bool
    data: bool
    last: bool
    value: int = 0
    value_q: int = 0
    saturated: bool = False
    settings: IqSettings = None
    header: dict = None
    sample: int = None


@dataclass
class _OpenRecord:
    settings: IqSettings
    header: dict
    filter: TransposedFilter = None


class IqStream:
    """Demodulator at token level: each input token gives its outputs, in order.

    coefficients is a pair of 64-entry tables, banks 0 and 1, as they are when
    the token's terms are formed.
    """

    def __init__(self):
        self.open = {}
        self.ops = 0
        self.saturations = 0

    def reset(self):
        self.open.clear()

    def token(self, token, coefficients):
        """Outputs of one token and its (operations, saturated values)."""
        produced = []
        if token.first:
            state = _OpenRecord(token.settings, dict(token.header))
            self.open[token.record] = state
            dropped = bool(token.header.get("status", 0) & DROPPED_FLAG)
            opening = IqOutput(token.record, True, False, dropped, settings=state.settings, header=state.header)
            if dropped:
                del self.open[token.record]
                return [opening], 0, 0
            if not state.settings.iq:
                opening.data = True
                opening.last = token.last
                opening.value = token.value
                opening.sample = token.sample
                if token.last:
                    del self.open[token.record]
                return [opening], 0, 0
            produced.append(opening)
            state.filter = TransposedFilter(int(state.header["length"]), state.settings.decim)
        state = self.open.get(token.record)
        if state is None:
            return produced, 0, 0

        if not state.settings.iq:
            produced.append(IqOutput(token.record, False, True, token.last, value=token.value, sample=token.sample))
            if token.last:
                del self.open[token.record]
            return produced, 0, 0

        xi, xq = mix(np.array([token.value]), state.settings.phase_inc, np.array([token.sample]))
        table = coefficients[state.settings.bank]
        ops, emitted = state.filter.add(token.sample, int(xi[0]), int(xq[0]), table, token.last)
        saturations = 0
        for m, acc_i, acc_q in emitted:
            i, saturated_i = output_value(acc_i)
            q, saturated_q = output_value(acc_q)
            saturations += saturated_i + saturated_q
            produced.append(IqOutput(token.record, False, True, m == state.filter.outputs - 1,
                                     value=i, value_q=q, saturated=saturated_i or saturated_q, sample=m))
        if token.last:
            del self.open[token.record]
        self.ops += ops
        self.saturations += saturations
        return produced, ops, saturations


def settings_of(bank, bank_index=0):
    """Settings that a record of a window takes from its bank."""
    return IqSettings(iq=bool(bank.iq_enable), decim=bank.decimation & 3, phase_inc=bank.phase_inc & 0xFFFF,
                      format16=bool(bank.format16), bank=bank_index)

