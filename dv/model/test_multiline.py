# ============================================================================
# test_multiline.py  Self-tests of the model's 8- and 16-line acquisition
# ============================================================================

import math
import struct

import numpy as np
import pytest

from model import (BF64, BF128, DROPPED, INCOMPLETE, NO_PARTNER, BlockModel, Ring, Scatterer, WideRecord, afe_lanes,
                   apply_bank_write, bank_from_registers, bank_register_writes, beamform, check_time,
                   corrected_samples, decode_record, delay_errors, double_compound, double_lines, element_rf,
                   error_to_signal_db, expected_causes, expected_counters, frame_table_bytes, frame_windows,
                   header_fields, line_delays, line_offsets, longest_check, make_record, make_wide_record,
                   multiline_bank, multiline_frame, reset_bank, source_root, transmit_paths, transmit_terms,
                   line_cosine,
                   wide_sector_record)
from model.fixed import group_schedule
from model.iq import demodulate, lowpass
from model.records import (aperture_extent, delay_rules, group_spread_samples, line_aims, rule_v16, rule_v18, rule_v19,
                           rule_v20, source_square, validate_wide)

RNG_SEED = 20261221
LINE_MODES = {8: 1, 16: 2}


def wide_bank(lines=8, build=BF64, window=2048, pitch=256, **fields):
    bank = reset_bank(build)
    bank.window_len = window
    bank.pitch = pitch
    bank.line_mode = LINE_MODES[lines]
    for name, value in fields.items():
        setattr(bank, name, value)
    return bank


# ============================================================================
# Records and registers
# ============================================================================


@pytest.mark.parametrize("lines", [8, 16])
def test_wide_record_layout(lines):
    sines = [-1200 + 37 * line for line in range(lines)]
    record = make_wide_record(lines=lines, tx_index=0x2AB, sine_tx=-1000, sines=sines, fnumber=24, shape=2,
                              source=(-12.5, -640.25), group_size=5, position=3,
                              zone_bound=(256, 1024, 4096), spacing=(3, 5, 6, 7))
    data = record.to_bytes()
    assert len(data) == 128
    assert struct.unpack_from("<HBBh", data, 0) == (0x2AB, 2 << 1 | 1 << 3 | 1 << 4, 24, -1000)
    assert (data[6], data[7]) == (5, 3)
    assert struct.unpack_from("<ii", data, 8) == (-400, -20488)
    assert struct.unpack_from("<3H4B", data, 24) == (256, 1024, 4096, 3, 5, 6, 7)
    assert list(struct.unpack_from(f"<{lines}h", data, 64)) == sines
    assert list(struct.unpack_from(f"<{lines}h", data, 96)) == list(record.cosine)
    assert not any(data[16:24]) and not any(data[34:64])

    # Reserved bytes and the lines beyond L are ignored
    raw = bytearray(data)
    raw[16:24] = bytes([0x5A]) * 8
    raw[34:64] = bytes([0xC3]) * 30
    if lines == 8:
        raw[80:96] = bytes([0x77]) * 16
        raw[112:128] = bytes([0x11]) * 16
    bank = wide_bank(lines)
    decoded = decode_record(bytes(raw), bank)
    assert isinstance(decoded, WideRecord) and decoded == record
    assert (decoded.contributions, decoded.member) == (5, 3)
    assert frame_table_bytes([record, record])[128:] == data

    # A focused record without compounding counts one contribution at position 0
    plain = make_wide_record(lines=lines)
    assert plain.mode == 0 and (plain.contributions, plain.member) == (1, 0)
    assert struct.unpack_from("<ii", plain.to_bytes(), 8) == (0, 0)


def test_line_mode_and_upper_gain_registers():
    rng = np.random.default_rng(RNG_SEED)
    bank = reset_bank(BF64)
    assert bank.line_mode == 0 and bank.lines == 4 and not bank.wide
    assert bank.gains(16).shape == (16, 65) and np.all(bank.gains(16) == 16384)
    bank.line_mode = 2
    bank.gain = rng.integers(0, 1 << 16, (4, 65))
    bank.upper_gain = rng.integers(0, 1 << 16, (12, 65))
    writes = dict(bank_register_writes(bank))
    assert writes[0x1020] == 2
    for line, point in ((4, 0), (9, 33), (15, 64)):
        assert writes[0x2000 + 4 * (65 * (line - 4) + point)] == bank.upper_gain[line - 4, point]
    assert max(writes) == 0x2000 + 4 * (12 * 65 - 1)
    again = bank_from_registers(BF64, writes)
    assert again.lines == 16 and again.wide
    assert np.array_equal(again.gains(16), np.concatenate([bank.gain, bank.upper_gain]))
    assert not apply_bank_write(again, 0x2000 + 4 * 12 * 65, 1)
    for code, count in ((0, 4), (1, 8), (2, 16), (3, None)):
        apply_bank_write(again, 0x1020, code | 0xFC)
        assert again.lines == count and again.copy().line_mode == code


# ============================================================================
# Transmit term and delays
# ============================================================================


