# ============================================================================
# test_model.py  Self-tests of the reference model
# ============================================================================

import math
import struct
from dataclasses import replace
from fractions import Fraction

import numpy as np
import pytest

from model import (BF64, BF128, COMBINED, DEADLINE_CYCLES, DROPPED, MISSING_SAMPLE, NEVER_WAKE, NO_FIT, NO_PARTNER,
                   SATURATED,
                   BlockModel, Record, RecordRead, Ring, Scatterer, Trigger, afe_lanes, aperture_extent,
                   aperture_exists, apply_bank_write, apply_triggers, armed_by_rule, bank_from_registers, bank_register_writes, beamform,
                   check_schedule, check_time, coefficient_table, corrected_samples, delay_bound_record, delay_errors,
                   delay_extremes, double_lines, element_rf, error_to_signal_db, fine_root,
                   frame_table_bytes, latest_idle_last_beat, latest_last_beat, line_delays,
                   longest_check, make_record, pack_beats, reset_bank,
                   sine_value, spread_holds, spread_record, spread_samples, transmit_root,
                   transmit_root_recursion, unpack_beats, validate, wake_samples, weights,
                   window_table, window_power, first_samples, resume_point, resume_points,
                   wake_schedule, write_periods)
from model.fixed import buffer_schedule, depth_table, engine_outputs, equalize
from model.iq import (QUARTER_TABLE, IqSettings, IqStream, IqToken, demodulate, double_demodulate,
                      emission_schedule, filter_direct, filter_transposed, iq16, iq_error_to_signal_db, lowpass,
                      mix, operation_count, table_phase, trig)
from model.arithmetic import FOUR_LINE_APERTURE_DEPTH, MIN_APERTURE_DEPTH
from model.records import (WideRecord, direction_degrees, line_limit_record, make_wide_record, nearest_transmit,
                           offset_rule_holds, sector_frame, sector_record, sector_transmits, transmit_degrees)

from model.build import SINE_LIMIT_45

RNG_SEED = 20261220


def bank_for(build=BF64, window=2048, pitch=256, **fields):
    bank = reset_bank(build)
    bank.window_len = window
    bank.pitch = pitch
    for name, value in fields.items():
        setattr(bank, name, value)
    return bank


# ============================================================================
# Roots and recursion
# ============================================================================


