# ============================================================================
# arithmetic.py  Exact roots, delays, weights and filter coefficients
# ============================================================================

import math
from fractions import Fraction
from functools import lru_cache

import numpy as np


# ============================================================================
# Integer square roots
# ============================================================================


def isqrt_array(value):
    """Floor square root of nonnegative int64 values below 2^52."""
    value = np.asarray(value, dtype=np.int64)
    if np.any(value < 0):
        raise ValueError("negative radicand")
    root = np.floor(np.sqrt(value.astype(np.float64))).astype(np.int64)
    for _ in range(2):
        root -= (root * root > value).astype(np.int64)
        root += ((root + 1) * (root + 1) <= value).astype(np.int64)
    return root


def radicand(n, position, sine):
    """Scaled radicand Y(n) = 2^19 n^2 + 2^9 X^2 - n X sigma, exact in int64."""
    n = np.asarray(n, dtype=np.int64)
    position = np.asarray(position, dtype=np.int64)
    return (n * n << 19) + (position * position << 9) - n * position * int(sine)


def transmit_root(n, position, sine):
    """q = round(32 rho) as the integer with 128 (2q-1)^2 <= Y < 128 (2q+1)^2."""
    return (isqrt_array(radicand(n, position, sine) >> 7) + 1) >> 1


def fine_root(n, position, sine):
    """r = round(128 rho) as the integer with 8 (2r-1)^2 <= Y < 8 (2r+1)^2."""
    return (isqrt_array(radicand(n, position, sine) >> 3) + 1) >> 1


def transmit_root_recursion(position, sine, count):
    """Delay generator recursion on Y, its difference and E, for n = 0 .. count - 1.

    Written independently of transmit_root so that the two can be compared. Returns
    the roots and the steps taken.
    """
    position = int(position)
    sine = int(sine)
    y = (position * position) << 9
    y_step = (1 << 19) - position * sine
    q = abs(position)
    roots = [q]
    steps = []
    for _ in range(1, count):
        y += y_step
        y_step += 1 << 20

        # Largest d in -31..32 with Y >= 128 (2 (q + d) - 1)^2, by six halvings
        low = -31
        for size in (32, 16, 8, 4, 2, 1):
            trial = low + size
            if trial <= 32 and y - 128 * (2 * (q + trial) - 1) ** 2 >= 0:
                low = trial
        if y - 128 * (2 * (q + low) - 1) ** 2 < 0:
            raise AssertionError("step below -31")
        q += low
        roots.append(q)
        steps.append(low)
    return np.array(roots, dtype=np.int64), np.array(steps, dtype=np.int64)


# ============================================================================
# Delays
# ============================================================================


def knot_grid(record, n):
    """Knot n_k at or below each n and the log2 spacing of its zone."""
    n = np.asarray(n, dtype=np.int64)
    starts = np.array([0] + list(record.zone_bound), dtype=np.int64)
    shifts = np.array(record.spacing, dtype=np.int64)
    zone = np.zeros(n.shape, dtype=np.int64)
    for start in starts[1:]:
        zone += (n >= start).astype(np.int64)
    start = starts[zone]
    shift = shifts[zone]
    knot = start + (((n - start) >> shift) << shift)
    return knot, shift


def knot_offset(n, position, line_sine, transmit_sine):
    """O_l at a knot, in 1/256 sample."""
    return fine_root(n, position, line_sine) - fine_root(n, position, transmit_sine)


def diverging(record):
    return bool(getattr(record, "diverging", False))


def line_cosine(sine):
    """c_l = (isqrt((2^30 - sigma^2) 2^16) + 1) >> 1, round(2^22 sqrt(1 - s^2))."""
    return (math.isqrt(((1 << 30) - sine * sine) << 16) + 1) >> 1


def source_radicand(n, source_x, source_z, sine):
    """Yv(n) = 2^19 n^2 + 2^9 (Xv^2 + Zv^2) - n Xv sigma - ((n Zv c) >>> 7), in Python integers.

    The line's direction comes from its sine alone, with the cosine c of line_cosine.
    """
    cosine = line_cosine(sine)
    return ((n * n << 19) + ((source_x * source_x + source_z * source_z) << 9) - n * source_x * sine
            - ((n * source_z * cosine) >> 7))


def source_root(n, source_x, source_z, sine):
    """rv(n) = (isqrt(floor(Yv / 8)) + 1) >> 1, round(128 |P - V|)."""
    return (math.isqrt(source_radicand(n, source_x, source_z, sine) >> 3) + 1) >> 1


def transmit_terms(record, knots):
    """T_l(n_k) = rv_l(n_k) - rv_0 - 128 n_k in 1/256 sample, shape (lines, knots).

    Zero for a focused record. The radicands exceed int64 for large sources,
    so the roots are taken in Python integers, once per distinct knot.
    """
    knots = np.asarray(knots, dtype=np.int64)
    lines = len(record.sine)
    result = np.zeros((lines,) + knots.shape, dtype=np.int64)
    if not diverging(record):
        return result
    xv, zv = int(record.source_x), int(record.source_z)
    origin = (math.isqrt((xv * xv + zv * zv) << 6) + 1) >> 1
    distinct, inverse = np.unique(knots, return_inverse=True)
    for line in range(lines):
        sine = int(record.sine[line])
        values = np.array([source_root(int(k), xv, zv, sine) - origin - 128 * int(k) for k in distinct],
                          dtype=np.int64)
        result[line] = values[inverse].reshape(knots.shape)
    return result


