# ============================================================================
# block.py  Transaction model of windows, corrector and ring
# ============================================================================

import struct
from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from .build import BEAT_BYTES, HEADER_BYTES, NUM_LINES, READ_LAG
from .config import Ring, reset_bank
from .fixed import beamform, combine, corrected_samples, equalize, format16, gain_products, saturate
from .iq import demodulate, iq16
from .records import Record, decode_record, rule_v11, validate, validate_wide

# ============================================================================
# Line status flags
# ============================================================================

MISSING_SAMPLE = 1 << 0
WINDOW_FAULT   = 1 << 1
DROPPED        = 1 << 2
BUS_ERROR      = 1 << 3
NO_PARTNER     = 1 << 4
COMBINED       = 1 << 5
TAG_ERROR      = 1 << 6
NO_FIT         = 1 << 7
SATURATED      = 1 << 8
INCOMPLETE     = 1 << 9

# ============================================================================
# Line records
# ============================================================================


@dataclass
class LineRecord:
    frame: int
    tx_index: int
    line: int
    overlap: bool
    format16: bool
    direction: int
    angle: int
    status: int
    length: int
    values: np.ndarray = field(repr=False)
    slot: int = None
    iq: bool = False
    decim: int = 0
    values_q: np.ndarray = field(default=None, repr=False)
    ops: int = 0
    saturations: int = 0
    compounding: bool = False
    diverging: bool = False
    contrib: int = 0
    lines: int = 0

    @property
    def lane(self):
        """Back-end lane and lane record number: line mod 2 and line >> 1 in 8- and
        16-line banks, lane 0 in four-line banks."""
        if not self.lines:
            return 0, None
        return self.line & 1, self.line >> 1

    @property
    def outputs(self):
        """Samples of the record, W in RF mode and M = W / D in IQ mode."""
        return self.length >> self.decim if self.iq else self.length

    @property
    def samples(self):
        """Header samples field: W or M, or 0 when the record carries no valid samples."""
        return 0 if self.status & (DROPPED | NO_FIT) else self.outputs

    def data_length(self):
        """Bytes of sample data as written, whole 16-byte beats."""
        size = self.outputs * (2 if self.format16 else 3) * (2 if self.iq else 1)
        return -(-size // BEAT_BYTES) * BEAT_BYTES

    def fits(self, slot_bytes):
        return HEADER_BYTES + self.data_length() <= slot_bytes

    def header_bytes(self):
        mode = (int(self.overlap) | int(self.format16) << 1 | int(self.compounding) << 2
                | int(self.diverging) << 3)
        return struct.pack(
            "<HHBBHhBBIIIIB3x",
            self.frame & 0xFFFF,
            self.tx_index & 0xFFFF,
            self.line,
            mode,
            self.direction & 0xFFFF,
            self.angle,
            (1 | (self.decim & 3) << 1) if self.iq else 0,
            self.contrib & 0xFF,
            self.status,
            self.samples,
            self.length,
            self.slot if self.slot is not None else 0,
            self.lines & 0xFF,
        )

    def sample_words(self):
        """Samples as carried in the record: out, or sat_16((out + 128) >>> 8). IQ records
        interleave I and Q, I first."""
        if self.iq:
            words = np.stack([self.values, self.values_q], axis=-1).reshape(-1)
            return iq16(words) if self.format16 else np.asarray(words, dtype=np.int64)
        return format16(self.values) if self.format16 else np.asarray(self.values, dtype=np.int64)

    def data_bytes(self):
        """Sample data from byte 32 of the slot, zero-padded to whole beats."""
        words = self.sample_words()
        width = 2 if self.format16 else 3
        raw = (words & ((1 << (8 * width)) - 1)).astype("<u4").view(np.uint8).reshape(-1, 4)[:, :width]
        data = raw.tobytes()
        return data + bytes(self.data_length() - len(data))


# ============================================================================
# Window results
# ============================================================================


@dataclass
class StoredLines:
    frame: int
    tx_index: int
    length: int
    format16: bool
    sines: tuple
    values: np.ndarray
    status: int
    iq: bool = False
    decim: int = 0
    phase_inc: int = 0
    generation: int = 0


@dataclass
class Window:
    number: int
    tx_index: int
    frame: int
    bank: object
    generation: int
    record: Record
    failed_rules: list
    skip: str
    status: int
    partner: bool
    result: object
    records: list
    unplaced: list
    store: dict = field(default_factory=lambda: {"reads": 0, "writes": 0})

    @property
    def skipped(self):
        return self.skip is not None

    @property
    def issued(self):
        return 0 if self.result is None else self.result.issued

    @property
    def lines(self):
        """V_l(n) before the corrector, or None for a skipped window."""
        return None if self.result is None else self.result.lines


@dataclass(frozen=True)
class KeptSettings:
    format16: bool
    iq: bool
    decim: int
    phase_inc: int


def kept_settings(bank):
    return KeptSettings(format16=bool(bank.format16), iq=bool(bank.iq_enable), decim=bank.decimation & 3,
                        phase_inc=bank.phase_inc & 0xFFFF)


@dataclass
class CompoundGroup:
    """Partials of one compounding group in the store, with what a later member must match."""

    frame: int
    generation: int
    lines: int
    length: int
    sines: tuple
    settings: KeptSettings
    position: int
    tx_index: int
    diverging: bool
    values: np.ndarray = field(repr=False)
    status: int = 0
    contributions: int = 1

    def continues(self, frame, generation, record, bank, member):
        return (
            record.compounding
            and record.contributions >= 2
            and frame == self.frame
            and generation == self.generation
            and bank.lines == self.lines
            and bank.window == self.length
            and tuple(record.sine) == self.sines
            and kept_settings(bank) == self.settings
            and member > self.position
        )


def order_slots(produced):
    """Records in the order in which they take ring slots."""
    return produced


# ============================================================================
# Block model
# ============================================================================


class BlockModel:
    """Window-level model of the block for a sequence of accepted triggers."""

    def __init__(self, build, bank=None, ring=None):
        self.build = build
        self.active = bank.copy() if bank is not None else reset_bank(build)
        self.pending = None
        self.generation = 0
        self.frame = 0xFFFF
        self.windows = 0
        self.ring = ring if ring is not None else Ring()
        self.stored = None
        self.group = None
        self.previous = None
        self.counters = Counter()

    def commit(self, bank):
        """Shadow bank committed, applied at the next accepted frame start."""
        self.pending = bank.copy()

    def transmit(self, tx_index, frame_start=False, record=None, lanes=None, samples=None,
                 missing=None, fetch="ok"):
        """One accepted trigger and its window.

        frame_start is the flag in force at acceptance (own or held). record is the
        frame-table entry as a Record or 64 bytes. The window's data is given either as
        captured lanes, shape (streams, W + 272, 16), or as corrected samples, shape
        (channels, W + 272). missing marks missing beats per stream and period. fetch is
        "ok", "late" or "bus_error".
        """
        if frame_start:
            self.frame = (self.frame + 1) & 0xFFFF
            if self.pending is not None:
                self.active = self.pending
                self.pending = None
                self.generation += 1
        bank = self.active
        window = bank.window
        number = self.windows
        self.windows += 1
        self.counters["transmits"] += 1

        # Missing beats while recording
        status = 0
        if missing is not None:
            missing = np.asarray(missing, dtype=bool)[:, : window + READ_LAG]
            for stream, count in enumerate(missing.sum(axis=1)):
                self.counters[f"missing{stream}"] += int(count)
            if missing.any():
                status |= MISSING_SAMPLE

        # Record binding
        if isinstance(record, (bytes, bytearray)) and (bank.wide or not bank.line_mode):
            record = decode_record(record, bank)
        if bank.line_mode:
            return self._wide_transmit(number, tx_index, bank, record, lanes, samples, missing, fetch, status)
        failed = []
        skip = None
        if fetch == "late":
            skip = "late"
            self.counters["rec_late"] += 1
        elif fetch == "bus_error":
            skip = "bus_error"
            self.counters["rec_bus_err"] += 1
        else:
            failed = validate(record, bank, tx_index)
            if failed:
                skip = "reject"
                self.counters["rec_reject"] += 1

        produced = []
        if not skip:
            self._discard_group()
        result = None
        partner = False
        overlap = not skip and record.overlap
        last = tx_index == bank.last_tx
        stored = self.stored
        self.stored = None
        if overlap and stored is not None and self.previous is not None:
            partner = (
                self.previous["tx_index"] == tx_index - 1
                and self.previous["frame"] == self.frame
                and tuple(stored.sines) == tuple(record.sine[:2])
            )

        if stored is not None and not partner:
            produced += self._flush_stored(stored, bank)

        if not skip:
            if samples is None:
                samples = corrected_samples(lanes, bank, missing)
            result = beamform(np.asarray(samples, dtype=np.int64), record, bank, self.build)
            self.counters["issued"] += result.issued
            self.counters["win_fault"] += result.fault_samples
            if result.window_fault:
                status |= WINDOW_FAULT
            produced += self._lines(record, bank, tx_index, result.lines, status, stored if partner else None, last)
            if overlap and not last:
                self.stored = StoredLines(
                    frame=self.frame,
                    tx_index=tx_index,
                    length=window,
                    format16=bank.format16,
                    sines=tuple(record.sine[2:]),
                    values=saturate(result.lines[2:], 24),
                    status=status,
                    iq=bool(bank.iq_enable),
                    decim=bank.decimation & 3,
                    phase_inc=bank.phase_inc & 0xFFFF,
                    generation=self.generation,
                )

        placed, unplaced = self._place(produced)
        self.previous = None if skip else {"tx_index": tx_index, "frame": self.frame}
        return Window(
            number=number,
            tx_index=tx_index,
            frame=self.frame,
            bank=bank,
            generation=self.generation,
            record=record,
            failed_rules=failed,
            skip=skip,
            status=status,
            partner=partner,
            result=result,
            records=placed,
            unplaced=unplaced,
        )

    # ========================================================================
    # 8- and 16-line windows
    # ========================================================================

    def _wide_transmit(self, number, tx_index, bank, record, lanes, samples, missing, fetch, status):
        # A bank that breaks V11 reads no record, so its window is rejected whatever the memory does
        failed = []
        skip = None
        if not rule_v11(record, bank, tx_index):
            failed = ["V11"]
        elif fetch == "late":
            skip = "late"
            self.counters["rec_late"] += 1
        elif fetch == "bus_error":
            skip = "bus_error"
            self.counters["rec_bus_err"] += 1
        else:
            failed = validate_wide(record, bank, tx_index)
        if failed:
            skip = "reject"
            self.counters["rec_reject"] += 1

        # Stored overlap lines go out as in a four-line bank when the window is skipped,
        # and are lost to a window whose own lines take the lanes
        produced = []
        if self.stored is not None:
            if skip:
                produced += self._flush_stored(self.stored, bank)
            else:
                self._lose(2)
            self.stored = None

        result = None
        self.store_accesses = {"reads": 0, "writes": 0}
        if not skip:
            if samples is None:
                samples = corrected_samples(lanes, bank, missing)
            result = beamform(np.asarray(samples, dtype=np.int64), record, bank, self.build)
            self.counters["issued"] += result.issued
            self.counters["win_fault"] += result.fault_samples
            if result.window_fault:
                status |= WINDOW_FAULT
            produced += self._compound(record, bank, tx_index, gain_products(result.lines, bank), status)

        placed, unplaced = self._place(order_slots(produced))
        self.previous = None if skip else {"tx_index": tx_index, "frame": self.frame}
        return Window(
            number=number,
            tx_index=tx_index,
            frame=self.frame,
            bank=bank,
            generation=self.generation,
            record=record,
            failed_rules=failed,
            skip=skip,
            status=status,
            partner=False,
            result=result,
            records=placed,
            unplaced=unplaced,
            store=self.store_accesses,
        )

    def _lose(self, lines):
        self.counters["lost_comp"] += lines

    def _discard_group(self):
        if self.group is not None:
            self._lose(self.group.lines)
            self.group = None

    def _compound(self, record, bank, tx_index, products, status):
        """Records of one wide window and the new state of the compounding store.

        ``products`` holds p_l(n) unsaturated. A member that continues adds it to
        the stored partial and saturates the sum once.
        """
        count = bank.lines
        size = record.contributions
        member = record.member
        settings = kept_settings(bank)
        group = self.group
        continued = group is not None and group.continues(self.frame, self.generation, record, bank, member)
        produced = []

        # A stale group is flushed by a window that stores lines of its shape, else lost
        words = count * bank.window // 8
        stores = record.compounding and size > 1 and member < size - 1
        if group is not None and not continued:
            if stores and group.lines == count and group.length == bank.window:
                flushed = self._flush_group(group, bank)
                if not flushed[0].status & DROPPED:
                    self.store_accesses["reads"] += words
                produced += flushed
            else:
                self._lose(group.lines)
            self.group = group = None
        if continued:
            self.store_accesses["reads"] += words
        if stores:
            self.store_accesses["writes"] += words

        if stores:
            if continued:
                group.values = saturate(group.values + products, 24)
                group.position = member
                group.contributions += 1
                group.status |= status
                group.tx_index = tx_index
                group.diverging = record.diverging
            else:
                self.group = CompoundGroup(
                    frame=self.frame, generation=self.generation, lines=count, length=bank.window,
                    sines=tuple(record.sine), settings=settings, position=member, tx_index=tx_index,
                    diverging=record.diverging, values=saturate(products, 24), status=status,
                    contributions=1)
            return produced

        contributions = 1
        values = saturate(products, 24)
        if continued:
            values = saturate(group.values + products, 24)
            contributions = group.contributions + 1
            status |= group.status
            self.group = None
        flags = status | (INCOMPLETE if record.compounding and size >= 2 and contributions < size else 0)
        for line in range(count):
            produced.append(self._wide_line(
                frame=self.frame, tx_index=tx_index, line=line, settings=settings,
                direction=(count * (tx_index - member) + line) & 0xFFFF, angle=record.sine[line], status=flags,
                length=bank.window, values=values[line], compounding=record.compounding,
                diverging=record.diverging, contrib=contributions, lines=count, bank=bank))
        return produced

    def _flush_group(self, group, bank):
        """Stale partials as records of their own, with INCOMPLETE."""
        dropped = group.settings.iq and group.generation != self.generation
        produced = []
        for line in range(group.lines):
            produced.append(self._wide_line(
                frame=group.frame, tx_index=group.tx_index, line=line, settings=group.settings,
                direction=(group.lines * (group.tx_index - group.position) + line) & 0xFFFF,
                angle=group.sines[line],
                status=group.status | INCOMPLETE | (DROPPED if dropped else 0), length=group.length,
                values=group.values[line], compounding=True, diverging=group.diverging,
                contrib=group.contributions, lines=group.lines, bank=bank, demodulate=not dropped))
        return produced

    def _wide_line(self, frame, tx_index, line, settings, direction, angle, status, length, values,
                   compounding, diverging, contrib, lines, bank, demodulate=True):
        produced = LineRecord(
            frame=frame,
            tx_index=tx_index,
            line=line,
            overlap=False,
            format16=settings.format16,
            direction=direction,
            angle=angle,
            status=status,
            length=length,
            values=values,
            iq=settings.iq,
            decim=settings.decim,
            compounding=compounding,
            diverging=diverging,
            contrib=contrib,
            lines=lines,
        )
        if demodulate:
            self._demodulate(produced, settings.phase_inc, bank.iq_coeff)
        return produced

    def _flush_stored(self, stored, bank):
        """Stored overlap lines without their partner, as records of their own.

        An IQ line stored in another bank generation is dropped, because its
        coefficients may be gone, and so is a line of another window length.
        """
        dropped = stored.length != bank.window or (stored.iq and stored.generation != self.generation)
        produced = []
        for line in range(2):
            flush_status = stored.status | NO_PARTNER
            if dropped:
                flush_status |= DROPPED
            flushed = LineRecord(
                frame=stored.frame,
                tx_index=stored.tx_index,
                line=line + 2,
                overlap=True,
                format16=stored.format16,
                direction=2 * stored.tx_index + 2 + line,
                angle=stored.sines[line],
                status=flush_status,
                length=stored.length,
                values=stored.values[line],
                iq=stored.iq,
                decim=stored.decim,
            )
            if not dropped:
                self._demodulate(flushed, stored.phase_inc, bank.iq_coeff)
            produced.append(flushed)
        return produced

    def _demodulate(self, line_record, phase_inc, coefficients):
        """Replace the line samples of an IQ record by its I and Q outputs."""
        if not line_record.iq:
            return
        result = demodulate(line_record.values, coefficients, line_record.decim, phase_inc)
        line_record.values = result.i
        line_record.values_q = result.q
        line_record.ops = result.ops
        line_record.saturations = result.saturations
        if result.saturated:
            line_record.status |= SATURATED
        self.counters["iq_ops"] += result.ops
        self.counters["iq_sat"] += result.saturations

    def _lines(self, record, bank, tx_index, lines, status, partner, last):
        def line_record(line, direction, values, flags):
            produced = LineRecord(
                frame=self.frame,
                tx_index=tx_index,
                line=line,
                overlap=record.overlap,
                format16=bank.format16,
                direction=direction,
                angle=record.sine[line],
                status=flags,
                length=bank.window,
                values=values,
                iq=bool(bank.iq_enable),
                decim=bank.decimation & 3,
            )
            self._demodulate(produced, bank.phase_inc & 0xFFFF, bank.iq_coeff)
            return produced

        if not record.overlap:
            out = equalize(lines, bank)
            return [line_record(line, 4 * tx_index + line, out[line], status) for line in range(NUM_LINES)]

        own = saturate(lines, 24)
        produced = []
        for line in range(2):
            if partner is not None:
                values = combine(own[line], partner.values[line], bank)
                flags = status | partner.status | COMBINED
            else:
                values = own[line]
                flags = status | NO_PARTNER
            produced.append(line_record(line, 2 * tx_index + line, values, flags))
        if last:
            for line in (2, 3):
                produced.append(line_record(line, 2 * tx_index + line, own[line], status | NO_PARTNER))
        return produced

    def _place(self, produced):
        placed = []
        unplaced = []
        for line_record in produced:
            slot = self.ring.take_slot()
            if slot is None:
                self.counters["line_drop"] += 1
                unplaced.append(line_record)
                continue
            line_record.slot = slot
            if not line_record.fits(self.ring.slot_bytes):
                line_record.status |= NO_FIT
            if line_record.status & DROPPED:
                self.counters["line_drop"] += 1
            placed.append(line_record)
            self.counters["records"] += 1
        self.ring.producer = self.ring.allocate
        return placed, unplaced
