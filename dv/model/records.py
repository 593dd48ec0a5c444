# ============================================================================
# records.py  Frame-table records, validation and geometry helpers
# ============================================================================

import math
import struct
from dataclasses import dataclass, field

import numpy as np

from .build import LINES_PER_GROUP, NUM_LINES, SINE_LIMIT_45

RECORD_BYTES      = 64
WIDE_RECORD_BYTES = 128
WIDE_SINES        = 64
WIDE_COSINES      = 96
ZONE_MINIMUM = {3: 0, 4: 128, 5: 512, 6: 2048, 7: 8192, 8: 16384}

# Cardiac sector of the requirements: 128 lines over +-45 degrees, 16 cm deep
SECTOR_LINES       = 128
SECTOR_HALF_ANGLE  = 45.0
SECTOR_DEPTH       = 8312

# ============================================================================
# Record
# ============================================================================


@dataclass
class Record:
    tx_index: int = 0
    overlap: bool = False
    shape: int = 0
    fnumber: int = 16
    sine_tx: int = 0
    sine: tuple = (0, 0, 0, 0)
    cosine: tuple = (32767, 32767, 32767, 32767)
    zone_bound: tuple = (128, 512, 2048)
    spacing: tuple = (3, 4, 5, 6)
    raw: bytes = field(default=None, repr=False, compare=False)

    def to_bytes(self):
        data = bytearray(RECORD_BYTES)
        struct.pack_into("<HBB", data, 0, self.tx_index & 0xFFFF,
                         int(self.overlap) | (self.shape & 3) << 1, self.fnumber & 0xFF)
        struct.pack_into("<h", data, 4, self.sine_tx)
        struct.pack_into("<4h", data, 8, *self.sine)
        struct.pack_into("<4h", data, 16, *self.cosine)
        struct.pack_into("<3H", data, 24, *self.zone_bound)
        struct.pack_into("<4B", data, 30, *self.spacing)
        return bytes(data)

    @classmethod
    def from_bytes(cls, data):
        """Decode 64 bytes. Reserved bytes and mode bits 7:3 are ignored."""
        data = bytes(data)
        if len(data) != RECORD_BYTES:
            raise ValueError("a record is 64 bytes")
        tx_index, mode, fnumber = struct.unpack_from("<HBB", data, 0)
        return cls(
            tx_index=tx_index,
            overlap=bool(mode & 1),
            shape=mode >> 1 & 3,
            fnumber=fnumber,
            sine_tx=struct.unpack_from("<h", data, 4)[0],
            sine=struct.unpack_from("<4h", data, 8),
            cosine=struct.unpack_from("<4h", data, 16),
            zone_bound=struct.unpack_from("<3H", data, 24),
            spacing=struct.unpack_from("<4B", data, 30),
            raw=data,
        )