def line_offsets(record, positions, n):
    """Interpolated offsets O_l(n), transmit term included, shape (channels, lines, samples)."""
    n = np.asarray(n, dtype=np.int64)
    knot, shift = knot_grid(record, n)
    step = np.int64(1) << shift
    x = np.asarray(positions, dtype=np.int64)[:, None]
    lines = len(record.sine)
    low_terms = transmit_terms(record, knot)
    high_terms = transmit_terms(record, knot + step)
    result = np.empty((len(positions), lines, len(n)), dtype=np.int64)
    for line in range(lines):
        if record.sine[line] == record.sine_tx and not diverging(record):
            result[:, line, :] = 0
            continue
        low = knot_offset(knot[None, :], x, record.sine[line], record.sine_tx) + low_terms[line][None, :]
        high = knot_offset((knot + step)[None, :], x, record.sine[line], record.sine_tx) + high_terms[line][None, :]
        result[:, line, :] = low + ((((high - low) * (n - knot)[None, :]) + (step >> 1)) >> shift)
    return result


def line_delays(record, positions, n):
    """D_l(n) in 1/64 sample, shape (channels, lines, samples)."""
    n = np.asarray(n, dtype=np.int64)
    x = np.asarray(positions, dtype=np.int64)[:, None]
    q = transmit_root(n[None, :], x, record.sine_tx)
    offsets = line_offsets(record, positions, n)
    return (32 * n)[None, None, :] + q[:, None, :] + ((offsets + 2) >> 2)


# ============================================================================
# Aperture and window tables
# ============================================================================

SHAPE_NAMES = ("rectangular", "hann", "hamming", "tukey")


def window_function(shape, x):
    """Exact window at ratio x in [0, 1), scaled to 1.0. Works on floats or arrays."""
    x = np.asarray(x, dtype=np.float64)
    if shape == 0:
        return np.ones_like(x)
    if shape == 1:
        return (1 + np.cos(np.pi * x)) / 2
    if shape == 2:
        return 0.54 + 0.46 * np.cos(np.pi * x)
    return np.where(x < 0.5, 1.0, (1 + np.cos(2 * np.pi * (x - 0.5))) / 2)


@lru_cache(maxsize=None)
def window_table():
    """WINDOW[shape][j] at bin centres, rounded as floor(value + 1/2)."""
    x = (np.arange(128) + 0.5) / 128
    values = 32767 * np.stack([window_function(shape, x) for shape in range(4)])

    # Double precision decides the rounding only when no value lies near a tie
    distance = np.abs(values - np.floor(values) - 0.5)
    if np.any(distance < 1e-6):
        raise ArithmeticError("window value too close to a rounding tie")
    table = np.floor(values + 0.5).astype(np.int64)
    table.setflags(write=False)
    return table


def aperture_products(record, bank):
    """A_g = F |X_g|."""
    return int(record.fnumber) * np.abs(bank.positions())


MIN_APERTURE_DEPTH = 8
FOUR_LINE_APERTURE_DEPTH = 32


def aperture_floor(bank):
    """First sample inside the aperture: 8 in 8- and 16-line banks, 32 in four-line banks."""
    return MIN_APERTURE_DEPTH if bank.line_mode else FOUR_LINE_APERTURE_DEPTH


def weights(record, bank, n):
    """Weight w of every channel at samples n, shape (channels, samples)."""
    n = np.asarray(n, dtype=np.int64)
    products = aperture_products(record, bank)[:, None]
    inside = (~bank.dead)[:, None] & (products < 256 * n[None, :]) & (n[None, :] >= aperture_floor(bank))
    index = np.where(inside, products // np.maximum(2 * n[None, :], 1), 0)
    return np.where(inside, window_table()[record.shape][np.minimum(index, 127)], 0)


def window_ratio(record, bank, n):
    """Exact aperture ratio A_g / (256 n), shape (channels, samples), NaN at n = 0."""
    n = np.asarray(n, dtype=np.float64)
    products = aperture_products(record, bank).astype(np.float64)[:, None]
    with np.errstate(divide="ignore", invalid="ignore"):
        return np.where(n[None, :] > 0, products / (256 * n[None, :]), np.nan)


# ============================================================================
# Filter coefficients
# ============================================================================


def lagrange_basis(f):
    """Cubic Lagrange basis on taps i-1, i, i+1, i+2 at fraction f (exact for Fractions)."""
    return (
        -f * (f - 1) * (f - 2) / 6,
        (f + 1) * (f - 1) * (f - 2) / 2,
        -(f + 1) * f * (f - 2) / 2,
        (f + 1) * f * (f - 1) / 6,
    )


@lru_cache(maxsize=None)
def coefficient_table():
    """COEFF[phi][k] = floor(16384 L_k(phi / 64) + 1/2), from exact fractions."""
    table = np.zeros((64, 4), dtype=np.int64)
    for phase in range(64):
        for tap, basis in enumerate(lagrange_basis(Fraction(phase, 64))):
            value = 16384 * basis + Fraction(1, 2)
            table[phase, tap] = value.numerator // value.denominator
    table.setflags(write=False)
    return table