def test_roots_against_float_sqrt():
    rng = np.random.default_rng(RNG_SEED)
    n = rng.integers(0, 16384, 20000)
    position = rng.integers(-(1 << 19) + 1, 1 << 19, 20000)
    sine = int(rng.integers(-23170, 23171))
    rho = np.sqrt(n.astype(float) ** 2 + (position / 32.0) ** 2 - 2 * n * (position / 32.0) * sine / 32768)
    q = transmit_root(n, position, sine)
    r = fine_root(n, position, sine)
    assert np.all(np.abs(q - 32 * rho) <= 0.5 + 1e-6)
    assert np.all(np.abs(r - 128 * rho) <= 0.5 + 1e-6)

    # Defining inequalities in Python integers
    for index in range(0, 20000, 97):
        y = (int(n[index]) ** 2 << 19) + (int(position[index]) ** 2 << 9) - int(n[index]) * int(position[index]) * sine
        qi, ri = int(q[index]), int(r[index])
        assert 128 * (2 * qi - 1) ** 2 <= y < 128 * (2 * qi + 1) ** 2
        assert 8 * (2 * ri - 1) ** 2 <= y < 8 * (2 * ri + 1) ** 2
        assert qi == (math.isqrt(y // 128) + 1) // 2


@pytest.mark.parametrize("pitch,sine", [(16, 23170), (16, -23170), (256, 23170), (4095, -23170), (4095, 0), (700, 12000)])
def test_recursion_matches_roots(pitch, sine):
    channels = 128
    for channel in (0, 37, 64, 127):
        position = (2 * channel - channels + 1) * pitch
        roots, steps = transmit_root_recursion(position, sine, 4096)
        direct = transmit_root(np.arange(4096), position, sine)
        assert np.array_equal(roots, direct)
        assert steps.min() >= -23 and steps.max() <= 32
        assert roots[0] == abs(position) and roots.min() >= 11


def test_recursion_full_window_extremes():
    worst = []
    for pitch, sine in ((4095, 23170), (4095, -23170), (16, 23170)):
        position = 127 * pitch
        roots, steps = transmit_root_recursion(position, sine, 16384)
        assert np.array_equal(roots, transmit_root(np.arange(16384), position, sine))
        worst += [steps.min(), steps.max()]
    assert min(worst) >= -23 and max(worst) <= 32
    assert min(worst) <= -22


# ============================================================================
# Tables
# ============================================================================


def test_coefficient_table():
    table = coefficient_table()
    assert np.array_equal(table[0], [0, 16384, 0, 0])
    sums = table.sum(axis=1)
    assert np.all(np.abs(sums - 16384) <= 2)
    for phase in range(1, 64):
        assert np.array_equal(table[64 - phase], table[phase][::-1])
        f = phase / 64
        exact = 16384 * np.array([-f * (f - 1) * (f - 2) / 6, (f + 1) * (f - 1) * (f - 2) / 2,
                                  -(f + 1) * f * (f - 2) / 2, (f + 1) * f * (f - 1) / 6])
        assert np.all(np.abs(table[phase] - exact) <= 0.5)
    assert np.all(np.abs(table) < 1 << 15)

    # A half-integer value must round up
    value = 16384 * Fraction(-1, 6) * Fraction(1, 64) * Fraction(-63, 64) * Fraction(-127, 64)
    assert table[1][0] == math.floor(value + Fraction(1, 2))


def test_window_table():
    table = window_table()
    x = (np.arange(128) + 0.5) / 128
    assert np.all(table[0] == 32767)
    hann = 32767 * (1 + np.cos(np.pi * x)) / 2
    hamming = 32767 * (0.54 + 0.46 * np.cos(np.pi * x))
    tukey = np.where(x < 0.5, 32767, 32767 * (1 + np.cos(2 * np.pi * (x - 0.5))) / 2)
    for shape, reference in ((1, hann), (2, hamming), (3, tukey)):
        assert np.all(np.abs(table[shape] - reference) <= 0.5 + 1e-9)
        assert np.all(np.diff(table[shape]) <= 0)
    assert np.all(table > 0) and np.all(table < 1 << 15)

    # A few entries from a rational cosine series, away from floating point
    pi = Fraction(314159265358979323846264338327950288419716939937510, 10 ** 50)

    def cosine(angle):
        term, total = Fraction(1), Fraction(0)
        for k in range(1, 60):
            total += term
            term *= -angle * angle / ((2 * k - 1) * (2 * k))
        return total

    for j in (0, 37, 64, 101, 127):
        c = cosine(pi * Fraction(2 * j + 1, 256))
        hann = 32767 * (1 + c) / 2
        hamming = 32767 * (Fraction(54, 100) + Fraction(46, 100) * c)
        assert table[1][j] == math.floor(hann + Fraction(1, 2))
        assert table[2][j] == math.floor(hamming + Fraction(1, 2))


def test_depth_table_interpolation():
    rng = np.random.default_rng(RNG_SEED)
    table = rng.integers(0, 1 << 16, 65)
    n = np.arange(16384)
    expected = [int(table[m >> 8]) + ((int(table[(m >> 8) + 1]) - int(table[m >> 8])) * (m & 255) + 128 >> 8)
                for m in range(0, 16384, 7)]
    assert np.array_equal(depth_table(table, n)[::7], expected)


# ============================================================================
# Delays and weights
# ============================================================================


def scalar_delay(record, bank, channel, n):
    """D_l(n) for one channel and sample, written with Python integers."""
    position = (2 * channel - bank.channels + 1) * bank.pitch

    def y(m, sine):
        return (m * m << 19) + (position * position << 9) - m * position * sine

    def root(m, sine):
        return (math.isqrt(y(m, sine) // 8) + 1) // 2

    starts = [0] + list(record.zone_bound)
    zone = max(j for j in range(4) if starts[j] <= n)
    h = 1 << record.spacing[zone]
    knot = starts[zone] + (n - starts[zone]) // h * h
    q = (math.isqrt(y(n, record.sine_tx) // 128) + 1) // 2
    result = []
    for sine in record.sine:
        low = root(knot, sine) - root(knot, record.sine_tx)
        high = root(knot + h, sine) - root(knot + h, record.sine_tx)
        offset = low + (((high - low) * (n - knot) + h // 2) >> record.spacing[zone])
        result.append(32 * n + q + ((offset + 2) >> 2))
    return result


def test_delays_against_scalar_definition():
    bank = bank_for(window=4096, pitch=256)
    record = make_record(sine_tx=sine_value(30), sines=[sine_value(a) for a in (29.2, 29.7, 30.3, 30.8)],
                         zone_bound=(128, 1024, 2048), spacing=(3, 4, 6, 7))
    delays = line_delays(record, bank.positions(), np.arange(4096))
    rng = np.random.default_rng(RNG_SEED)
    for channel, n in zip(rng.integers(0, 64, 300), rng.integers(0, 4096, 300)):
        assert list(delays[channel, :, n]) == scalar_delay(record, bank, int(channel), int(n))


def test_weights_aperture():
    bank = bank_for(window=2048, pitch=256)
    bank.dead[5] = True
    record = make_record(fnumber=24, shape=1)
    w = weights(record, bank, np.arange(2048))
    assert not w[:, 0].any()
    assert not w[5].any()
    for channel in (0, 20, 40, 63):
        product = 24 * abs((2 * channel - 63) * 256)
        first = product // 256 + 1
        assert w[channel, first - 1] == 0 and w[channel, first] != 0
        n = first + 100
        assert w[channel, n] == window_table()[1][product // (2 * n)]


@pytest.mark.parametrize("degrees,fnumber", [(0, 8), (25, 12), (-45, 16), (45, 8)])
def test_delay_error_equal_sines(degrees, fnumber):
    bank = bank_for(window=2048, pitch=256)
    sine = sine_value(degrees)
    record = make_record(sine_tx=sine, fnumber=fnumber)
    n = np.arange(2048)
    errors = delay_errors(line_delays(record, bank.positions(), n), record, bank, weights(record, bank, n))
    assert np.nanmax(np.abs(errors)) <= 1 / 32


def test_delay_error_spread_sines():
    bank = bank_for(window=4096, pitch=256)
    centre = 20.0
    sines = [sine_value(centre + d) for d in (-0.6, -0.2, 0.2, 0.6)]
    record = make_record(sine_tx=sine_value(centre), sines=sines, fnumber=8,
                         zone_bound=(128, 512, 2048), spacing=(3, 4, 5, 6))
    assert validate(record, bank, 0) == []
    n = np.arange(4096)
    errors = delay_errors(line_delays(record, bank.positions(), n), record, bank, weights(record, bank, n))
    assert np.nanmax(np.abs(errors)) <= 1 / 32


# ============================================================================
# Engine
# ============================================================================


def test_engine_against_scalar_arithmetic():
    rng = np.random.default_rng(RNG_SEED)
    x = rng.integers(-8192, 8192, 600)
    delays = rng.integers(64, 64 * 500, (4, 200))
    w = rng.integers(0, 32768, 200)
    w[::9] = 0
    z = engine_outputs(x, delays, w)
    table = coefficient_table()
    for line in range(4):
        for n in range(0, 200, 3):
            i, phase = delays[line, n] >> 6, delays[line, n] & 63
            acc = sum(int(table[phase][k]) * int(x[i - 1 + k]) for k in range(4))
            y = (acc + 8192) >> 14
            expected = (y * int(w[n]) + 1024) >> 11 if w[n] else 0
            assert abs(y) <= 10240
            assert z[line, n] == expected


# ============================================================================
# Error to signal
# ============================================================================


def point_case(build=BF64, window=2048, degrees=12.0, spread=0.0):
    bank = bank_for(build, window=window, pitch=256)
    sines = [sine_value(degrees + d) for d in (-1.5 * spread, -0.5 * spread, 0.5 * spread, 1.5 * spread)]
    record = make_record(sine_tx=sine_value(degrees), sines=sines, fnumber=16, shape=1)
    scatterers = [Scatterer(r, math.sin(math.radians(degrees)) + ds)
                  for r, ds in ((600, 0.0), (1100, 0.01), (1700, -0.01))]
    elements = element_rf(scatterers, bank, peak=6000)
    x = corrected_samples(afe_lanes(elements, bank), bank)
    return bank, record, x


def test_error_to_signal_point_scatterers():
    bank, record, x = point_case()
    assert validate(record, bank, 0) == []
    fixed = beamform(x, record, bank, BF64)
    reference = double_lines(x, record, bank)
    figure = error_to_signal_db(fixed.lines, reference)
    print(f"error to signal, 64 channels, 2048 samples, Hann, F 1.0: {figure:.1f} dB")
    assert figure <= -45.0


def test_error_to_signal_spread_lines():
    bank, record, x = point_case(degrees=-30.0, spread=0.4)
    assert validate(record, bank, 0) == []
    fixed = beamform(x, record, bank, BF64)
    figure = error_to_signal_db(fixed.lines, double_lines(x, record, bank))
    print(f"error to signal, line sines 0.4 degrees apart at -30 degrees: {figure:.1f} dB")
    assert figure <= -45.0
    errors = delay_errors(fixed.delays, record, bank, fixed.weights)
    assert np.nanmax(np.abs(errors)) <= 1 / 32


# ============================================================================
# Validation
# ============================================================================


def test_validation_rules_one_at_a_time():
    bank = bank_for(window=2048, pitch=256)
    good = make_record(tx_index=5, sine_tx=sine_value(10))
    assert validate(good, bank, 5) == []
    cases = {
        "V1": (good, 6),
        "V2": (make_record(tx_index=5, sine_tx=23171, sines=[23170] * 4, fnumber=16), 5),
        "V3": (make_record(tx_index=5, fnumber=7), 5),
        "V5": (make_record(tx_index=5, spacing=(3, 4, 5, 9)), 5),
        "V6": (make_record(tx_index=5, zone_bound=(512, 256, 2048), spacing=(3, 3, 3, 6)), 5),
        "V7": (make_record(tx_index=5, zone_bound=(136, 512, 2048)), 5),
        "V8": (make_record(tx_index=5, zone_bound=(128, 512, 2048), spacing=(3, 5, 5, 6)), 5),
        "V9": (make_record(tx_index=5, fnumber=8), 5),
    }
    for rule, (record, trigger) in cases.items():
        check_bank = bank_for(window=2048, pitch=1024) if rule == "V9" else bank
        assert validate(record, check_bank, trigger) == [rule], rule

    # V1 on the whole 16-bit field
    for raw in (0x1005, 0x8005, 0x2005):
        data = bytearray(good.to_bytes())
        struct.pack_into("<H", data, 0, raw)
        assert validate(Record.from_bytes(bytes(data)), bank, 5) == ["V1"], hex(raw)
    wide_bank = bank_for(window=2048, pitch=256)
    wide_bank.line_mode = 1
    wide = make_wide_record(lines=8, tx_index=5)
    data = bytearray(wide.to_bytes())
    data[1] |= 0x20
    assert validate(WideRecord.from_bytes(bytes(data), 8), wide_bank, 5) == ["V1"]

    # V4 just inside and just outside 2^21
    record = make_record(tx_index=5)
    record.cosine = (32767, 32767, 32767, 32767)
    assert validate(record, bank, 5) == []
    record.sine = (0, 0, 0, 1470)
    record.sine_tx = 0
    assert validate(record, bank, 5) == []
    record.sine = (0, 0, 0, 1471)
    assert validate(record, bank, 5) == ["V4"]

    # Line sines that differ from the transmit axis
    spread = make_record(tx_index=5, sine_tx=1000, sines=[990, 995, 1005, 1010])
    assert validate(spread, bank, 5) == []

    # Zones that start at their minimum depth, and an empty zone
    edge = make_record(tx_index=5, zone_bound=(2048, 2048, 8192), spacing=(3, 6, 6, 7))
    assert validate(edge, bank, 5) == []


def test_dead_channels_and_short_windows_narrow_the_aperture():
    bank = bank_for(window=2048, pitch=1024)
    record = make_record(fnumber=8)
    assert validate(record, bank, 0) == ["V9"]
    extent = aperture_extent(record, bank)
    bank.dead[:] = np.abs(bank.positions()) >= extent
    assert aperture_extent(record, bank) < extent
    bank.dead[:] = True
    assert aperture_extent(record, bank) == 0 and validate(record, bank, 0) == []


@pytest.mark.parametrize("degrees", [45, -45])
def test_spread_limit_records(degrees):
    bank = bank_for(window=2048, pitch=256)
    centre = 23170 if degrees > 0 else -23170
    limit = spread_record(bank, centre, fnumber=16, spread=13)
    beyond = spread_record(bank, centre, fnumber=16, spread=14)
    assert validate(limit, bank, 0) == []
    assert validate(beyond, bank, 0) == ["V10"]
    assert 12.98 < spread_samples(limit, bank) <= 13.0
    assert 13.9 < spread_samples(beyond, bank) <= 14.0

    # One more unit of sine spread crosses the limit
    wider = make_record(sine_tx=limit.sine_tx, sines=list(limit.sine[:3]) + [limit.sine[3] + (1 if degrees > 0 else 0)],
                        fnumber=16)
    if degrees < 0:
        wider = make_record(sine_tx=limit.sine_tx, sines=[limit.sine[0] - 1] + list(limit.sine[1:]), fnumber=16)
    assert not spread_holds(wider, bank)

    # The real integer spread stays within the window
    n = np.arange(bank.window)
    delays = line_delays(limit, bank.positions(), n) >> 6
    issued = weights(limit, bank, n) != 0
    spread = np.where(issued, delays.max(axis=1) - delays.min(axis=1), 0)
    assert spread.max() == 13

    # Had the record beyond the limit been bound, its taps would leave the window
    samples = np.random.default_rng(RNG_SEED).integers(-4000, 4000, (64, 2048 + 272))
    assert not beamform(samples, limit, bank, BF64).window_fault
    assert beamform(samples, beyond, bank, BF64).window_fault


def test_delay_bound_records():
    bank = bank_for(window=2048, pitch=325)
    positive = delay_bound_record(bank, fnumber=16)
    assert validate(positive, bank, 0) == []
    assert delay_extremes(positive, bank)[1] == 248
    samples = np.random.default_rng(RNG_SEED).integers(-4000, 4000, (64, 2048 + 272))
    assert not beamform(samples, positive, bank, BF64).window_fault
    bank = bank_for(window=16384, pitch=256)
    negative = delay_bound_record(bank, fnumber=255, sign=-1)
    assert validate(negative, bank, 0) == []
    low, high = delay_extremes(negative, bank)
    assert low == -248 and high <= 248
    samples = np.random.default_rng(RNG_SEED).integers(-4000, 4000, (64, 16384 + 272))
    assert not beamform(samples, negative, bank, BF64).window_fault
    assert delay_bound_record(bank_for(window=2048, pitch=1024), fnumber=8) is None


@pytest.mark.parametrize("fnumber,limit", [(8, 655), (10, 1024), (16, 2621)])
@pytest.mark.parametrize("sine_tx", [SINE_LIMIT_45, -SINE_LIMIT_45, 0])
def test_offset_rule_at_its_limit(fnumber, limit, sine_tx):
    bank = bank_for(window=512, pitch=16)
    assert 25 * limit <= 256 * fnumber ** 2 < 25 * (limit + 1)
    for side in (1, -1):
        for line in range(4):
            sines = [sine_tx] * 4
            sines[line] = sine_tx + side * limit
            record = make_record(sine_tx=sine_tx, sines=sines, fnumber=fnumber)
            assert validate(record, bank, 0) == [], (side, line)
            sines[line] += side
            record = make_record(sine_tx=sine_tx, sines=sines, fnumber=fnumber)
            assert validate(record, bank, 0) == ["V21"], (side, line)


def test_offset_rule_without_an_aperture():
    bank = bank_for(window=512, pitch=16)
    bank.dead[:] = True
    record = make_record(sine_tx=SINE_LIMIT_45, sines=[SINE_LIMIT_45] * 3 + [SINE_LIMIT_45 - 656], fnumber=8)
    assert not aperture_exists(record, bank)
    assert validate(record, bank, 0) == ["V21"]
    closed = bank_for(window=256, pitch=256)
    record = make_record(sine_tx=0, sines=[0, 0, 0, 10000], fnumber=255)
    assert validate(record, closed, 0) == []
    record = make_record(sine_tx=0, sines=[-30000, 0, 0, 0], fnumber=32)
    assert not aperture_exists(record, bank_for(window=16, pitch=256))
    assert validate(record, bank_for(window=16, pitch=256), 0) == ["V21"]


@pytest.mark.parametrize("overlap", [False, True])
def test_sector_records_accepted_at_fnumber_half(overlap):
    for build in (BF64, BF128):
        bank = bank_for(build, window=2048, pitch=120)
        for transmit in range(sector_transmits(overlap)):
            record = sector_record(transmit, overlap=overlap, fnumber=8)
            assert offset_rule_holds(record), transmit
            assert validate(record, bank, transmit) == [], (build.channels, transmit)


@pytest.mark.parametrize("centre", [SINE_LIMIT_45, -SINE_LIMIT_45])
def test_spread_corner_records_meet_the_offset_rule(centre):
    bank = bank_for(BF64, window=1024, pitch=256)
    record = spread_record(bank, centre, fnumber=16, spread=13)
    assert offset_rule_holds(record)
    assert validate(record, bank, 0) == []
    assert 12.98 < spread_samples(record, bank) <= 13.0


def test_four_line_aperture_depth_floor():
    bank = bank_for(window=512, pitch=16)
    channel = 33
    record = make_record(fnumber=16, shape=1)
    product = 16 * abs(int(bank.positions()[channel]))
    assert product // 256 + 1 == 4
    n = np.arange(512)
    w = weights(record, bank, n)[channel]
    assert FOUR_LINE_APERTURE_DEPTH == 32
    assert not w[:FOUR_LINE_APERTURE_DEPTH].any()
    for depth in range(FOUR_LINE_APERTURE_DEPTH, 512):
        assert w[depth] == window_table()[1][product // (2 * depth)] != 0

    # Eight- and sixteen-line banks keep their own floor
    for mode, lines in ((1, 8), (2, 16)):
        wide_bank = bank_for(window=512, pitch=16, line_mode=mode)
        wide = make_wide_record(lines=lines, fnumber=16, shape=1)
        w = weights(wide, wide_bank, n)[channel]
        assert MIN_APERTURE_DEPTH == 8
        assert not w[:MIN_APERTURE_DEPTH].any()
        assert w[MIN_APERTURE_DEPTH] == window_table()[1][product // (2 * MIN_APERTURE_DEPTH)] != 0


# ============================================================================
# Check schedule
# ============================================================================


def test_check_time_table():
    for build, times in ((BF64, (220, 500, 504)), (BF128, (252, 532, 536))):
        bank = bank_for(build, window=256, pitch=64)
        closed = bank_for(build, window=256, pitch=256)
        none = make_record(fnumber=255)
        assert not aperture_exists(none, closed)
        assert check_time(none, closed) == times[0]
        assert check_time(make_record(sine_tx=0, sines=[16385, 0, 0, 0], fnumber=16), bank) == times[1]
        assert check_time(make_record(sine_tx=0, sines=[0, 0, 0, -16385], fnumber=16), bank) == times[1]
        assert check_time(make_record(sine_tx=0, sines=[16384, -16384, 0, 0], fnumber=16), bank) == times[2]
        assert check_time(make_record(sine_tx=0, sines=[32767] * 4, fnumber=8), bank) == times[2]
        assert longest_check(build) == times[2]

        # Broken rules and dead channels change nothing but the aperture
        broken = make_record(tx_index=9, sine_tx=30000, sines=[16384] * 4, fnumber=16, spacing=(9, 9, 9, 9))
        assert validate(broken, bank, 0) and check_time(broken, bank) == times[2]
        dead = bank_for(build, window=256, pitch=64)
        dead.dead[:] = True
        assert check_time(make_record(fnumber=16), dead) == times[0]

    # Channels at X_g = 0 still form an aperture
    flat = bank_for(BF64, window=256, pitch=0)
    assert aperture_exists(make_record(fnumber=255), flat)


def test_latest_last_beat_figures():
    assert DEADLINE_CYCLES == 2160
    assert latest_last_beat(BF64) == 1008 == 112 * 9
    assert latest_last_beat(BF128) == 1072 == 119 * 9 + 1
    assert latest_idle_last_beat(longest_check(BF64)) == 505
    assert latest_idle_last_beat(longest_check(BF128)) == 537

    # Demand read presented in cycle c + 4, deadline tick 2,161 cycles after c
    assert DEADLINE_CYCLES + 1 - 4 - latest_last_beat(BF64) == 1149
    assert DEADLINE_CYCLES + 1 - 4 - latest_last_beat(BF128) == 1085


def test_demand_record_behind_two_prefetched_checks():
    longest = longest_check(BF64)
    reads = [RecordRead(slot=1, last_beat=0, check=longest, name="a+1"),
             RecordRead(slot=2, last_beat=12, check=longest, name="a+2"),
             RecordRead(slot=3, last_beat=505, check=longest, bound=-900, name="a")]
    first, second, demand = check_schedule(reads)
    assert (first.start, first.armed) == (1, 505)
    assert (second.start, second.armed) == (505, 1009)
    assert (demand.start, demand.armed) == (1009, 1513)
    assert demand.armed == 505 + latest_last_beat(BF64)
    assert armed_by_rule(505, longest, running=(second.start, longest)) == demand.armed
    assert demand.in_time(1513) and not demand.in_time(1512)

    # One cycle later the demand joins while the second check still runs
    reads[2].last_beat = 506
    assert check_schedule(reads)[2].armed == 1513

    # One cycle earlier it joins in the cycle the second check starts, and goes first
    reads[2].last_beat = 504
    first, second, demand = check_schedule(reads)
    assert (demand.start, demand.armed, second.start) == (505, 1009, 1009)


def test_prefetched_record_one_check_ahead():
    longest = longest_check(BF64)
    reads = [RecordRead(slot=1, last_beat=0, check=longest, name="1"),
             RecordRead(slot=2, last_beat=12, check=longest, bound=-300, name="2")]
    first, bound = check_schedule(reads)
    assert (first.armed, bound.start, bound.armed) == (505, 505, 1009)
    assert armed_by_rule(12, longest, running=(1, longest)) == 1009
    assert armed_by_rule(12, longest) == 517


def test_checker_order_and_unchecked_slots():
    # The bound slot goes ahead of a lower slot number, else the lowest goes first
    reads = [RecordRead(slot=3, last_beat=10, check=220),
             RecordRead(slot=0, last_beat=0, check=504),
             RecordRead(slot=1, last_beat=20, check=500, bound=5),
             RecordRead(slot=2, last_beat=30, check=504)]
    late, running, bound, low = check_schedule(reads)
    assert running.start == 1 and bound.start == 505 and low.start == 1005 and late.start == 1509

    # Error bursts arm in the cycle after the last beat, dropped slots never start
    reads = [RecordRead(slot=0, last_beat=0, check=504),
             RecordRead(slot=1, last_beat=3, check=504, error=True),
             RecordRead(slot=2, last_beat=7, check=504, dropped=400),
             RecordRead(slot=3, last_beat=11, check=504)]
    first, error, dropped, last = check_schedule(reads)
    assert error.armed == 4 and error.start is None
    assert dropped.start is None and dropped.armed is None and not dropped.in_time(10 ** 6)
    assert last.start == 505


def prefetch_reads(first, slots, presented, build=BF64):
    return [RecordRead(slot=slot, last_beat=None, check=longest_check(build), index=first + number,
                       presented=presented + number, name=str(first + number))
            for number, slot in enumerate(slots)]


def test_trigger_binding_checks():
    longest = longest_check(BF64)
    demand, ahead, behind = prefetch_reads(7, (0, 1, 2), 4)
    demand.last_beat, ahead.last_beat, behind.last_beat = 40, 60, 70
    first = Trigger(cycle=0, index=7, deadline=DEADLINE_CYCLES + 1)
    bound = apply_triggers([demand, ahead, behind], [first])
    assert [read.bound for read in bound] == [4, None, None]
    assert [read.dropped for read in bound] == [DEADLINE_CYCLES + 1, None, None]
    assert demand.bound is None

    # A prefetched read is bound three cycles after the trigger
    second = Trigger(cycle=5000, index=8, deadline=5000 + DEADLINE_CYCLES + 1)
    bound = apply_triggers([demand, ahead, behind], [first, second])
    assert bound[1].bound == 5003 and bound[2].dropped is None

    # A bound read that has not started by its deadline is never checked
    demand.last_beat = DEADLINE_CYCLES + 1
    late, _, _ = check_schedule([demand, ahead, behind], [first])
    assert late.start is None and not late.in_time(first.deadline)
    demand.last_beat = DEADLINE_CYCLES - longest
    ahead.last_beat = behind.last_beat = 10 ** 5
    armed, _, _ = check_schedule([demand, ahead, behind], [first])
    assert armed.armed == first.deadline

    # The frame length wraps the wanted records
    assert Trigger(cycle=0, index=2, frame=3).wanted() == {0, 1}


def test_trigger_discard_skips_unwanted_checks():
    longest = longest_check(BF64)
    window, ahead, behind = prefetch_reads(20, (0, 1, 2), 4)
    window.last_beat = 40
    skipped, prefetched = prefetch_reads(40, (3, 0), 5004)
    triggers = [Trigger(cycle=0, index=20, deadline=DEADLINE_CYCLES + 1),
                Trigger(cycle=5000, index=40, deadline=5000 + DEADLINE_CYCLES + 1),
                Trigger(cycle=7500, index=41, deadline=7500 + DEADLINE_CYCLES + 1)]
    deadline = triggers[2].deadline
    reads = [window, ahead, behind, skipped, prefetched]

    # Records 21 and 22 arrive just before record 41 and are never checked
    for beyond, in_time in ((0, True), (1, False)):
        last = deadline - latest_idle_last_beat(longest) + beyond
        ahead.last_beat, behind.last_beat, skipped.last_beat = last - 505, last - 495, last - 485
        prefetched.last_beat = last
        checks = check_schedule(reads, triggers)
        assert [check.start for check in checks[1:4]] == [None, None, None]
        assert checks[4].read.bound == 7503 and checks[4].start == last + 1
        assert checks[4].in_time(deadline) == in_time

    # Kept and checked, records 21 and 22 would make record 41 late by far
    kept = [replace(read) for read in reads]
    kept[0].bound, kept[3].bound, kept[4].bound = 4, 5004, 7503
    kept[3].dropped = triggers[1].deadline
    checks = check_schedule(kept)
    assert [check.start for check in checks[1:4]] == [last - 504, last, None]
    assert checks[4].armed == last + 2 * longest


def test_discarded_check_runs_to_its_end():
    longest = longest_check(BF64)
    window, ahead, behind = prefetch_reads(20, (0, 1, 2), 4)
    window.last_beat, ahead.last_beat, behind.last_beat = 10, 4990, 4995
    demand = RecordRead(slot=3, last_beat=5100, check=longest, index=40, presented=5004)
    triggers = [Trigger(cycle=0, index=20), Trigger(cycle=5000, index=40)]
    checks = check_schedule([window, ahead, behind, demand], triggers)
    assert checks[1].start == 4991 and checks[1].read.dropped == 5003
    assert checks[2].start is None
    assert checks[3].read.bound == 5004 and checks[3].start == 4991 + longest


@pytest.mark.parametrize("build", [BF64, BF128])
def test_wanted_check_ahead_of_prefetch_at_bound(build):
    longest = longest_check(build)
    window, bound, ahead = prefetch_reads(50, (0, 1, 2), 4, build)
    window.last_beat = 40
    following = RecordRead(slot=3, last_beat=5020, check=longest, index=53, presented=5004)
    trigger = Trigger(cycle=5000, index=51, deadline=5000 + DEADLINE_CYCLES + 1)
    triggers = [Trigger(cycle=0, index=50), trigger]
    for beyond, in_time in ((0, True), (1, False)):
        bound.last_beat = trigger.deadline - latest_last_beat(build) + beyond
        ahead.last_beat = bound.last_beat - 1
        checks = check_schedule([window, bound, ahead, following], triggers)
        assert checks[3].armed < ahead.last_beat
        assert checks[2].read.dropped is None and checks[2].start == bound.last_beat
        assert checks[1].start == bound.last_beat + longest
        assert checks[1].armed == bound.last_beat + latest_last_beat(build)
        assert checks[1].in_time(trigger.deadline) == in_time


@pytest.mark.parametrize("build", [BF64, BF128])
def test_schedule_keeps_the_stated_waiting_bound(build):
    rng = np.random.default_rng(RNG_SEED)
    longest = longest_check(build)
    times = (188 + build.channels // 2, 468 + build.channels // 2, longest)
    for _ in range(3000):
        reads = [RecordRead(slot=slot, last_beat=int(rng.integers(0, 1500)), check=int(rng.choice(times)))
                 for slot in range(4)]
        newest = int(rng.integers(0, 4))
        demand = bool(rng.integers(0, 2))
        trigger = int(rng.integers(0, 1500))
        if demand:
            reads[newest].bound = trigger + 4
            reads[newest].last_beat = trigger + 4 + int(rng.integers(1, 1200))
        else:
            reads[newest].bound = trigger + 3
        checks = check_schedule(reads)
        target = checks[newest]
        last_beat, check = target.read.last_beat, target.read.check

        # Rule 2 of the interface, with the check running after the last beat
        if last_beat + 1 >= target.read.bound:
            assert target.armed <= last_beat + longest + check
            running = [(c.start, c.read.check) for c in checks
                       if c is not target and c.start is not None
                       and c.start <= last_beat + 1 < c.start + c.read.check]
            assert armed_by_rule(last_beat, check, running[0] if running else None) == target.armed
        # Rule 1, a prefetched slot that joins before it is bound
        else:
            assert not demand and target.armed <= trigger + 2 + 2 * longest


# ============================================================================
# Records, registers and AFE beats
# ============================================================================


def test_record_bytes_round_trip():
    record = make_record(tx_index=0x123, sine_tx=-1234, sines=[-1240, -1236, -1232, -1228], fnumber=40,
                         shape=3, overlap=True, zone_bound=(256, 1024, 4096), spacing=(3, 5, 6, 7))
    data = bytearray(record.to_bytes())
    data[6] = data[7] = 0xAA
    data[34:] = bytes([0x55]) * 30
    data[2] |= 0xF8
    decoded = Record.from_bytes(bytes(data))
    assert decoded == record
    assert struct.unpack_from("<h", data, 4)[0] == -1234
    assert frame_table_bytes([record, record])[64:] == record.to_bytes()


def test_bank_register_round_trip():
    rng = np.random.default_rng(RNG_SEED)
    bank = reset_bank(BF128)
    bank.window_len = 1000
    bank.pitch = 300
    bank.frame_table = 0x12_3456_7840
    bank.lane = rng.permutation(128) % 16
    bank.dead = rng.random(128) < 0.1
    bank.offset = rng.integers(-8192, 8192, 128)
    bank.gain = rng.integers(0, 1 << 16, (4, 65))
    bank.depth_weight = rng.integers(0, 32769, 65)
    bank.iq_enable = True
    bank.decimation = 2
    bank.phase_inc = 0xBEEF
    bank.iq_coeff = rng.integers(-(1 << 17), 1 << 17, 64)
    again = bank_from_registers(BF128, dict(bank_register_writes(bank)))
    assert bank.window == again.window == 1000 & ~7
    for name in ("lane", "dead", "offset", "gain", "depth_weight", "iq_coeff"):
        assert np.array_equal(getattr(bank, name), getattr(again, name))
    assert again.frame_table == bank.frame_table and again.pitch == 300
    assert (again.iq_enable, again.decimation, again.phase_inc) == (True, 2, 0xBEEF)
    assert not apply_bank_write(again, 0x1024, 1)
    assert not apply_bank_write(again, 0x1A04, 1)


def test_afe_packing_and_ingress():
    rng = np.random.default_rng(RNG_SEED)
    bank = bank_for(window=256)
    bank.lane = np.concatenate([rng.permutation(16) for _ in range(4)])
    bank.offset = rng.integers(-300, 300, 64)
    elements = rng.integers(-8192, 8192, (64, 40))
    lanes = afe_lanes(elements, bank, upper_bits=2)
    beats = pack_beats(lanes)
    assert np.array_equal(unpack_beats(beats), lanes)
    channel = 21
    lane = int(bank.lane[channel])
    raw = beats[1][7] >> (16 * lane) & 0x3FFF
    assert raw == (elements[channel, 7] + bank.offset[channel]) & 0x3FFF
    x = corrected_samples(lanes, bank)
    wrapped = ((elements + bank.offset[:, None] + 8192) % 16384) - 8192
    assert np.array_equal(x, np.clip(wrapped - bank.offset[:, None], -8192, 8191))
    fine = np.abs(elements + bank.offset[:, None]) < 8000
    assert np.array_equal(x[fine], elements[fine])
    assert fine.sum() > 0.9 * fine.size

    missing = np.zeros((4, 40), dtype=bool)
    missing[2, 11] = True
    x = corrected_samples(lanes, bank, missing)
    assert not x[32:48, 11].any() and x[48:, 11].any()


# ============================================================================
# Block sequence and ring
# ============================================================================


def small_sequence_bank(**fields):
    bank = bank_for(window=256, pitch=256, **fields)
    bank.depth_weight = np.linspace(0, 32768, 65).astype(np.int64)
    return bank


def random_samples(seed, bank):
    return np.random.default_rng(seed).integers(-4000, 4000, (bank.channels, bank.window + 272))


def test_overlap_sequence_and_ring():
    bank = small_sequence_bank(tx_per_frame=3)
    ring = Ring(base=0x1000_0000, slots=64, slot_shift=12)
    model = BlockModel(BF64, bank, ring)
    sines = [[sine_value(a + 0.1 * k) for k in range(4)] for a in (0.0, 0.2, 0.5)]
    records = [make_record(tx_index=t, sine_tx=sines[t][1], sines=sines[t], overlap=True, fnumber=16)
               for t in range(3)]

    # Partner rule needs lines 2 and 3 of t - 1 to equal lines 0 and 1 of t
    records[1].sine = (sines[0][2], sines[0][3], records[1].sine[2], records[1].sine[3])
    records[1].cosine = (records[0].cosine[2], records[0].cosine[3]) + records[1].cosine[2:]

    first = model.transmit(0, frame_start=True, record=records[0], samples=random_samples(1, bank))
    assert [r.line for r in first.records] == [0, 1]
    assert all(r.status == NO_PARTNER for r in first.records)

    second = model.transmit(1, record=records[1], samples=random_samples(2, bank))
    assert second.partner
    assert [(r.line, r.direction) for r in second.records] == [(0, 2), (1, 3)]
    assert all(r.status == COMBINED for r in second.records)
    stored = np.clip(first.lines[2:], -(1 << 23), (1 << 23) - 1)
    own = np.clip(second.lines[:2], -(1 << 23), (1 << 23) - 1)
    v = np.linspace(0, 32768, 65).astype(np.int64)
    n = np.arange(256)
    weight = v[n >> 8] + (((v[(n >> 8) + 1] - v[n >> 8]) * (n & 255) + 128) >> 8)
    expected = (weight * own + (32768 - weight) * stored + 16384) >> 15
    assert np.array_equal(np.stack([r.values for r in second.records]), expected)

    # Lines 0 and 1 of t = 2 have no partner (sines differ), so t = 1's stored lines go out first
    third = model.transmit(2, record=records[2], samples=random_samples(3, bank))
    assert [(r.tx_index, r.line, r.direction) for r in third.records] == [
        (1, 2, 4), (1, 3, 5), (2, 0, 4), (2, 1, 5), (2, 2, 6), (2, 3, 7)]
    assert all(r.status & NO_PARTNER for r in third.records)
    assert [r.slot for r in first.records + second.records + third.records] == list(range(10))
    assert ring.producer == 10


def test_skip_flush_and_drop():
    bank = small_sequence_bank(tx_per_frame=8)
    model = BlockModel(BF64, bank, Ring(slots=8, slot_shift=12))
    record = make_record(tx_index=0, overlap=True)
    model.transmit(0, frame_start=True, record=record, samples=random_samples(4, bank))

    # A late record skips the window but still flushes the stored lines
    late = model.transmit(1, fetch="late")
    assert late.skipped and [r.line for r in late.records] == [2, 3]
    assert model.counters["rec_late"] == 1

    # Stored lines of a different window length are dropped
    model.transmit(2, record=make_record(tx_index=2, overlap=True), samples=random_samples(5, bank))
    longer = bank.copy()
    longer.window_len = 512
    model.commit(longer)
    flushed = model.transmit(0, frame_start=True, record=make_record(tx_index=0), samples=random_samples(6, longer))
    assert flushed.generation == 1 and flushed.frame == 1
    assert flushed.records[0].status == DROPPED | NO_PARTNER
    assert flushed.records[0].samples == 0 and flushed.records[0].length == 256

    # Seven slots of eight are usable, so the last five lines find no slot
    assert [r.slot for r in flushed.records] == [6]
    assert len(flushed.unplaced) == 5 and flushed.unplaced[0].status & DROPPED
    assert model.counters["line_drop"] == 6
    assert model.ring.producer == 7


def test_missing_beat_status_and_format16_header():
    bank = small_sequence_bank(format16=True)
    model = BlockModel(BF64, bank, Ring(base=0x4000, slots=16, slot_shift=12))
    elements = element_rf([Scatterer(200, 0.0)], bank)
    lanes = afe_lanes(elements, bank)
    missing = np.zeros((4, 256 + 272), dtype=bool)
    missing[1, 100] = True
    window = model.transmit(0, frame_start=True, record=make_record(), lanes=lanes, missing=missing)
    record = window.records[0]
    assert record.status == MISSING_SAMPLE and model.counters["missing1"] == 1
    header = record.header_bytes()
    frame, tx, line, mode, direction, angle, _, status, samples, length, slot, _ = struct.unpack("<HHBBHhHIIIII", header)
    assert (frame, tx, line, mode, direction, status, samples, length, slot) == (0, 0, 0, 2, 0, 1, 256, 256, 0)
    data = record.data_bytes()
    assert len(data) == 512
    words = np.frombuffer(data, dtype="<i2")
    out = np.clip((window.lines[0] * 16384 + 8192) >> 14, -(1 << 23), (1 << 23) - 1)
    assert np.array_equal(words, np.clip((out + 128) >> 8, -32768, 32767))


def test_no_fit_record():
    bank = small_sequence_bank()
    bank.window_len = 1360
    model = BlockModel(BF64, bank, Ring(slots=4, slot_shift=12))
    window = model.transmit(0, frame_start=True, record=make_record(), samples=random_samples(7, bank))
    assert window.records[0].status & NO_FIT and window.records[0].samples == 0
    assert window.records[0].data_length() == 4080


def test_twenty_four_bit_packing():
    bank = small_sequence_bank()
    model = BlockModel(BF64, bank, Ring(slots=16, slot_shift=12))
    window = model.transmit(0, frame_start=True, record=make_record(), samples=random_samples(8, bank))
    record = window.records[2]
    data = record.data_bytes()
    assert len(data) == 768
    for m in (0, 17, 255):
        value = int.from_bytes(data[3 * m:3 * m + 3], "little", signed=True)
        assert value == record.values[m]


# ============================================================================
# Speed
# ============================================================================


def test_large_build_fixed_point_runs():
    bank = bank_for(BF128, window=2048, pitch=256)
    record = make_record(sine_tx=sine_value(-20), fnumber=24)
    assert validate(record, bank, 0) == []
    elements = element_rf([Scatterer(1200, -0.34)], bank)
    result = beamform(corrected_samples(afe_lanes(elements, bank), bank), record, bank, BF128)
    assert result.issued == 4 * int(np.count_nonzero(weights(record, bank, np.arange(2048))))
    assert not result.window_fault
    wake = wake_schedule(record, bank, BF128)
    half = [0, 0, 1665, 1281, 897, 513, 0, 0]
    assert resume_points(wake) == half + half[::-1]
    assert result.sram["writes"] == lane_writes(bank, wake) < 128 * (2048 + 272) // 8
    live = int(np.count_nonzero(result.weights.any(axis=1)))
    assert 0 < live < 128 and result.sram["fill_reads"] == 3 * live
    assert result.sram["per_channel_sample"] < 0.3


def test_wake_samples():
    bank = bank_for(window=2048, pitch=256)
    bank.dead[8:16] = True
    record = make_record(fnumber=16)
    wake = wake_samples(record, bank, BF64)
    assert wake[1] is None
    assert wake[0] == 16 * 49 * 256 // 256 + 1 - 16
    # The depth floor of four-line banks holds the centre slices to sample 32
    assert wake[3] == max(16 * 1 * 256 // 256 + 1, 32) - 16
    first = np.argmax(weights(record, bank, np.arange(2048)) != 0, axis=1)
    assert all(wake[k] is None or wake[k] < first[8 * k:8 * k + 8].min() for k in range(8))


# ============================================================================
# Recording schedule
# ============================================================================


def lane_writes(bank, wake):
    """Buffer words written in one window, period by period as the lanes write
    them: one word of channel (7 - p) mod 8 in every recorded period p."""
    total = 0
    for index, sample in enumerate(wake):
        resume = resume_point(sample)
        for period in range(bank.window + 272):
            if bank.dead[8 * index + (7 - period) % 8]:
                continue
            if sample != NEVER_WAKE and not resume:
                total += 1
            elif period <= 241 or (resume and period >= resume + 7):
                total += 1
    return total


def test_resume_worked_example():
    """Small build, W = 2,048, F-number 1, PITCH 256: the table of the
    recording schedule."""
    bank = bank_for(window=2048, pitch=256)
    record = make_record(fnumber=16)
    wake = wake_schedule(record, bank, BF64)
    assert first_samples(record, bank, BF64) == [785, 529, 273, 32, 32, 273, 529, 785]
    assert wake == [769, 513, 257, 16, 16, 257, 513, 769]
    assert resume_points(wake) == [505, 249, 0, 0, 0, 0, 249, 505]
    for index, (period, resume) in {0: (512, 505), 7: (512, 505), 1: (256, 249), 6: (256, 249)}.items():
        late = [p for p in write_periods(bank, wake, index) if p > 241]
        assert late[0] == period and (7 - period) % 8 == 7
        assert late == list(range(resume + 7, 2048 + 272))

    power = window_power(record, bank, BF64, beamform(np.zeros((64, 2320), dtype=np.int64), record, bank, BF64))
    assert power.record_runs(0, -7) == [(-6, 9 * 242 - 1), (9 * 505, 9 * 2320 + 1)]
    assert power.record_runs(1, -7) == [(-6, 9 * 242 - 1), (9 * 249, 9 * 2320 + 1)]
    assert power.record_runs(2, -7) == [(-6, 9 * 2320 + 1)]
    assert power.slices[0].writes == len(power.slices[0].write_periods) == 242 + 2320 - 512


def test_resume_threshold():
    assert [resume_point(w) for w in (0, 264, 505, 506, 507, 1000)] == [0, 0, 0, 0, 243, 736]
    assert resume_point(NEVER_WAKE) == 0


@pytest.mark.parametrize("phase", range(8))
def test_resume_phases(phase):
    """Resume at R with R mod 8 = phase: no write in periods R to R + 6, one
    per period after, and the first word of every channel starts at or after R
    with the word before it starting below R."""
    bank = bank_for(window=1024)
    resume = 248 + phase
    wake = [resume + 264] + [0] * 7
    assert resume_point(wake[0]) == resume and resume % 8 == phase
    periods = [p for p in write_periods(bank, wake, 0) if p > 241]
    assert periods == list(range(resume + 7, 1024 + 272))
    for channel in range(8):
        first = min(p for p in periods if (7 - p) % 8 == channel)
        word = (first + channel - 7) // 8
        assert 8 * word - channel >= resume > 8 * (word - 1) - channel
        assert first == 8 * word - channel + 7
        assert resume + 7 <= first <= resume + 14
    first_channel = (7 - periods[0]) % 8
    assert first_channel == (8 - phase) % 8 and periods[0] - 7 == resume


@pytest.mark.parametrize("build", [BF64, BF128], ids=lambda b: b.name)
@pytest.mark.parametrize("fnumber", [16, 24, 41])
def test_resume_writes_by_period(build, fnumber):
    bank = bank_for(build, window=2048, pitch=256)
    bank.dead[[3, 9, 60]] = True
    record = make_record(fnumber=fnumber)
    wake = wake_schedule(record, bank, build)
    result = beamform(np.zeros((build.channels, 2320), dtype=np.int64), record, bank, build)
    power = window_power(record, bank, build, result)
    assert result.sram["writes"] == lane_writes(bank, wake) == sum(item.writes for item in power.slices)
    assert any(resume_points(wake))


def slice_reads_at(wake, relative, slot_span=8):
    """Delays of one slice whose channels first issue at sample ``wake`` with
    integer delay ``wake + relative`` and advance one sample per sample."""
    window = wake + 64
    n = np.arange(window)
    integer = np.maximum(n + relative, 0)
    delays = np.broadcast_to((integer << 6)[None, None, :], (slot_span, 4, window)).copy()
    weight = np.zeros((slot_span, window), dtype=np.int64)
    weight[:, wake:] = 1000
    return delays, weight


@pytest.mark.parametrize("wake", range(507, 515))
def test_resume_read_margin(wake):
    """A read at the wake with an integer delay of n - 249, the lowest that the
    delay bound and the delay error allow, touches no word before R = w - 264
    in any channel. The check against R faults a read of a word before it, and
    at the wake the oldest word still held in the ring already starts at or
    after R."""
    resume = resume_point(wake)
    delays, weight = slice_reads_at(wake, -249)
    assert not buffer_schedule(delays, weight, np.full(8, resume))[0]
    fault, samples, _ = buffer_schedule(delays, weight, np.full(8, resume + 24))
    assert fault and samples >= 1
    assert not buffer_schedule(delays, weight, np.zeros(8, dtype=np.int64))[0]
    for slot in range(8):
        newest = (wake + 272 - 2 + slot - 7) >> 3
        assert 8 * (newest - 65) - slot >= resume


# ============================================================================
# Sector geometry
# ============================================================================


@pytest.mark.parametrize("overlap", [False, True])
def test_sector_frame_geometry(overlap):
    """128 directions over +-45 degrees, four lines per transmit at the line pitch
    around the axis, every record valid on both builds, partners in overlap mode."""
    count = sector_transmits(overlap)
    assert count == (63 if overlap else 32)
    assert direction_degrees(0) == -45 and direction_degrees(127) == 45
    pitch = 90 / 127
    directions = set()
    records = sector_frame(count, overlap=overlap)
    for t, record in enumerate(records):
        first = (2 if overlap else 4) * t
        angles = [math.degrees(math.asin(s / 32768)) for s in record.sine]
        axis = math.degrees(math.asin(record.sine_tx / 32768))
        assert np.allclose(np.diff(angles), pitch, atol=0.01)
        assert abs(np.mean(angles) - axis) < 0.01
        assert abs(axis - transmit_degrees(t, overlap)) < 0.005
        directions.update(range(first, first + 4))
        for build in (BF64, BF128):
            assert validate(record, bank_for(build, window=1024), t) == []
    assert directions == set(range(128))
    if overlap:
        for current, following in zip(records, records[1:]):
            assert current.sine[2:] == following.sine[:2]
    assert transmit_degrees(nearest_transmit(-45, overlap), overlap) < -43.9
    assert abs(transmit_degrees(nearest_transmit(30, overlap), overlap) - 30) < 0.75
    assert sector_record(5, overlap=overlap, tx_index=0).tx_index == 0


# ============================================================================
# IQ demodulation
# ============================================================================

IQ_DECIMATIONS = [0, 1, 2, 3]


def random_coefficients(rng, bits=18):
    return list(rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), 64))


def test_quarter_table():
    assert QUARTER_TABLE[0] == 0 and QUARTER_TABLE[256] == 131071 and QUARTER_TABLE[128] == 92681
    assert np.all(np.diff(QUARTER_TABLE) > 0)
    exact = 131071 * np.sin(np.pi * np.arange(257) / 512)
    assert np.all(np.abs(QUARTER_TABLE - exact) <= 0.5)

    # Table phase is theta / 64 rounded half up, and the quadrants follow cos and sin
    n = np.arange(4096)
    for phase_inc in (0, 1, 37, 4096, 0x7FFF, 0x8000, 0xFFFF):
        theta = (n * phase_inc) % 65536
        p = np.floor(theta / 64 + 0.5).astype(np.int64) % 1024
        assert np.array_equal(table_phase(n, phase_inc), p)
        cos, sin = trig(n, phase_inc)
        assert np.all(np.abs(cos - 131071 * np.cos(2 * np.pi * p / 1024)) <= 0.5)
        assert np.all(np.abs(sin - 131071 * np.sin(2 * np.pi * p / 1024)) <= 0.5)


def test_mixer_scalar():
    rng = np.random.default_rng(RNG_SEED + 30)
    z = rng.integers(-(1 << 23), 1 << 23, 512)
    z[:4] = [-(1 << 23), (1 << 23) - 1, 0, -1]
    xi, xq = mix(z, 0x1234)
    cos, sin = trig(np.arange(512), 0x1234)
    for n in range(512):
        assert xi[n] == (int(z[n]) * int(cos[n]) + 65536) // 131072
        assert xq[n] == (-int(z[n]) * int(sin[n]) + 65536) // 131072
        assert -(1 << 23) <= xi[n] < 1 << 23 and -(1 << 23) <= xq[n] < 1 << 23


@pytest.mark.parametrize("decim", IQ_DECIMATIONS)
def test_transposed_equals_direct(decim):
    rng = np.random.default_rng(RNG_SEED + 31 + decim)
    for length in (256, 264, 1024):
        z = rng.integers(-(1 << 23), 1 << 23, length)
        coefficients = random_coefficients(rng)
        phase_inc = int(rng.integers(0, 1 << 16))
        transposed = demodulate(z, coefficients, decim, phase_inc, form="transposed")
        direct = demodulate(z, coefficients, decim, phase_inc, form="direct")
        assert transposed.outputs == length >> decim
        assert np.array_equal(transposed.acc_i, direct.acc_i)
        assert np.array_equal(transposed.acc_q, direct.acc_q)
        assert np.array_equal(transposed.i, direct.i) and np.array_equal(transposed.q, direct.q)
        assert transposed.ops == direct.ops

    # Largest terms of both signs in every tap reach the 40-bit bound but not past it
    z = np.where(np.arange(256) % 2 == 0, -(1 << 23), (1 << 23) - 1)
    extreme = [-(1 << 17)] * 64
    result = demodulate(z, extreme, decim, 0)
    assert np.abs(result.acc_i).max() < 1 << 39


def test_filter_scalar_definition():
    """acc(m) from the formula in Python integers, for one record per decimation."""
    rng = np.random.default_rng(RNG_SEED + 35)
    for decim in IQ_DECIMATIONS:
        factor = 1 << decim
        x = [int(v) for v in rng.integers(-(1 << 23), 1 << 23, 256)]
        h = [int(v) for v in random_coefficients(rng)]
        acc = filter_direct(np.array(x), h, decim)
        for m in range(256 // factor):
            total = 0
            for k in range(8 * factor):
                n = m * factor + 4 * factor - k
                if 0 <= n < 256:
                    total += (h[k] * x[n]) >> 8
            assert acc[m] == total


@pytest.mark.parametrize("decim", IQ_DECIMATIONS)
def test_operation_count(decim):
    for length in (256, 264, 2048):
        brute = 0
        factor = 1 << decim
        for n in range(length):
            u = -(-n // factor)
            brute += sum(1 for j in range(8) if 0 <= u - 4 + j < length // factor)
        _, _, ops = filter_transposed(np.zeros(length, dtype=np.int64), np.zeros(length, dtype=np.int64),
                                      [0] * 64, decim)
        assert ops == brute == operation_count(length, decim) == 8 * length - 16 * factor


@pytest.mark.parametrize("decim", IQ_DECIMATIONS)
def test_emission_schedule(decim):
    factor = 1 << decim
    for length in (256, 264, 16384):
        count = length // factor
        schedule = emission_schedule(length, decim)
        order = [m for n in sorted(schedule) for m in schedule[n]]
        assert order == list(range(count))
        for n, released in schedule.items():
            for m in released:
                # Every sample that feeds output m has come
                assert min(m * factor + 4 * factor, length - 1) <= n
            if n != length - 1:
                assert len(released) == 1 and n % factor == 0 and released[0] == n // factor - 4
        assert schedule[length - 1] == list(range(count - (5 if decim == 0 else 4), count))
        assert max(len(released) for released in schedule.values()) == (5 if decim == 0 else 4)


def symmetric_lowpass(decim, cutoff=0.1):
    h = lowpass(decim, cutoff)
    taps = 8 << decim
    assert h[:taps] == h[:taps][::-1]
    return h


@pytest.mark.parametrize("decim", IQ_DECIMATIONS)
def test_output_depth(decim):
    """Output m of an even-length symmetric filter lies at depth m D + 1/2."""
    factor = 1 << decim
    h = symmetric_lowpass(decim)
    gain = sum(h) / 65536
    length = 512
    count = length // factor
    interior = np.arange(4, count - 4)

    # A ramp comes out as its own depth, scaled by the DC gain
    ramp = double_demodulate(np.arange(length, dtype=float), h, decim, 0)
    assert np.allclose(ramp.real[interior] / gain, interior * factor + 0.5, atol=1e-9)

    # A constant line mixed by e^(-j w n) is a slowly turning phasor. The fixed
    # chain returns its phase at m D + 1/2, and P = 64 keeps the table phase exact.
    phase_inc = 64
    omega = 2 * np.pi * phase_inc / 65536
    result = demodulate(np.full(length, 1 << 20), h, decim, phase_inc)
    phasor = result.i[interior] + 1j * result.q[interior]
    depth = -np.unwrap(np.angle(phasor)) / omega
    assert np.allclose(depth, interior * factor + 0.5, atol=0.02)


def test_saturation_counted_i_and_q_apart():
    rng = np.random.default_rng(RNG_SEED + 36)
    big = [1 << 16] * 64

    # P = 0 has sin = 0, so only I saturates
    z = rng.integers(1 << 22, 1 << 23, 256)
    only_i = demodulate(z, big, 0, 0)
    assert only_i.saturated_i.sum() > 0 and only_i.saturated_q.sum() == 0
    assert only_i.saturations == int(only_i.saturated_i.sum())

    # P = 2^14 turns a quarter per sample, so I sees the even and Q the odd samples
    z = np.tile([1000, (1 << 23) - 1, -1000, -(1 << 23)], 64)
    only_q = demodulate(z, big, 0, 1 << 14)
    assert only_q.saturated_q.sum() > 0 and only_q.saturated_i.sum() == 0

    # Independent count from the unsaturated outputs
    for result in (only_i, only_q, demodulate(rng.integers(-(1 << 23), 1 << 23, 512), random_coefficients(rng), 1, 999)):
        for acc, values, flags in ((result.acc_i, result.i, result.saturated_i), (result.acc_q, result.q, result.saturated_q)):
            raw = [(int(a) + 128) >> 8 for a in acc]
            assert list(flags) == [not -(1 << 23) <= v < 1 << 23 for v in raw]
            assert list(values) == [min(max(v, -(1 << 23)), (1 << 23) - 1) for v in raw]


def test_iq16_rounding():
    values = np.array([-(1 << 23), -129, -128, -1, 0, 127, 128, 32767 * 256 + 127, 32767 * 256 + 128, (1 << 23) - 1])
    expected = [max(-32768, min(32767, (int(v) + 128) // 256)) for v in values]
    assert list(iq16(values)) == expected


def test_stream_matches_records():
    """Interleaved tokens of RF, IQ and dropped records give each record's outputs, in token order."""
    rng = np.random.default_rng(RNG_SEED + 37)
    tables = (random_coefficients(rng, 14), random_coefficients(rng, 14))
    plans = []
    for record in range(5):
        settings = IqSettings(iq=record != 2, decim=record % 4, phase_inc=int(rng.integers(0, 1 << 16)),
                              format16=bool(record % 2), bank=record % 2)
        length = 256 + 8 * record
        plans.append((record, settings, length, rng.integers(-(1 << 22), 1 << 22, length)))
    tokens = []
    positions = [0] * 5
    while any(positions[r] < plans[r][2] for r in range(5)):
        record = int(rng.choice([r for r in range(5) if positions[r] < plans[r][2]]))
        _, settings, length, z = plans[record]
        n = positions[record]
        positions[record] += 1
        tokens.append(IqToken(record, n == 0, n == length - 1, n, int(z[n]), settings,
                              {"length": length, "status": 0, "frame": record}))
    tokens.insert(100, IqToken(5, True, True, 0, 0, IqSettings(iq=True), {"length": 256, "status": 4}))

    stream = IqStream()
    produced = []
    for token in tokens[:100]:
        produced += stream.token(token, tables)[0]
    dropped, ops, saturations = stream.token(tokens[100], tables)
    assert len(dropped) == 1 and dropped[0].open and dropped[0].last and not dropped[0].data
    assert ops == 0 and saturations == 0
    for token in tokens[101:]:
        produced += stream.token(token, tables)[0]

    total_ops = 0
    for record, settings, length, z in plans:
        mine = [out for out in produced if out.record == record]
        assert mine[0].open and mine[0].settings == settings and mine[0].header["frame"] == record
        data = [out for out in mine if out.data]
        assert [out.last for out in data] == [False] * (len(data) - 1) + [True]
        if not settings.iq:
            assert mine[0].data and [out.value for out in data] == list(z)
            continue
        assert not mine[0].data
        expected = demodulate(z, tables[settings.bank], settings.decim, settings.phase_inc)
        assert [out.value for out in data] == list(expected.i)
        assert [out.value_q for out in data] == list(expected.q)
        total_ops += expected.ops
    assert stream.ops == total_ops and not stream.open


def point_line(decim_cases=IQ_DECIMATIONS):
    bank, record, x = point_case()
    fixed = equalize(beamform(x, record, bank, BF64).lines, bank)
    reference = double_lines(x, record, bank)
    return fixed, reference


@pytest.fixture(scope="module")
def point_lines():
    return point_line()


@pytest.mark.parametrize("decim", IQ_DECIMATIONS)
def test_iq_error_to_signal(point_lines, decim):
    fixed, reference = point_lines
    h = symmetric_lowpass(decim)
    phase_inc = 4096
    figures = []
    for line in range(4):
        result = demodulate(fixed[line], h, decim, phase_inc)
        exact = double_demodulate(reference[line], h, decim, phase_inc)
        figures.append(iq_error_to_signal_db(result.i, result.q, exact))
        assert result.saturations == 0
    print(f"IQ error to signal, D = {1 << decim}, 2.5 MHz: {max(figures):.1f} dB")
    assert max(figures) <= -45.0


# ============================================================================
# IQ records and ring
# ============================================================================


def iq_bank(decim=1, format16=False, **fields):
    bank = small_sequence_bank(**fields)
    bank.iq_enable = True
    bank.decimation = decim
    bank.phase_inc = 4096
    bank.format16 = format16
    bank.iq_coeff = np.array(lowpass(decim, 0.1))
    return bank


@pytest.mark.parametrize("format16", [False, True])
def test_iq_record_header_and_bytes(format16):
    bank = iq_bank(decim=2, format16=format16)
    model = BlockModel(BF64, bank, Ring(slots=16, slot_shift=12))
    window = model.transmit(0, frame_start=True, record=make_record(), samples=random_samples(9, bank))
    record = window.records[1]
    assert record.iq and record.outputs == 64
    header = record.header_bytes()
    iq_byte, reserved = header[10], header[11]
    status, samples, length = struct.unpack_from("<III", header, 12)
    assert (iq_byte, reserved, samples, length) == (1 | 2 << 1, 0, 64, 256)

    # Samples from the window's own line values
    out = equalize(window.lines, bank)[1]
    expected = demodulate(out, bank.iq_coeff, 2, 4096)
    width = 2 if format16 else 3
    data = record.data_bytes()
    assert len(data) == -(-64 * 2 * width // 16) * 16
    for m in (0, 1, 31, 63):
        i = int.from_bytes(data[2 * width * m:2 * width * m + width], "little", signed=True)
        q = int.from_bytes(data[2 * width * m + width:2 * width * (m + 1)], "little", signed=True)
        if format16:
            assert (i, q) == (iq16(expected.i[m]), iq16(expected.q[m]))
        else:
            assert (i, q) == (expected.i[m], expected.q[m])
    assert status & SATURATED == 0
    assert model.counters["iq_ops"] == 4 * expected.ops


def test_iq_saturated_status_and_no_fit():
    bank = iq_bank(decim=0)
    bank.iq_coeff = np.full(64, 1 << 16)
    bank.gain = np.full((4, 65), 65535)
    model = BlockModel(BF64, bank, Ring(slots=16, slot_shift=12))
    samples = np.full((bank.channels, bank.window + 272), 8000)
    window = model.transmit(0, frame_start=True, record=make_record(), samples=samples)
    assert any(r.status & SATURATED for r in window.records)
    assert model.counters["iq_sat"] == sum(r.saturations for r in window.records) > 0

    # IQ24 at D = 1 on 680 samples needs 4,080 bytes of data, which misses a 4 KB slot by 16
    bank = iq_bank(decim=0)
    bank.window_len = 680
    model = BlockModel(BF64, bank, Ring(slots=16, slot_shift=12))
    window = model.transmit(0, frame_start=True, record=make_record(),
                            samples=np.zeros((bank.channels, 680 + 272), dtype=np.int64))
    assert window.records[0].data_length() == 4080
    assert window.records[0].status & NO_FIT and window.records[0].samples == 0
    bank.decimation = 1
    model = BlockModel(BF64, bank, Ring(slots=16, slot_shift=12))
    window = model.transmit(0, frame_start=True, record=make_record(),
                            samples=np.zeros((bank.channels, 680 + 272), dtype=np.int64))
    assert not window.records[0].status & NO_FIT and window.records[0].samples == 340


@pytest.mark.parametrize("stored_iq", [False, True])
def test_stored_line_across_generations(stored_iq):
    """Stored lines keep their settings. An IQ stored line flushed in another generation is dropped."""
    bank = iq_bank(decim=1, tx_per_frame=8)
    bank.iq_enable = stored_iq
    model = BlockModel(BF64, bank, Ring(slots=32, slot_shift=12))
    model.transmit(0, frame_start=True, record=make_record(tx_index=0, overlap=True), samples=random_samples(11, bank))

    # Same generation: flushed with the kept settings, the coefficients of the bank
    later = model.transmit(1, fetch="late")
    assert [r.line for r in later.records] == [2, 3]
    assert all(r.iq == stored_iq and not r.status & DROPPED for r in later.records)
    if stored_iq:
        assert later.records[0].samples == 128 and later.records[0].decim == 1

    # Next generation, same length, settings changed in the new bank
    model.transmit(2, record=make_record(tx_index=2, overlap=True), samples=random_samples(12, bank))
    changed = bank.copy()
    changed.iq_enable = not stored_iq
    changed.decimation = 3
    changed.format16 = True
    model.commit(changed)
    flushed = model.transmit(0, frame_start=True, record=make_record(tx_index=0), samples=random_samples(13, changed))
    stored = flushed.records[:2]
    assert flushed.generation == 1 and [r.line for r in stored] == [2, 3]
    assert all(r.iq == stored_iq and r.format16 is False for r in stored)
    if stored_iq:
        assert all(r.status & DROPPED and r.samples == 0 and r.length == 256 and r.decim == 1 for r in stored)
    else:
        assert all(not r.status & DROPPED and r.samples == 256 for r in stored)
    assert all(r.iq != stored_iq and r.decim == 3 for r in flushed.records[2:])


# ============================================================================
# Applied delay of four-line records at the rule limits
# ============================================================================

DELAY_SWEEP_WINDOW = 2048
DELAY_SWEEP_PITCHES = (16, 120, 256, 1024)
DELAY_SWEEP_ZONES = (
    ((128, 512, 2048), (3, 4, 5, 6)),
    ((0, 0, 0), (3, 3, 3, 3)),
    ((512, 2048, 2048), (3, 5, 6, 6)),
    ((2048, 8192, 16384), (3, 6, 7, 8)),
)


def delay_sweep_records(bank, bounds, spacing):
    """Four-line records at F-number 0.5 to 1, steered to +-45 degrees, with
    the widest line span that V10 and V21 accept on either side of the
    transmit sine and centred on it, and with every line on the axis. None
    stands for a record that V9 rejects on the axis itself."""
    records = []
    for fnumber in (8, 10, 16):
        for sign in (1, -1):
            sine_tx = sign * SINE_LIMIT_45
            for side in (1, -1, 0):
                records.append(line_limit_record(bank, sine_tx, fnumber, side, shape=1,
                                                 zone_bound=bounds, spacing=spacing))
            records.append(make_record(sine_tx=sine_tx, fnumber=fnumber, shape=1,
                                       zone_bound=bounds, spacing=spacing))
    return records


@pytest.mark.parametrize("build", [BF64, BF128], ids=["small", "large"])
def test_four_line_delay_within_one_32nd(build):
    n = np.arange(DELAY_SWEEP_WINDOW)
    worst = 0.0
    where = None
    checked = 0
    for pitch in DELAY_SWEEP_PITCHES:
        bank = bank_for(build, window=DELAY_SWEEP_WINDOW, pitch=pitch)
        for bounds, spacing in DELAY_SWEEP_ZONES:
            for record in delay_sweep_records(bank, bounds, spacing):
                if record is None:
                    continue
                failed = validate(record, bank, 0)
                if failed:
                    assert failed == ["V9"] and set(record.sine) == {record.sine_tx}, (pitch, record, failed)
                    continue
                checked += 1
                delays = line_delays(record, bank.positions(), n)
                errors = delay_errors(delays, record, bank, weights(record, bank, n))
                if np.isnan(errors).all():
                    continue
                figure = float(np.nanmax(np.abs(errors)))
                if figure > worst:
                    worst, where = figure, (pitch, bounds, record.fnumber, record.sine)
    print(f"{build.channels} channels: {checked} records, worst applied delay {64 * worst:.2f}/64 sample at {where}")
    assert checked >= 180
    assert worst <= 1 / 32, f"worst applied delay {64 * worst:.2f}/64 sample at {where}"