@dataclass
class WideRecord:
    """Record of an 8- or 16-line bank. ``sine`` and ``cosine`` hold the bank's L lines."""

    tx_index: int = 0
    overlap: bool = False
    shape: int = 0
    diverging: bool = False
    compounding: bool = False
    fnumber: int = 16
    sine_tx: int = 0
    group_size: int = 1
    position: int = 0
    source_x: int = 0
    source_z: int = 0
    zone_bound: tuple = (128, 512, 2048)
    spacing: tuple = (3, 4, 5, 6)
    sine: tuple = (0,) * 8
    cosine: tuple = (32767,) * 8
    mode_byte: int = field(default=None, compare=False)
    raw: bytes = field(default=None, repr=False, compare=False)

    @property
    def lines(self):
        return len(self.sine)

    @property
    def mode(self):
        """Byte 2 as written, or as built from the flags."""
        if self.mode_byte is not None:
            return self.mode_byte
        return (int(self.overlap) | (self.shape & 3) << 1 | int(self.diverging) << 3
                | int(self.compounding) << 4)

    @property
    def contributions(self):
        """N_c of a compounding record, 1 without compounding."""
        return self.group_size & 0xF if self.compounding else 1

    @property
    def member(self):
        """Position k of a compounding record, 0 without compounding."""
        return self.position & 7 if self.compounding else 0

    def to_bytes(self):
        data = bytearray(WIDE_RECORD_BYTES)
        struct.pack_into("<HBB", data, 0, self.tx_index & 0xFFFF, self.mode & 0xFF, self.fnumber & 0xFF)
        struct.pack_into("<hBB", data, 4, self.sine_tx, self.group_size & 0xFF, self.position & 0xFF)
        struct.pack_into("<ii", data, 8, _wrap32(self.source_x), _wrap32(self.source_z))
        struct.pack_into("<3H", data, 24, *self.zone_bound)
        struct.pack_into("<4B", data, 30, *self.spacing)
        struct.pack_into(f"<{self.lines}h", data, WIDE_SINES, *self.sine)
        struct.pack_into(f"<{self.lines}h", data, WIDE_COSINES, *self.cosine)
        return bytes(data)

    @classmethod
    def from_bytes(cls, data, lines):
        """Decode 128 bytes for a bank of ``lines`` lines. Lines beyond it are reserved."""
        data = bytes(data)
        if len(data) != WIDE_RECORD_BYTES:
            raise ValueError("a record of an 8- or 16-line bank is 128 bytes")
        tx_index, mode, fnumber = struct.unpack_from("<HBB", data, 0)
        sine_tx, group_size, position = struct.unpack_from("<hBB", data, 4)
        source_x, source_z = struct.unpack_from("<ii", data, 8)
        return cls(
            tx_index=tx_index,
            overlap=bool(mode & 1),
            shape=mode >> 1 & 3,
            diverging=bool(mode >> 3 & 1),
            compounding=bool(mode >> 4 & 1),
            fnumber=fnumber,
            sine_tx=sine_tx,
            group_size=group_size,
            position=position,
            source_x=source_x,
            source_z=source_z,
            zone_bound=struct.unpack_from("<3H", data, 24),
            spacing=struct.unpack_from("<4B", data, 30),
            sine=struct.unpack_from(f"<{lines}h", data, WIDE_SINES),
            cosine=struct.unpack_from(f"<{lines}h", data, WIDE_COSINES),
            mode_byte=mode,
            raw=data,
        )


def _wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def decode_record(data, bank):
    """Record of the bank's line mode from its frame-table bytes."""
    if bank.wide:
        return WideRecord.from_bytes(data, bank.lines)
    return Record.from_bytes(data)


def sine_value(degrees):
    return min(32767, max(-32768, round(32768 * math.sin(math.radians(degrees)))))


def cosine_for(sine):
    """Cosine with 15 fraction bits whose square completes sine to 1 as closely as the format allows."""
    return min(32767, math.isqrt((1 << 30) - min(sine * sine, 1 << 30)))


def make_record(tx_index=0, sine_tx=0, sines=None, fnumber=16, shape=0, overlap=False,
                zone_bound=(128, 512, 2048), spacing=(3, 4, 5, 6)):
    """Record with cosines derived from the sines. Line sines default to sine_tx."""
    sines = tuple(int(s) for s in (sines if sines is not None else [sine_tx] * NUM_LINES))
    return Record(
        tx_index=tx_index,
        overlap=overlap,
        shape=shape,
        fnumber=fnumber,
        sine_tx=int(sine_tx),
        sine=sines,
        cosine=tuple(cosine_for(s) for s in sines),
        zone_bound=tuple(zone_bound),
        spacing=tuple(spacing),
    )


def make_wide_record(lines=8, tx_index=0, sine_tx=0, sines=None, fnumber=16, shape=0, source=None,
                     group_size=None, position=0, zone_bound=(128, 512, 2048), spacing=(3, 4, 5, 6)):
    """Record of an 8- or 16-line bank with cosines derived from the sines.

    ``source`` is the virtual source (x_v, z_v) in u and makes the transmit
    diverging. ``group_size`` sets compounding with N_c transmits.
    """
    sines = tuple(int(s) for s in (sines if sines is not None else [sine_tx] * lines))
    assert len(sines) == lines
    diverging = source is not None
    source_x, source_z = (round(32 * source[0]), round(32 * source[1])) if diverging else (0, 0)
    return WideRecord(
        tx_index=tx_index,
        shape=shape,
        diverging=diverging,
        compounding=group_size is not None,
        fnumber=fnumber,
        sine_tx=int(sine_tx),
        group_size=group_size if group_size is not None else 0,
        position=position if group_size is not None else 0,
        source_x=source_x,
        source_z=source_z,
        zone_bound=tuple(zone_bound),
        spacing=tuple(spacing),
        sine=sines,
        cosine=tuple(cosine_for(s) for s in sines),
    )