def scalar_wide_delay(record, bank, channel, n):
    """D_l(n) of every line, transmit term included, in Python integers."""
    position = (2 * channel - bank.channels + 1) * bank.pitch

    def y(m, sine):
        return (m * m << 19) + (position * position << 9) - m * position * sine

    def root(m, sine):
        return (math.isqrt(y(m, sine) // 8) + 1) // 2

    def term(m, line):
        if not record.diverging:
            return 0
        xv, zv, sine = record.source_x, record.source_z, record.sine[line]
        cosine = (math.isqrt(((1 << 30) - sine * sine) * 65536) + 1) // 2
        radicand = (m * m << 19) + ((xv * xv + zv * zv) << 9) - m * xv * sine - (m * zv * cosine) // 128
        origin = (math.isqrt((xv * xv + zv * zv) * 64) + 1) // 2
        return (math.isqrt(radicand // 8) + 1) // 2 - origin - 128 * m

    starts = [0] + list(record.zone_bound)
    zone = max(j for j in range(4) if starts[j] <= n)
    h = 1 << record.spacing[zone]
    knot = starts[zone] + (n - starts[zone]) // h * h
    q = (math.isqrt(y(n, record.sine_tx) // 128) + 1) // 2
    result = []
    for line, sine in enumerate(record.sine):
        low = root(knot, sine) - root(knot, record.sine_tx) + term(knot, line)
        high = root(knot + h, sine) - root(knot + h, record.sine_tx) + term(knot + h, line)
        offset = low + (((high - low) * (n - knot) + h // 2) >> record.spacing[zone])
        result.append(32 * n + q + ((offset + 2) >> 2))
    return result


@pytest.mark.parametrize("lines,source", [(8, None), (8, (150.0, -900.0)), (16, (-40.0, -350.0)), (16, None)])
def test_wide_delays_against_scalar_definition(lines, source):
    bank = wide_bank(lines, window=4096)
    record = wide_sector_record(2 if lines == 16 else 9, lines, source=source,
                                zone_bound=(128, 1024, 2048), spacing=(3, 4, 6, 7))
    delays = line_delays(record, bank.positions(), np.arange(4096))
    assert delays.shape == (64, lines, 4096)
    rng = np.random.default_rng(RNG_SEED)
    for channel, n in zip(rng.integers(0, 64, 200), rng.integers(0, 4096, 200)):
        assert list(delays[channel, :, n]) == scalar_wide_delay(record, bank, int(channel), int(n))


def test_focused_wide_record_has_no_transmit_term():
    record = wide_sector_record(4, 8, zone_bound=(128, 512, 2048))
    assert not transmit_terms(record, np.arange(0, 4096, 8)).any()
    equal = make_wide_record(lines=8, sine_tx=5000, source=(0.0, -500.0))
    terms = transmit_terms(equal, np.arange(0, 4096, 8))
    assert terms[:, 0].tolist() == [0] * 8 and terms.any()


@pytest.mark.parametrize("source", [(0.0, -300.0), (250.0, -800.0), (-600.0, -2000.0), (0.0, -16000.0)])
def test_transmit_term_against_exact_geometry(source):
    """T_l(n_k) / 256 against (t_l - n) / 2 of the exact path, every line and knot.

    Two roots round by 1/512 sample each, and the cosine of 22 fraction bits
    adds at most 1/16 of 1/64 sample, the shares of the delay budget.
    """
    record = wide_sector_record(3, 16, source=source)
    knots = np.arange(0, 16385, 8)
    terms = transmit_terms(record, knots)
    exact = (transmit_paths(record, knots) - knots[None, :]) / 2
    error = np.abs(terms / 256 - exact)
    print(f"source {source}: transmit term within {error.max() * 64:.3f} / 64 sample")
    assert error.max() <= (0.25 + 0.0625) / 64
    assert terms[:, 0].tolist() == [0] * 16 and terms.max() <= 1
    assert np.all(np.diff(terms + 128 * knots[None, :], axis=1) >= -1)

    # The origin root is round(128 |V|) and the same for every line
    xv, zv = record.source_x, record.source_z
    assert source_root(0, xv, zv, 0) == math.floor(128 * math.hypot(xv, zv) / 32 + 0.5)
    for sine in range(-23170, 23171, 97):
        assert line_cosine(sine) == math.floor(2 ** 22 * math.sqrt(1 - (sine / 32768) ** 2) + 0.5)


# ============================================================================
# Error to signal
# ============================================================================


def wide_point_case(lines, diverging, window=2048):
    """Point scatterers around the axis of an accepted record at the V17 F-number."""
    bank = wide_bank(lines, window=window)
    group = 5 if lines == 8 else 3
    record = multiline_frame(lines, 1, first_group=group, diverging=diverging,
                             line_pitch=0.5 if lines == 16 and diverging else 1.0)[0]
    assert validate_wide(record, bank, 0) == []
    source = (record.source_x / 32, record.source_z / 32) if diverging else None
    sine = record.sine_tx / 32768
    scatterers = [Scatterer(r, sine + ds) for r, ds in ((600, 0.0), (1100, 0.01), (1700, -0.01))]
    elements = element_rf(scatterers, bank, peak=6000, source=source)
    x = corrected_samples(afe_lanes(elements, bank), bank)
    return bank, record, x


@pytest.mark.parametrize("lines", [8, 16])
@pytest.mark.parametrize("diverging", [False, True], ids=["focused", "diverging"])
def test_wide_error_to_signal(lines, diverging):
    bank, record, x = wide_point_case(lines, diverging)
    fixed = beamform(x, record, bank, BF64)
    assert fixed.lines.shape == (lines, 2048) and not fixed.window_fault
    tokens = fixed.group_sums
    assert tokens.shape == (2048, lines // 4, 4) and tokens[100, 1, 2] == fixed.lines[6, 100]
    assert np.array_equal(fixed.group_partials.sum(axis=0), tokens)
    assert np.abs(fixed.group_partials).max() < 1 << 21 and np.abs(tokens).max() < 1 << 26
    assert fixed.issued == lines * int(np.count_nonzero(fixed.weights))
    figure = error_to_signal_db(fixed.lines, double_lines(x, record, bank))
    kind = "diverging" if diverging else "focused"
    print(f"error to signal, {lines} lines, {kind}, F {record.fnumber / 16:.2f}: {figure:.1f} dB")
    assert figure <= -45.0
    errors = delay_errors(fixed.delays, record, bank, fixed.weights)
    print(f"worst delay error {np.nanmax(np.abs(errors)) * 64:.3f} / 64 sample")
    assert np.nanmax(np.abs(errors)) <= 1 / 32


# ============================================================================
# Compounding
# ============================================================================


def saturate24(value):
    return np.clip(value, -(1 << 23), (1 << 23) - 1)


def products(window):
    """p_l = (V g + 8192) >>> 14 of every line, unsaturated, with the gain tables of its bank."""
    lines = window.lines
    n = np.arange(lines.shape[1])
    tables = np.concatenate([window.bank.gain, window.bank.upper_gain])[: lines.shape[0]]
    index, fraction = n >> 8, n & 255
    gains = tables[:, index] + (((tables[:, index + 1] - tables[:, index]) * fraction + 128) >> 8)
    return (lines * gains + 8192) >> 14


def compounded(windows):
    """sat_24 of the first member's product, then sat_24(S + p) for every later member."""
    total = saturate24(products(windows[0]))
    for window in windows[1:]:
        total = saturate24(total + products(window))
    return total


def compound_bank(lines=8, window=256, **fields):
    rng = np.random.default_rng(RNG_SEED + lines)
    bank = multiline_bank(BF64, lines, window, tx_per_frame=64, **fields)
    bank.gain = rng.integers(12000, 24000, (4, 65))
    bank.upper_gain = rng.integers(12000, 24000, (12, 65))
    return bank


def frame(lines, groups, **options):
    """multiline_frame with the lines of a 16-line diverging group at half the sector's pitch,
    the widest spacing for which V17 admits every group."""
    if lines == 16 and options.get("diverging", True):
        options.setdefault("line_pitch", 0.5)
    return multiline_frame(lines, groups, **options)


def samples_for(seed, bank):
    return np.random.default_rng(seed).integers(-6000, 6000, (bank.channels, bank.window + 272))


def run_frame(block, records, seed, fetches=None, frame_start=True):
    bank = block.active if block.pending is None else block.pending
    sets = [samples_for(seed + index, bank) for index in range(len(records))]
    return frame_windows(block, records, sets, frame_start_first=frame_start, fetches=fetches)


@pytest.mark.parametrize("lines", [8, 16])
@pytest.mark.parametrize("size", [1, 2, 3, 8])
def test_complete_group(lines, size):
    bank = compound_bank(lines)
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    records = frame(lines, 1, group_size=size, first_group=1)
    assert all(validate_wide(record, bank, record.tx_index) == [] for record in records)
    windows = run_frame(block, records, 100 * size)
    assert all(not window.records for window in windows[:-1])
    final = windows[-1].records
    total = compounded(windows)
    assert [r.line for r in final] == list(range(lines))
    assert [r.direction for r in final] == [lines * 0 + line for line in range(lines)]
    assert np.array_equal(np.stack([r.values for r in final]), total)
    for r in final:
        fields = header_fields(r)
        assert (fields["contrib"], fields["lines"], fields["mode"]) == (size, lines, 1 << 2 | 1 << 3)
        assert r.status == 0 and r.tx_index == size - 1 and r.lane == (r.line & 1, r.line >> 1)
    assert block.group is None and block.counters["lost_comp"] == 0
    assert block.counters["issued"] == sum(w.issued for w in windows)

    # Store words: written by every member but the last, read by every member but the first
    words = lines * 256 // 8
    expected = [{"reads": words * (k > 0), "writes": words * (k < size - 1)} for k in range(size)]
    assert [w.store for w in windows] == (expected if size > 1 else [{"reads": 0, "writes": 0}])


def test_skipped_member_leaves_the_group_incomplete():
    bank = compound_bank(8)
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    records = frame(8, 1, group_size=4)
    windows = run_frame(block, records, 300, fetches=["ok", "late", "ok", "ok"])
    final = windows[-1].records
    expected = compounded([windows[0], windows[2], windows[3]])
    assert np.array_equal(np.stack([r.values for r in final]), expected)
    assert all(r.contrib == 3 and r.status == INCOMPLETE for r in final)
    assert block.counters["rec_late"] == 1 and block.counters["lost_comp"] == 0


def test_stale_group_flushed_by_the_next_group():
    bank = compound_bank(16)
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    first = frame(16, 1, group_size=3)[:2]
    windows = run_frame(block, first, 400)
    assert not windows[0].records and not windows[1].records
    stale = compounded(windows)

    # The next group's first member stores its own lines and flushes the stale partials
    following = frame(16, 2, group_size=3)[3:]
    later = run_frame(block, following, 500, frame_start=False)
    flushed = later[0].records
    assert [r.line for r in flushed] == list(range(16))
    assert np.array_equal(np.stack([r.values for r in flushed]), stale)
    assert all(r.status == INCOMPLETE and r.contrib == 2 and r.tx_index == 1 for r in flushed)
    assert all(header_fields(r)["mode"] == 1 << 2 | 1 << 3 and header_fields(r)["lines"] == 16 for r in flushed)
    assert [r.direction for r in flushed] == list(range(16))
    assert not later[1].records and len(later[2].records) == 16
    assert later[0].store == {"reads": 512, "writes": 512}
    assert all(r.contrib == 3 and r.status == 0 and r.direction == 16 * 3 + r.line for r in later[2].records)
    assert block.counters["lost_comp"] == 0
    assert [r.slot for w in windows + later for r in w.records] == list(range(32))


@pytest.mark.parametrize("case", ["single", "length", "four_line", "lines"])
def test_stale_group_discarded(case):
    bank = compound_bank(8)
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    run_frame(block, frame(8, 1, group_size=3)[:2], 600)
    assert block.group is not None
    if case == "single":
        # A window whose lines go out finds the stale group
        next_records = frame(8, 2, group_size=1)[1:]
        later = run_frame(block, next_records, 700, frame_start=False)
        assert len(later[0].records) == 8 and all(r.contrib == 1 for r in later[0].records)
        assert later[0].store == {"reads": 0, "writes": 0}
    else:
        other = bank.copy()
        if case == "length":
            other.window_len = 512
            next_records = frame(8, 1, group_size=3)[:1]
        elif case == "lines":
            other.line_mode = 2
            next_records = frame(16, 1, group_size=3)[:1]
        else:
            other.line_mode = 0
            next_records = [make_record(tx_index=0, overlap=True)]
        block.commit(other)
        later = run_frame(block, next_records, 800)
        assert [r.line for r in later[0].records] == ([0, 1] if case == "four_line" else [])
    assert block.counters["lost_comp"] == 8
    assert (block.group is not None) == (case in ("length", "lines"))
    assert expected_causes(block) == {"STICKY_ERR[2]": True, "COMPOUND_LOSS": True}


@pytest.mark.parametrize("case", ["forms", "late", "line_mode_3"])
def test_four_line_stored_lines_in_a_wide_window(case):
    """A wide window that forms its lines loses the stored overlap lines. A skipped one,
    LINE_MODE 3 included, writes them as a four-line window does."""
    bank = compound_bank(8)
    four = bank.copy()
    four.line_mode = 0
    block = BlockModel(BF64, four, Ring(slots=64, slot_shift=12))
    block.transmit(0, frame_start=True, record=make_record(tx_index=0, overlap=True), samples=samples_for(900, four))
    assert block.stored is not None
    if case == "line_mode_3":
        bank.line_mode = 3
    block.commit(bank)
    wide = run_frame(block, frame(8, 1, diverging=False), 901, fetches=["late" if case == "late" else "ok"])
    if case == "forms":
        assert len(wide[0].records) == 8 and block.counters["lost_comp"] == 2
    else:
        assert [(r.tx_index, r.line, r.status) for r in wide[0].records] == [(0, 2, NO_PARTNER), (0, 3, NO_PARTNER)]
        assert block.counters["lost_comp"] == 0
    assert block.stored is None


def test_groups_back_to_back_then_single():
    """Three complete groups of N_c = 3, then one of N_c = 1: no line is lost."""
    bank = compound_bank(8)
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    records = frame(8, 3, group_size=3)
    single = frame(8, 4, group_size=1)[3:]
    single[0].tx_index = 9
    windows = run_frame(block, records + single, 1000)
    produced = [r for window in windows for r in window.records]
    assert [len(window.records) for window in windows] == [0, 0, 8, 0, 0, 8, 0, 0, 8, 8]
    assert all(r.contrib == 3 for r in produced[:24]) and all(r.contrib == 1 for r in produced[24:])
    assert [r.direction for r in produced] == list(range(8)) + list(range(24, 32)) + list(range(48, 56)) + \
        list(range(72, 80))
    assert not any(r.status & INCOMPLETE for r in produced)
    assert block.counters["lost_comp"] == 0 and block.counters["records"] == 32


# ============================================================================
# Group windows
# ============================================================================


def steady_channels(lines, relative, first, window=None, spread=0, apart=0):
    """Delays of eight channels whose lines advance one sample per sample at ``relative``
    from the output sample, with weights from ``first`` and the fill flag eight samples
    earlier. ``spread`` adds that many samples to the last line of every group, and
    group g lies ``g * apart`` samples below group 0."""
    window = first + 96 if window is None else window
    n = np.arange(window)
    delays = np.empty((8, lines, window), dtype=np.int64)
    for line in range(lines):
        offset = relative - (line // 4) * apart + (spread if line % 4 == 3 else 0)
        delays[:, line, :] = np.maximum(n + offset, 0) << 6
    weight = np.zeros((8, window), dtype=np.int64)
    weight[:, first:] = 1000
    fill = np.zeros((8, window), dtype=bool)
    fill[:, max(first - 8, 0):] = True
    return delays, weight, fill


def words_needed(delays, start, groups, shared=True):
    """Words the group windows use, from their first bases to the top word of their last.
    Windows that coincide share every read, so a channel counts each word once. Windows
    apart read their own words."""
    total = 0
    for channel in range(delays.shape[0]):
        words = set() if shared else []
        for group in range(groups):
            low = (delays[channel, 4 * group:4 * group + 4, start:] >> 6).min(axis=0)
            bases = (low - 1 + channel) >> 3
            needed = range(max(int(bases[0]), 0), int(bases[-1]) + 3)
            words.update(needed) if shared else words.extend(needed)
        total += len(words)
    return total


@pytest.mark.parametrize("lines", [8, 16])
def test_positive_relative_delay_bound(lines):
    """The top word of an advance is read in time in every phase of the turns exactly
    when i_min - n <= 249 - G. Groups lie apart so that no read is shared."""
    groups = lines // 4
    delays, weight, fill = steady_channels(lines, 249 - groups, 600, apart=40)
    assert not group_schedule(delays, weight, fill=fill)[0]
    delays, weight, fill = steady_channels(lines, 250 - groups, 600, apart=40)
    fault, faults, _ = group_schedule(delays, weight, fill=fill)
    assert fault and faults < 8 * 96


@pytest.mark.parametrize("lines", [8, 16])
def test_group_window_reads(lines):
    """Every word a group window needs is read once, and once only where the windows of a
    channel share it."""
    groups = lines // 4
    delays, weight, fill = steady_channels(lines, 40, 800, window=1200)
    # The next word above the last window may or may not be read by the window's end
    fault, _, counts = group_schedule(delays, weight, fill=fill)
    shared = words_needed(delays, 792, groups)
    assert not fault and shared <= counts["fill_reads"] + counts["advance_reads"] <= shared + 8

    delays, weight, fill = steady_channels(lines, 40, 800, window=1200, apart=100)
    fault, _, counts = group_schedule(delays, weight, fill=fill)
    apart = words_needed(delays, 792, groups, shared=False)
    assert not fault and apart <= counts["fill_reads"] + counts["advance_reads"] <= apart + 8 * groups
    assert apart > shared


@pytest.mark.parametrize("lines", [8, 16])
def test_group_spread_fault(lines):
    """A group whose lines lie 13 samples apart fits its window, 14 apart faults."""
    for spread, faulted in ((13, False), (14, True)):
        delays, weight, fill = steady_channels(lines, 20, 500, spread=spread)
        assert group_schedule(delays, weight, fill=fill)[0] == faulted


def test_group_windows_filled_at_depth_zero():
    """A channel weighted from sample 1 tracks from sample 0, where every group refills
    at one base and shares the first turn's words."""
    delays, weight, fill = steady_channels(16, 0, 1, window=64)
    fill[:] = True
    fault, _, counts = group_schedule(delays, weight, fill=fill)
    used = words_needed(delays, 0, 4)
    assert not fault and used <= counts["fill_reads"] + counts["advance_reads"] <= used + 8


# ============================================================================
# Validation of 8- and 16-line records
# ============================================================================

DIVERGING_ZONES = {"zone_bound": (4096, 8192, 16384), "spacing": (3, 4, 5, 5)}


def plain(lines=8, **fields):
    """Record on the array axis that passes every rule: lines straight down, and a source
    2,048 u behind the origin when diverging."""
    options = dict(DIVERGING_ZONES) if fields.get("source") else {}
    options.update(fields)
    return make_wide_record(lines=lines, **options)


def largest(holds, low, high):
    """Largest integer in low to high for which holds() is true, given holds(low)."""
    assert holds(low)
    if holds(high):
        return high
    while high - low > 1:
        middle = (low + high) // 2
        low, high = (middle, high) if holds(middle) else (low, middle)
    return low


def test_plain_records_pass():
    for lines in (8, 16):
        bank = wide_bank(lines)
        assert validate_wide(plain(lines), bank, 0) == []
        assert validate_wide(plain(lines, source=(0.0, -2048.0)), bank, 0) == []
        assert validate_wide(plain(lines, group_size=8, position=7), bank, 0) == []


def test_v11_line_mode_base_and_build():
    bank = wide_bank(16)
    assert validate_wide(plain(16), bank, 0) == []
    assert validate_wide(plain(16), bank, 0, max_lines=8) == ["V11"]
    assert validate_wide(plain(8), wide_bank(8), 0, max_lines=8) == []
    bank.frame_table = 0x1000_0040
    assert validate_wide(plain(16), bank, 0) == ["V11"]
    bank.frame_table = 0x1000_0080
    assert validate_wide(plain(16), bank, 0) == []
    bank.line_mode = 3
    assert validate_wide(None, bank, 0) == ["V11"]


def test_v11_bank_is_rejected_without_a_read():
    bank = wide_bank(8)
    bank.line_mode = 3
    block = BlockModel(BF64, bank, Ring(slots=16, slot_shift=12))
    window = block.transmit(0, frame_start=True, record=None, fetch="late")
    assert window.skip == "reject" and window.failed_rules == ["V11"]
    assert block.counters["rec_reject"] == 1 and block.counters["rec_late"] == 0


def test_v12_overlap():
    bank = wide_bank(8)
    record = plain()
    record.overlap = True
    assert validate_wide(record, bank, 0) == ["V12"]


def test_v13_iq_at_full_rate():
    for lines, decimation, fails in ((16, 0, True), (16, 1, False), (8, 0, False)):
        bank = wide_bank(lines, iq_enable=True, decimation=decimation)
        assert validate_wide(plain(lines), bank, 0) == (["V13"] if fails else [])
    assert validate_wide(plain(16), wide_bank(16, decimation=0), 0) == []


def test_v14_group_size_and_position():
    bank = wide_bank(8)
    for size, position, holds in ((1, 0, True), (8, 7, True), (0, 0, False), (9, 0, False), (8, 8, False),
                                  (3, 3, False), (0x13, 0, False), (3, 0x12, False)):
        record = plain(group_size=size, position=position)
        assert validate_wide(record, bank, 0) == ([] if holds else ["V14"]), (size, position)
        assert WideRecord.from_bytes(record.to_bytes(), 8).group_size == size

    # Without compounding bytes 6 and 7 are ignored
    record = plain()
    record.group_size, record.position = 0xFF, 0xFF
    assert validate_wide(record, bank, 0) == [] and (record.contributions, record.member) == (1, 0)


def test_v15_store_capacity():
    for lines, window in ((16, 8192), (8, 16384)):
        assert validate_wide(plain(lines, group_size=2), wide_bank(lines, window=window), 0) == []
    assert validate_wide(plain(16, group_size=2), wide_bank(16, window=8200), 0) == ["V15"]
    assert validate_wide(plain(16), wide_bank(16, window=8200), 0) == []


def test_v16_source_behind_and_lines_away_from_it():
    live = wide_bank(8)
    dead = wide_bank(8)
    dead.dead[:] = True
    record = plain(source=(0.0, -2048.0))
    record.source_z = -1
    record.source_x = 1 << 16
    assert validate_wide(record, dead, 0) == []
    record.source_z = 0
    assert validate_wide(record, dead, 0) == ["V16"]

    # sigma Xv + gamma Zv at 0 and one beyond
    record = plain(sine_tx=32, sines=[32] * 8, source=(0.0, -2048.0))
    record.cosine = (32767,) * 8
    record.source_x, record.source_z = 131068, -128
    assert validate_wide(record, dead, 0) == []
    record.source_x = 131069
    assert validate_wide(record, dead, 0) == ["V16"]

    # A direction no longer than one
    record = plain(sines=[1000] * 8, sine_tx=1000, source=(0.0, -2048.0))
    assert record.cosine[0] ** 2 + 1000 ** 2 <= 1 << 30 < (record.cosine[0] + 1) ** 2 + 1000 ** 2
    assert validate_wide(record, live, 0) == []
    record.cosine = (record.cosine[0] + 1,) + record.cosine[1:]
    assert validate_wide(record, live, 0) == ["V16"]
    record.diverging = False
    assert validate_wide(record, live, 0) == []


@pytest.mark.parametrize("diverging", [False, True])
def test_v17_line_directions(diverging):
    bank = wide_bank(8)
    scale, factor = (625, 768) if diverging else (125, 512)
    limit = factor * 16 * 16 // scale
    source = {"source": (0.0, -2048.0)} if diverging else {}
    for deviation, holds in ((limit, True), (limit + 1, False)):
        record = plain(sine_tx=0, sines=[0] * 7 + [deviation], fnumber=16, **source)
        assert validate_wide(record, bank, 0) == ([] if holds else ["V17"])
    record = plain(sine_tx=23170, sines=[23170] * 8, fnumber=16)
    assert "V17" not in validate_wide(record, bank, 0)
    record = plain(sine_tx=23170, sines=[23170] * 7 + [23171], fnumber=16)
    assert "V17" in validate_wide(record, bank, 0)


def test_v18_source_distance_and_zones():
    live = wide_bank(8)
    dead = wide_bank(8)
    dead.dead[:] = True
    record = plain(source=(0.0, -2048.0))
    assert source_square(record) == 1 << 32 and validate_wide(record, live, 0) == []
    record.source_x, record.source_z = 0, -65535
    assert source_square(record) < 1 << 32 and validate_wide(record, live, 0) == ["V18"]

    # The far limit below 2^38, with no channel in the aperture so that V19 does not apply
    record.source_x, record.source_z = 0, -((1 << 19) - 1)
    assert validate_wide(record, dead, 0) == []
    record.source_z -= 1
    assert source_square(record) == 1 << 38 and validate_wide(record, dead, 0) == ["V18"]

    # A zone of spacing 16 from depth 4,096, or nearer with the source 8,192 u away
    longer = wide_bank(8, window=4096)
    near = plain(source=(0.0, -2048.0), zone_bound=(2048, 8192, 16384), spacing=(3, 4, 5, 5))
    assert validate_wide(near, longer, 0) == ["V18"]
    near.source_z = -(1 << 18)
    assert rule_v18(near, longer, 0)
    near.source_z = -(1 << 18) + 1
    assert not rule_v18(near, longer, 0)

    # A zone of spacing 32 from 8,192 is not used by a window of 8,192 samples, and an
    # empty zone is never used
    late = plain(source=(0.0, -2048.0), zone_bound=(4096, 8192, 16384), spacing=(3, 4, 5, 5))
    assert validate_wide(late, wide_bank(8, window=8192), 0) == []
    assert validate_wide(late, wide_bank(8, window=8200), 0) == ["V18"]
    empty = plain(source=(0.0, -2048.0), zone_bound=(4096, 4096, 16384), spacing=(3, 5, 4, 5))
    assert validate_wide(empty, wide_bank(8, window=16384), 0) == []
    empty.zone_bound = (4096, 8192, 16384)
    assert validate_wide(empty, wide_bank(8, window=16384), 0) == ["V18"]


def test_v19_positive_bound_of_the_line_mode():
    """The steepest common sine that V19 accepts is lower at 16 lines than at 8, and one
    unit more is rejected."""
    limits = {}
    for lines in (8, 16):
        bank = wide_bank(lines, window=2048, pitch=325)

        def holds(sine, lines=lines, bank=bank):
            return rule_v19(plain(lines, sine_tx=sine, sines=[sine] * lines), bank, 0)

        limits[lines] = largest(holds, 0, 23170)
        assert limits[lines] < 23170
        assert validate_wide(plain(lines, sine_tx=limits[lines], sines=[limits[lines]] * lines), bank, 0) == []
        beyond = plain(lines, sine_tx=limits[lines] + 1, sines=[limits[lines] + 1] * lines)
        assert validate_wide(beyond, bank, 0) == ["V19"]
    assert limits[16] < limits[8]


def test_v19_transmit_term_floor():
    """|V| - a_l + |xi| |s_l| at 496 u, at the limit and one unit of Xv beyond."""
    bank = wide_bank(8, window=2048, pitch=256)
    extent = aperture_extent(plain(), bank)

    def holds(offset):
        record = plain(sine_tx=0, sines=[0] * 8, source=(0.0, -2048.0))
        record.source_x = offset
        return rule_v19(record, bank, 0)

    edge = largest(holds, 0, 1 << 20)
    record = plain(sine_tx=0, sines=[0] * 8, source=(0.0, -2048.0))
    record.source_x = edge
    assert rule_v16(record, bank, 0) and rule_v19(record, bank, 0)
    record.source_x = edge + 1
    assert not rule_v19(record, bank, 0)
    assert extent > 0


@pytest.mark.parametrize("diverging", [False, True])
def test_v20_group_spread_at_13_samples(diverging):
    """Group 3 of a 16-line record at the spread limit and one unit of sine beyond it.

    V17 admits a diverging group at the spread limit only when the aperture is
    narrow and the window long, 8,192 samples at F-number 8 here.
    """
    if diverging:
        bank = wide_bank(16, window=8192, pitch=512)
        options = {"source": (-600.0, -2048.0), "fnumber": 128}
    else:
        bank = wide_bank(16, window=4096, pitch=256)
        options = {"fnumber": 64}

    def build(dsig):
        low = -(dsig // 2)
        sines = [0] * 12 + [low, low + dsig // 3, low + (2 * dsig) // 3, low + dsig]
        return plain(16, sine_tx=0, sines=sines, **options)

    top = largest(lambda d: rule_v20(build(d), bank, 0), 0, 20000)
    at = build(top)
    assert validate_wide(at, bank, 0) == []
    assert 12.9 < group_spread_samples(at, bank, 3) <= 13.0
    assert validate_wide(build(top + 1), bank, 0) == ["V20"]
    aims = line_aims(at)[12:]
    assert (max(aims) > min(aims)) == diverging


def test_group_spread_limit_in_the_group_windows():
    """The focused record at the V20 limit keeps every tap of group 3 in its window, and
    one with a spread of about 14 samples faults."""
    bank = wide_bank(16, window=2048, pitch=256)

    def build(dsig):
        low = -(dsig // 2)
        sines = [0] * 12 + [low, low + dsig // 3, low + (2 * dsig) // 3, low + dsig]
        return plain(16, sine_tx=0, sines=sines, fnumber=64)

    top = largest(lambda d: rule_v20(build(d), bank, 0), 0, 20000)
    samples = np.random.default_rng(RNG_SEED).integers(-4000, 4000, (64, 2048 + 272))
    limit = beamform(samples, build(top), bank, BF64)
    integer = limit.delays[:, 12:, :] >> 6
    spread = np.where(limit.weights != 0, integer.max(axis=1) - integer.min(axis=1), 0)
    assert spread.max() == 13 and not limit.window_fault
    beyond = build(top * 14 // 13 + 40)
    assert 13.9 < group_spread_samples(beyond, bank, 3) < 14.2
    assert beamform(samples, beyond, bank, BF64).window_fault


# ============================================================================
# IQ records and compounding in double precision
# ============================================================================


@pytest.mark.parametrize("lines,decimation", [(8, 0), (16, 1)])
def test_wide_iq_records(lines, decimation):
    bank = compound_bank(lines)
    bank.iq_enable, bank.decimation, bank.phase_inc = True, decimation, 4096
    bank.iq_coeff = np.array(lowpass(decimation, 0.1))
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    window = run_frame(block, frame(lines, 1), 1200)[0]
    out = saturate24(products(window))
    operations = 0
    for r in window.records:
        expected = demodulate(out[r.line], bank.iq_coeff, decimation, 4096)
        assert r.iq and r.samples == 256 >> decimation and r.lane == (r.line & 1, r.line >> 1)
        assert np.array_equal(r.values, expected.i) and np.array_equal(r.values_q, expected.q)
        header = r.header_bytes()
        assert header[10] == 1 | decimation << 1 and header[11] == 1 and header[28] == lines
        operations += expected.ops
    assert block.counters["iq_ops"] == operations == lines * (8 * 256 - 16 * (1 << decimation))


def test_stale_iq_partials_dropped_across_a_swap():
    bank = compound_bank(8)
    bank.iq_enable, bank.decimation, bank.phase_inc = True, 1, 4096
    bank.iq_coeff = np.array(lowpass(1, 0.1))
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    run_frame(block, frame(8, 1, group_size=3)[:2], 1300)
    block.commit(bank.copy())
    windows = run_frame(block, frame(8, 1, group_size=3)[:1], 1400)
    dropped = windows[0].records
    assert [r.line for r in dropped] == list(range(8))
    assert all(r.status == DROPPED | INCOMPLETE and r.samples == 0 and r.contrib == 2 for r in dropped)
    assert block.counters["line_drop"] == 8 and block.counters["lost_comp"] == 0
    assert block.group is not None and block.group.contributions == 1 and block.group.generation == 1


def test_compounding_error_to_signal():
    """Three diverging members, each with its own source, against double-precision lines
    compounded with the exact gains."""
    bank = compound_bank(8, window=2048)
    records = frame(8, 1, group_size=3, first_group=5)
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=15))
    reference = []
    windows = []
    for index, record in enumerate(records):
        assert validate_wide(record, bank, record.tx_index) == []
        source = (record.source_x / 32, record.source_z / 32)
        sine = record.sine_tx / 32768
        scatterers = [Scatterer(r, sine + ds) for r, ds in ((600, 0.0), (1100, 0.01), (1700, -0.01))]
        x = corrected_samples(afe_lanes(element_rf(scatterers, bank, peak=2000, source=source), bank), bank)
        windows.append(block.transmit(record.tx_index, frame_start=index == 0, record=record, samples=x))
        reference.append(double_lines(x, record, bank))
    final = np.stack([r.values for r in windows[-1].records])
    assert np.abs(final).max() < (1 << 23) - 1
    exact = double_compound(reference, [bank.gains(8)] * 3)
    figure = error_to_signal_db(final, exact)
    print(f"error to signal, 8 lines, N_c = 3 diverging: {figure:.1f} dB")
    assert figure <= -45.0


# ============================================================================
# SRAM accesses
# ============================================================================

READ_BOUND = {8: 0.25, 16: 0.5}


@pytest.mark.parametrize("lines", [8, 16])
@pytest.mark.parametrize("diverging", [False, True], ids=["focused", "diverging"])
def test_sram_accesses_by_line_mode(lines, diverging):
    """Buffer accesses of one transmit per channel and input sample: writes as in a
    four-line bank, reads within the bound per output sample of the line mode plus four
    words per group refill."""
    bank = wide_bank(lines, window=2048)
    record = frame(lines, 1, first_group=2 if lines == 16 else 5, diverging=diverging)[0]
    assert validate_wide(record, bank, 0) == []
    result = beamform(np.zeros((64, 2048 + 272), dtype=np.int64), record, bank, BF64)
    sram = result.sram
    output_samples = int(np.count_nonzero(result.weights))
    tracked = int(np.count_nonzero(result.weights.any(axis=1)))
    reads = sram["fill_reads"] + sram["advance_reads"]
    assert sram["fill_reads"] <= 4 * (lines // 4) * tracked
    assert sram["advance_reads"] <= READ_BOUND[lines] * output_samples + 8 * tracked
    kind = "diverging" if diverging else "focused"
    print(f"SRAM accesses, {lines} lines, {kind}, F {record.fnumber / 16:.2f}: "
          f"{sram['per_channel_sample']:.3f} per channel and input sample "
          f"({sram['writes']} writes, {reads} reads)")
    assert sram["per_channel_sample"] == (sram["writes"] + reads) / (64 * (2048 + 272))


def test_check_time_of_wide_records():
    for build, time in ((BF64, 504), (BF128, 536)):
        bank = wide_bank(8, build=build)
        assert check_time(plain(), bank) == time == longest_check(build)
        assert check_time(plain(source=(0.0, -2048.0), fnumber=255), bank) == time
        bank.dead[:] = True
        assert check_time(plain(), bank) == time
        bank.line_mode = 3
        assert check_time(None, bank) is None


@pytest.mark.parametrize("lines", [8, 16])
def test_interpolated_transmit_term_within_budget(lines):
    """On the array centre the receive offset is zero, so the knot value interpolates the
    transmit term alone. Its error against the exact path stays within the budget's
    shares: two knot roots, the rounding of the interpolated value, the interpolation
    of the transmit term and its cosine, 0.5625/64 sample, at the source distance of
    rule D1."""
    bank = wide_bank(lines, window=16384)
    record = frame(lines, 1, first_group=1, distance=2049.0)[0]
    assert validate_wide(record, bank, 0) == [] and source_square(record) >= 1 << 32
    n = np.arange(16384)
    offsets = line_offsets(record, np.array([0]), n)[0]
    exact = (transmit_paths(record, n) - n[None, :]) / 2
    error = np.abs(offsets / 256 - exact)
    print(f"{lines} lines: interpolated transmit term within {error.max() * 64:.3f} / 64 sample")
    assert error.max() <= (0.25 + 0.125 + 0.125 + 0.0625) / 64


# ============================================================================
# Helpers of the top-level tests
# ============================================================================


@pytest.mark.parametrize("lines", [8, 16])
def test_multiline_helpers(lines):
    base = 0x0040_0000
    for build in (BF64, BF128):
        bank = multiline_bank(build, lines, 1024, tx_per_frame=6, frame_table=base)
        records = frame(lines, 2, group_size=3)
        assert [r.tx_index for r in records] == list(range(6))
        assert all(validate_wide(r, bank, r.tx_index) == [] for r in records)
        image = frame_table_bytes(records)
        assert len(image) == 128 * 6
        assert [decode_record(image[128 * t:128 * t + 128], bank) for t in range(6)] == records
        writes = dict(bank_register_writes(bank))
        assert writes[0x1020] == LINE_MODES[lines] and writes[0x1008] == base
    block = BlockModel(BF64, multiline_bank(BF64, lines, 256, tx_per_frame=6), Ring(slots=64, slot_shift=12))
    run_frame(block, records, 1500)
    counters = expected_counters(block)
    assert counters["CNT_RECORDS"] == 2 * lines and counters["CNT_LOST_COMP"] == 0
    assert counters["CNT_TRANSMITS"] == 6 and counters["ISSUED"] == block.counters["issued"] > 0
    assert expected_causes(block) == {"STICKY_ERR[2]": False, "COMPOUND_LOSS": False}


@pytest.mark.parametrize("fetches", [
    ["late", "ok", "ok"],
    ["late", "late", "ok"],
    ["ok", "reject", "ok"],
    ["ok", "ok", "bus_error"],
], ids=["first", "first_two", "middle", "last"])
def test_skipped_members(fetches):
    """The members that run form the group, and the last one that runs sends it only when it
    is the group's last position. A rejected member carries a wrong transmit index."""
    bank = compound_bank(8)
    block = BlockModel(BF64, bank, Ring(slots=64, slot_shift=12))
    records = frame(8, 1, group_size=3)
    trigger = [record.tx_index for record in records]
    if "reject" in fetches:
        records[fetches.index("reject")].tx_index += 1
    sets = [samples_for(1600 + index, bank) for index in range(3)]
    windows = []
    for index, fetch in enumerate(fetches):
        windows.append(block.transmit(trigger[index], frame_start=index == 0, record=records[index],
                                      samples=sets[index] if fetch != "late" else None,
                                      fetch="ok" if fetch == "reject" else fetch))
    ran = [window for window in windows if not window.skipped]
    assert [window.skipped for window in windows] == [fetch != "ok" for fetch in fetches]
    if fetches[-1] == "ok":
        final = windows[-1].records
        assert np.array_equal(np.stack([r.values for r in final]), compounded(ran))
        assert all(r.contrib == len(ran) and r.status == INCOMPLETE for r in final)
        assert block.group is None
    else:
        assert not any(window.records for window in windows)
        assert block.group.contributions == len(ran) and block.group.position == len(ran) - 1
    assert block.counters["lost_comp"] == 0


@pytest.mark.parametrize("lines", [8, 16])
def test_helper_records_meet_the_delay_rules(lines):
    """Every group of the helper's frames passes V1 to V20 and the delay rules D1 to D5."""
    bank = wide_bank(lines, window=4096)
    for diverging in (False, True):
        for group in range(128 // lines):
            for record in frame(lines, 1, group_size=3, first_group=group, diverging=diverging):
                assert validate_wide(record, bank, record.tx_index) == []
                assert delay_rules(record, bank) == []
