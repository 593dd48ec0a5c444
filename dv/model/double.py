# ============================================================================
# double.py  Double-precision beamformer with exact delays
# ============================================================================

import numpy as np

from .arithmetic import aperture_floor, window_function, window_ratio

SINC_HALF_LENGTH = 32
CHUNK            = 256
BLACKMAN_HARRIS  = (0.35875, 0.48829, 0.14128, 0.01168)


def transmit_paths(record, n):
    """t_l(n) in u, shape (lines, samples): n when focused, and |P_l(n) - V| - |V| when
    diverging, with the focal point P_l(n) = n (s_l, sqrt(1 - s_l^2)) of the receive path."""
    n = np.asarray(n, dtype=np.float64)
    lines = len(record.sine)
    if not getattr(record, "diverging", False):
        return np.broadcast_to(n[None, :], (lines, n.size))
    xv, zv = record.source_x / 32.0, record.source_z / 32.0
    sine = (np.asarray(record.sine, dtype=np.float64) / 32768.0)[:, None]
    cosine = np.sqrt(1.0 - sine * sine)
    return np.hypot(n[None, :] * sine - xv, n[None, :] * cosine - zv) - np.hypot(xv, zv)


def exact_delays(record, bank, n=None):
    """(t_l + rho_l) / 2 in samples for every channel and line, shape (channels, lines, samples)."""
    if n is None:
        n = np.arange(bank.window)
    transmit = transmit_paths(record, n)[None, :, :]
    n = np.asarray(n, dtype=np.float64)[None, None, :]
    xi = (bank.positions() / 32.0)[:, None, None]
    sine = (np.asarray(record.sine, dtype=np.float64) / 32768.0)[None, :, None]
    rho = np.sqrt(np.maximum(n * n + xi * xi - 2 * n * xi * sine, 0.0))
    return (transmit + rho) / 2


def delay_errors(delays, record, bank, weights):
    """Applied D_l / 64 minus the exact delay, NaN where the channel is not issued."""
    error = delays / 64.0 - exact_delays(record, bank, np.arange(delays.shape[2]))
    return np.where((weights != 0)[:, None, :], error, np.nan)


def bandlimited(samples, positions, half_length=SINC_HALF_LENGTH):
    """Blackman-Harris windowed sinc interpolation of one channel at fractional positions.

    Samples outside the recorded range read as zero, as they do in the design.
    """
    positions = np.asarray(positions, dtype=np.float64)
    base = np.floor(positions)
    fraction = (positions - base)[..., None]
    base = base.astype(np.int64)
    taps = np.arange(-half_length + 1, half_length + 1)
    distance = fraction - taps

    # sin(pi d) is sin(pi f) with the sign of (-1)^tap, so one sine serves every tap
    signs = np.where(taps % 2 == 0, 1.0, -1.0)
    with np.errstate(divide="ignore", invalid="ignore"):
        kernel = np.sin(np.pi * fraction) * signs / (np.pi * distance)
    kernel = np.where(distance == 0, 1.0, kernel)
    c = np.cos(np.pi * distance / half_length)
    a0, a1, a2, a3 = BLACKMAN_HARRIS
    kernel *= a0 - a2 + c * (a1 - 3 * a3 + c * (2 * a2 + c * 4 * a3))

    index = base[..., None] + taps
    inside = (index >= 0) & (index < samples.shape[0])
    values = np.where(inside, samples[np.clip(index, 0, samples.shape[0] - 1)], 0.0)
    return np.sum(values * kernel, axis=-1)


def double_lines(x, record, bank, half_length=SINC_HALF_LENGTH):
    """Line values on the scale of V, from the exact delays and the exact window function."""
    window = bank.window
    n = np.arange(window)
    delays = exact_delays(record, bank, n)
    ratio = window_ratio(record, bank, n)
    inside = (~bank.dead)[:, None] & (np.nan_to_num(ratio, nan=1.0) < 1.0) & (n[None, :] >= aperture_floor(bank))
    apodization = np.where(inside, 32767.0 * window_function(record.shape, np.nan_to_num(ratio)), 0.0)
    lines = np.zeros((len(record.sine), window))
    x = np.asarray(x, dtype=np.float64)
    for channel in range(bank.channels):
        issued = np.nonzero(inside[channel])[0]
        if issued.size == 0:
            continue
        for start in range(0, issued.size, CHUNK):
            part = issued[start:start + CHUNK]
            values = bandlimited(x[channel], delays[channel][:, part], half_length)
            lines[:, part] += values * apodization[channel, part][None, :] / 2048.0
    return lines


def double_gains(table, n):
    """Linear interpolation of a 65-point gain table in double precision, 1.0 = 16,384."""
    n = np.asarray(n, dtype=np.float64)
    table = np.asarray(table, dtype=np.float64)
    index = np.minimum(np.floor(n / 256).astype(np.int64), 63)
    fraction = n / 256 - index
    return (table[index] + (table[index + 1] - table[index]) * fraction) / 16384.0


def double_compound(contributions, tables):
    """Sum over the transmits of a group of each line times its own depth gain.

    ``contributions`` holds the double-precision lines of each member, shape
    (lines, W), and ``tables`` the gain tables of each member's bank, shape
    (lines, 65).
    """
    total = None
    for lines, table in zip(contributions, tables):
        n = np.arange(lines.shape[1])
        gained = lines * np.stack([double_gains(table[line], n) for line in range(lines.shape[0])])
        total = gained if total is None else total + gained
    return total


def error_to_signal_db(fixed, reference):
    """10 log10 of the error energy over the reference energy."""
    fixed = np.asarray(fixed, dtype=np.float64)
    reference = np.asarray(reference, dtype=np.float64)
    return 10 * np.log10(np.sum((fixed - reference) ** 2) / np.sum(reference ** 2))