# ============================================================================
# Sector geometry
# ============================================================================


def direction_degrees(position):
    """Angle of sector line position ``position`` (0 to 127, fractions allowed)."""
    return -SECTOR_HALF_ANGLE + 2 * SECTOR_HALF_ANGLE * position / (SECTOR_LINES - 1)


def sector_transmits(overlap=False):
    """Transmits per frame: 32 without overlap, 63 with it."""
    return SECTOR_LINES // NUM_LINES if not overlap else SECTOR_LINES // 2 - 1


def first_direction(transmit, overlap=False):
    return 2 * transmit if overlap else NUM_LINES * transmit


def sector_record(transmit, overlap=False, tx_index=None, fnumber=16, shape=0, **options):
    """Record of sector transmit ``transmit``.

    Its four lines take consecutive sector directions from 4 t (2 t in overlap
    mode), so they are spaced at the line pitch and centred on the transmit
    axis. In overlap mode lines 2 and 3 of transmit t have the sines of lines
    0 and 1 of transmit t + 1, which makes them partners. ``tx_index``
    defaults to ``transmit``.
    """
    first = first_direction(transmit, overlap)
    sines = [sine_value(direction_degrees(first + line)) for line in range(NUM_LINES)]
    sine_tx = sine_value(direction_degrees(first + (NUM_LINES - 1) / 2))
    return make_record(tx_index=transmit if tx_index is None else tx_index, sine_tx=sine_tx,
                       sines=sines, fnumber=fnumber, shape=shape, overlap=overlap, **options)


def transmit_degrees(transmit, overlap=False):
    return direction_degrees(first_direction(transmit, overlap) + (NUM_LINES - 1) / 2)


def nearest_transmit(degrees, overlap=False):
    """Sector transmit whose axis lies nearest ``degrees``."""
    count = sector_transmits(overlap)
    return min(range(count), key=lambda t: abs(transmit_degrees(t, overlap) - degrees))


def sector_frame(count, overlap=False, first=0, **options):
    """Records of ``count`` consecutive sector transmits from ``first``, transmit indices 0 on."""
    return [sector_record(first + t, overlap=overlap, tx_index=t, **options) for t in range(count)]


def wide_sector_record(group, lines, tx_index=None, fnumber=16, shape=0, line_pitch=1.0, **options):
    """Record whose L lines take sector directions L g to L g + L - 1, axis at their centre.

    ``line_pitch`` below 1 draws the lines closer around the same axis, in
    units of the sector's line pitch. ``tx_index`` defaults to ``group``.
    Other options go to make_wide_record.
    """
    centre = lines * group + (lines - 1) / 2
    sines = [sine_value(direction_degrees(centre + (line - (lines - 1) / 2) * line_pitch))
             for line in range(lines)]
    sine_tx = sine_value(direction_degrees(centre))
    return make_wide_record(lines=lines, tx_index=group if tx_index is None else tx_index,
                            sine_tx=sine_tx, sines=sines, fnumber=fnumber, shape=shape, **options)


def frame_table_bytes(records):
    """Frame-table image: record t at offset 64 t, or 128 t for 8- and 16-line records."""
    return b"".join(record.to_bytes() for record in records)


# ============================================================================
# Validation
# ============================================================================


def aperture_qualified(record, bank):
    """Live channels with fnumber |X_g| < 256 (W - 1)."""
    positions = np.abs(bank.positions())
    return (~bank.dead) & (record.fnumber * positions < 256 * (bank.window - 1))


def aperture_exists(record, bank):
    return bool(aperture_qualified(record, bank).any())


def aperture_extent(record, bank):
    """Xm: largest |X_g| over live channels with fnumber |X_g| < 256 (W - 1), 0 if none."""
    positions = np.abs(bank.positions())
    qualified = aperture_qualified(record, bank)
    return int(positions[qualified].max()) if qualified.any() else 0


def delay_range_holds(record, bank):
    """V9, in exact integers."""
    extent = aperture_extent(record, bank)
    if extent == 0:
        return True
    f = record.fnumber
    s5 = max(abs(record.sine_tx), *(abs(s) for s in record.sine))
    first = extent * s5 <= 496 << 20
    second = extent ** 2 * ((f * f << 13) + (1 << 19) + 4 * f * s5) <= (126976 + f * extent) ** 2 << 13
    return first and second


def spread_holds(record, bank, limit_sixteenths=207):
    """V10, in exact integers. The limit is (spread - 1/16) in 1/16 sample, 207 for 13 samples."""
    extent = aperture_extent(record, bank)
    if extent == 0:
        return True
    f = record.fnumber
    s4 = max(abs(s) for s in record.sine)
    dsig = max(record.sine) - min(record.sine)
    k2 = limit_sixteenths ** 2
    if s4 * f <= 1 << 18:
        return (dsig * extent) ** 2 <= k2 * 16 * ((1 << 30) - s4 * s4)
    return (dsig * extent) ** 2 * f * f <= k2 * (1 << 19) * ((f * f << 15) + (1 << 21) - 16 * s4 * f)


def spread_samples(record, bank):
    """The record's four-line spread in samples, as a float."""
    extent = aperture_extent(record, bank)
    if extent == 0:
        return 0.0
    f = record.fnumber
    s4 = max(abs(s) for s in record.sine)
    dsig = max(record.sine) - min(record.sine)
    if s4 * f <= 1 << 18:
        m = 1 - s4 * s4 / 2 ** 30
    else:
        m = 1 + 64 / f ** 2 - 16 * s4 / (32768 * f)
    return dsig / 32768 * (extent / 32) / (2 * math.sqrt(m)) + 1 / 16


def validate(record, bank, trigger_tx):
    """Failed rules in order, as a list of names. An empty list accepts the record."""
    if bank.line_mode:
        return validate_wide(record, bank, trigger_tx)
    failed = []
    if record.tx_index != trigger_tx & 0xFFF:
        failed.append("V1")
    if abs(record.sine_tx) > SINE_LIMIT_45:
        failed.append("V2")
    if record.fnumber < 8:
        failed.append("V3")
    if any(abs(s * s + c * c - (1 << 30)) > 1 << 21 for s, c in zip(record.sine, record.cosine)):
        failed.append("V4")
    spacing_ok = all(3 <= s <= 8 for s in record.spacing)
    if not spacing_ok:
        failed.append("V5")
    bounds = record.zone_bound
    if not 0 <= bounds[0] <= bounds[1] <= bounds[2] <= 16384:
        failed.append("V6")
    if spacing_ok:
        if any(bounds[j] % (1 << max(record.spacing[j], record.spacing[j + 1])) for j in range(3)):
            failed.append("V7")
        starts = (0,) + tuple(bounds)
        if any(starts[j] < ZONE_MINIMUM[record.spacing[j]] for j in range(4)):
            failed.append("V8")
    if not delay_range_holds(record, bank):
        failed.append("V9")
    if not spread_holds(record, bank):
        failed.append("V10")
    if not offset_rule_holds(record):
        failed.append("V21")
    return failed


def offset_rule_holds(record):
    """Rule V21: 25 Dtx <= 256 F^2, Dtx the largest |sine_l - sine_tx| of the four lines."""
    dtx = max(abs(int(s) - int(record.sine_tx)) for s in record.sine[:NUM_LINES])
    return 25 * dtx <= 256 * int(record.fnumber) ** 2


# ============================================================================
# Validation of 8- and 16-line records
# ============================================================================

COMPOUND_SAMPLES = 131072


def validate_wide(record, bank, trigger_tx, max_lines=16):
    """Failed rules of a record of a bank with LINE_MODE 1 to 3, in order.

    A bank that breaks V11 has no record read, so ``record`` may be None then.
    """
    if not rule_v11(record, bank, trigger_tx, max_lines):
        return ["V11"]
    return [rule for rule, holds in WIDE_RULES if not holds(record, bank, trigger_tx)]


# ============================================================================
# Corner-case geometry
# ============================================================================


def _spread_sines(centre, dsig):
    low = centre - dsig // 2
    return (low, low + dsig // 3, low + (2 * dsig) // 3, low + dsig)


def spread_record(bank, centre_sine, fnumber=16, spread=13, tx_index=0, **options):
    """Record around centre_sine with the largest line-sine spread Dsig whose V10 spread
    is at most `spread` samples. spread=13 gives the accepted limit, spread=14 a record
    about one sample beyond it. The transmit sine is centre_sine.
    """
    limit = 16 * spread - 1

    def build(dsig):
        return make_record(tx_index=tx_index, sine_tx=centre_sine,
                           sines=_spread_sines(centre_sine, dsig), fnumber=fnumber, **options)

    low, high = 0, 1
    while high < 65535 and spread_holds(build(high), bank, limit) and max(map(abs, build(high).sine)) < 32767:
        low, high = high, 2 * high
    while high - low > 1:
        middle = (low + high) // 2
        if spread_holds(build(middle), bank, limit) and max(map(abs, build(middle).sine)) <= 32767:
            low = middle
        else:
            high = middle
    return build(low)


def line_limit_record(bank, sine_tx, fnumber=16, side=1, tx_index=0, rules=None, **options):
    """Record with the widest line-sine span that validation accepts.

    With side +1 or -1 line 0 sits on the transmit sine and line 3 furthest
    from it on that side, and with side 0 the lines are centred on it. The
    span stops at the sine range of 16 bits. ``rules`` names the rules that
    may break, so that ("V21",) gives the span of V10 alone. Returns None when
    no span is accepted.
    """
    ignored = set(rules or ())

    def build(span):
        if side:
            sines = [sine_tx + side * (span * k // 3) for k in range(NUM_LINES)]
        else:
            sines = list(_spread_sines(sine_tx, span))
        return make_record(tx_index=tx_index, sine_tx=sine_tx, sines=sines, fnumber=fnumber, **options)

    def accepted(span):
        record = build(span)
        if max(abs(s) for s in record.sine) > 32767:
            return False
        return not set(validate(record, bank, tx_index)) - ignored

    if not accepted(0):
        return None
    low, high = 0, 1
    while accepted(high):
        low, high = high, 2 * high
    while high - low > 1:
        middle = (low + high) // 2
        if accepted(middle):
            low = middle
        else:
            high = middle
    return build(low)


def delay_bound_record(bank, fnumber=8, sign=1, tx_index=0, **options):
    """Record steered as far as V9 accepts, or None when no steering passes.

    With sign=+1 every sine is equal, so the aperture-edge excess comes close to the +248
    sample limit. With sign=-1 the four line sines are equal and the transmit sine stays
    within 45 degrees, so the deep deficit comes close to -248 on a deep window with a
    large F-number. delay_extremes() gives the integer delays reached.
    """
    def build(sine):
        transmit = sine if sign > 0 else min(sine, SINE_LIMIT_45)
        return make_record(tx_index=tx_index, sine_tx=transmit, sines=[sine] * NUM_LINES,
                           fnumber=fnumber, **options)

    top = SINE_LIMIT_45 if sign > 0 else 32767
    if not delay_range_holds(build(0), bank):
        return None
    if delay_range_holds(build(top), bank):
        return build(top)
    low, high = 0, top
    while high - low > 1:
        middle = (low + high) // 2
        if delay_range_holds(build(middle), bank):
            low = middle
        else:
            high = middle
    return build(low)


# ============================================================================
# Rules of 8- and 16-line records
# ============================================================================

MAX_LINES_BUILT   = 16
FRAME_BASE_BIT    = 1 << 6
SOURCE_LIMIT      = 1 << 38
DELAY_FLOOR       = 496 << 20
FOCUSED_SCALE     = 125
FOCUSED_DIRECTION = 512
DIVERGING_SCALE   = 625
DIVERGING_DIRECTION = 768
SOURCE_MINIMUM    = 1 << 32
POSITIVE_BOUND    = {4: 248, 8: 247, 16: 245}
SPREAD_UNITS      = 3312


def line_aims(record):
    """A_l = -(sigma_l Xv + gamma_l Zv) of every line, 0 for a focused record."""
    if not record.diverging:
        return [0] * len(record.sine)
    return [-(s * record.source_x + c * record.source_z) for s, c in zip(record.sine, record.cosine)]


def source_square(record):
    """Q = Xv^2 + Zv^2, 2^10 |V|^2."""
    return record.source_x ** 2 + record.source_z ** 2 if record.diverging else 0


def rule_v11(record, bank, trigger_tx, max_lines=MAX_LINES_BUILT):
    """LINE_MODE 1 or 2, L within MAX_LINES, frame-table base bit 6 clear."""
    return bank.line_mode in (1, 2) and bank.lines <= max_lines and not bank.frame_table & FRAME_BASE_BIT


def rule_v1(record, bank, trigger_tx):
    return record.tx_index == trigger_tx & 0xFFF


def rule_v2(record, bank, trigger_tx):
    return abs(record.sine_tx) <= SINE_LIMIT_45


def rule_v3(record, bank, trigger_tx):
    return record.fnumber >= 8


def rule_v4(record, bank, trigger_tx):
    return all(abs(s * s + c * c - (1 << 30)) <= 1 << 21 for s, c in zip(record.sine, record.cosine))


def rule_v5(record, bank, trigger_tx):
    return all(3 <= s <= 8 for s in record.spacing)


def rule_v6(record, bank, trigger_tx):
    bounds = record.zone_bound
    return 0 <= bounds[0] <= bounds[1] <= bounds[2] <= 16384


def rule_v7(record, bank, trigger_tx):
    if not rule_v5(record, bank, trigger_tx):
        return True
    bounds = record.zone_bound
    return not any(bounds[j] % (1 << max(record.spacing[j], record.spacing[j + 1])) for j in range(3))


def rule_v8(record, bank, trigger_tx):
    if not rule_v5(record, bank, trigger_tx):
        return True
    starts = (0,) + tuple(record.zone_bound)
    return not any(starts[j] < ZONE_MINIMUM[record.spacing[j]] for j in range(4))


def rule_v12(record, bank, trigger_tx):
    return not record.overlap


def rule_v13(record, bank, trigger_tx):
    return not (bank.lines == 16 and bank.iq_enable and (bank.decimation & 3) == 0)


def rule_v14(record, bank, trigger_tx):
    """Bytes 6 and 7 at their full width: N_c in 1 to 8, k below N_c."""
    return not record.compounding or (1 <= record.group_size <= 8 and record.position < record.group_size)


def rule_v15(record, bank, trigger_tx):
    return not record.compounding or len(record.sine) * bank.window <= COMPOUND_SAMPLES


def rule_v16(record, bank, trigger_tx):
    if not record.diverging:
        return True
    return (record.source_z < 0
            and all(aim >= 0 for aim in line_aims(record))
            and all(s * s + c * c <= 1 << 30 for s, c in zip(record.sine, record.cosine)))


def rule_v17(record, bank, trigger_tx):
    deviation = max(abs(s - record.sine_tx) for s in record.sine)
    scale, factor = direction_limit(record.diverging)
    return (all(abs(s) <= SINE_LIMIT_45 for s in record.sine)
            and scale * deviation <= factor * record.fnumber ** 2)


def direction_limit(diverging):
    """Scale and factor of rule V17, scale * Dtx <= factor * F^2."""
    return (DIVERGING_SCALE, DIVERGING_DIRECTION) if diverging else (FOCUSED_SCALE, FOCUSED_DIRECTION)


def used_zones(record, bank):
    """Zones whose spacing sets an interpolation: starting below W and not empty."""
    starts = (0,) + tuple(record.zone_bound)
    return [j for j in range(4) if starts[j] < bank.window and (j == 3 or starts[j] < starts[j + 1])]


def rule_v18(record, bank, trigger_tx):
    """2^32 <= Q < 2^38, and every used zone far enough from the array or from the source."""
    if not record.diverging:
        return True
    q = source_square(record)
    if not SOURCE_MINIMUM <= q < SOURCE_LIMIT:
        return False
    starts = (0,) + tuple(record.zone_bound)
    return all(q >= 1 << (20 + 4 * record.spacing[j]) or starts[j] >= 1 << (4 + 2 * record.spacing[j])
               for j in used_zones(record, bank))


def rule_v19(record, bank, trigger_tx):
    extent = aperture_extent(record, bank)
    if extent == 0:
        return True
    f = record.fnumber
    s5 = max(abs(record.sine_tx), *(abs(s) for s in record.sine))
    e = 512 * POSITIVE_BOUND[len(record.sine)]
    if extent * s5 > DELAY_FLOOR:
        return False
    if extent ** 2 * ((f * f << 13) + (1 << 19) + 4 * f * s5) > (e + f * extent) ** 2 << 13:
        return False
    if record.diverging:
        reach = max(extent * abs(s) - aim for s, aim in zip(record.sine, line_aims(record)))
        rest = DELAY_FLOOR - reach
        return rest >= 0 and source_square(record) << 30 <= rest * rest
    return True


def group_spread_holds(record, bank, group, extent=None):
    """V20 for line group ``group``."""
    extent = aperture_extent(record, bank) if extent is None else extent
    if extent == 0:
        return True
    lines = slice(LINES_PER_GROUP * group, LINES_PER_GROUP * (group + 1))
    sines = record.sine[lines]
    aims = line_aims(record)[lines]
    f = record.fnumber
    s4 = max(abs(s) for s in sines)
    dsig = max(sines) - min(sines)
    units = SPREAD_UNITS - ((max(aims) - min(aims) + 8191) >> 13)
    if units < 0:
        return False
    if s4 * f <= 1 << 18:
        return 16 * (dsig * extent) ** 2 <= units ** 2 * ((1 << 30) - s4 * s4)
    return (dsig * extent) ** 2 * f * f <= units ** 2 * (1 << 11) * ((f * f << 15) + (1 << 21) - 16 * s4 * f)


def group_spread_samples(record, bank, group):
    """Group spread of V20 in samples, as a float."""
    extent = aperture_extent(record, bank)
    if extent == 0:
        return 0.0
    lines = slice(LINES_PER_GROUP * group, LINES_PER_GROUP * (group + 1))
    sines = record.sine[lines]
    aims = line_aims(record)[lines]
    f = record.fnumber
    s4 = max(abs(s) for s in sines)
    dsig = max(sines) - min(sines)
    if s4 * f <= 1 << 18:
        m = 1 - s4 * s4 / 2 ** 30
    else:
        m = 1 + 64 / f ** 2 - 16 * s4 / (32768 * f)
    transmit = -(-(max(aims) - min(aims)) // (1 << 13)) / 256
    return dsig / 32768 * (extent / 32) / (2 * math.sqrt(m)) + transmit + 1 / 16


def rule_v20(record, bank, trigger_tx):
    extent = aperture_extent(record, bank)
    return all(group_spread_holds(record, bank, group, extent) for group in range(len(record.sine) // LINES_PER_GROUP))


WIDE_RULES = (
    ("V1", rule_v1),
    ("V2", rule_v2),
    ("V3", rule_v3),
    ("V4", rule_v4),
    ("V5", rule_v5),
    ("V6", rule_v6),
    ("V7", rule_v7),
    ("V8", rule_v8),
    ("V12", rule_v12),
    ("V13", rule_v13),
    ("V14", rule_v14),
    ("V15", rule_v15),
    ("V16", rule_v16),
    ("V17", rule_v17),
    ("V18", rule_v18),
    ("V19", rule_v19),
    ("V20", rule_v20),
)


# ============================================================================
# Delay rules of 8- and 16-line records
# ============================================================================

# Rules D1 to D5 of the delay error budget, which the record check of V16 to
# V18 is meant to carry. They are kept apart so that a record can be checked
# against both texts.


def delay_rules(record, bank):
    """Failed rules D1 to D5 of a wide record, in order."""
    failed = []
    q = source_square(record)
    deviation = max(abs(s - record.sine_tx) for s in record.sine)
    f = record.fnumber
    if record.diverging and not 1 << 32 <= q < 1 << 38:
        failed.append("D1")
    if record.diverging and (record.source_z >= 0 or min(line_aims(record)) < 0):
        failed.append("D2")
    if any(abs(s) > SINE_LIMIT_45 for s in record.sine):
        failed.append("D3")
    if (625 * deviation > 768 * f * f) if record.diverging else (125 * deviation > 512 * f * f):
        failed.append("D4")
    if record.diverging:
        starts = (0,) + tuple(record.zone_bound)
        if not all(q >= 1 << (20 + 4 * record.spacing[j]) or starts[j] >= 1 << (4 + 2 * record.spacing[j])
                   for j in used_zones(record, bank)):
            failed.append("D5")
    return failed
