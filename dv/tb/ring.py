# ============================================================================
# ring.py  Host ring reader and line record parser
# ============================================================================

import struct
from dataclasses import dataclass, field

import numpy as np

from tb import regs


@dataclass
class LineRecord:
    slot: int
    frame: int
    tx_index: int
    line: int
    mode: int
    direction: int
    angle: int
    iq_field: int
    reserved_11: int
    status: int
    samples: int
    length: int
    slot_field: int
    reserved_28: int
    data: np.ndarray = field(repr=False, default=None)
    tail_zero: bool = True

    @property
    def overlap(self):
        return bool(self.mode & 1)

    @property
    def short_format(self):
        return bool(self.mode & 2)

    @property
    def iq(self):
        return bool(self.iq_field & regs.HEADER_IQ)

    @property
    def decimation(self):
        """Decimation code c of the header, D = 2^c."""
        return self.iq_field >> regs.HEADER_DECIM_SHIFT & regs.IQ_DECIMATION_MASK

    @property
    def values_per_sample(self):
        return 2 if self.iq else 1

    @property
    def i(self):
        """I of an IQ record, or the samples of an RF record."""
        return self.data[0::2] if self.iq else self.data

    @property
    def q(self):
        return self.data[1::2] if self.iq else None

    def flags(self):
        names = ["MISSING_SAMPLE", "WINDOW_FAULT", "DROPPED", "BUS_ERROR",
                 "NO_PARTNER", "COMBINED", "TAG_ERROR", "NO_FIT", "SATURATED"]
        return [name for bit, name in enumerate(names) if self.status >> bit & 1]


def parse_header(slot, raw):
    (frame, tx_index, line, mode, direction, angle, iq_field, reserved_11, status,
     samples, length, slot_field, reserved_28) = struct.unpack("<HHBBHhBBIIIII", raw[:32])
    return LineRecord(slot, frame, tx_index, line, mode, direction, angle, iq_field,
                      reserved_11, status, samples, length, slot_field, reserved_28)


def unpack_samples(raw, count, short_format):
    """Values of a record body, sign-extended, and whether the tail is zero.

    An IQ record holds two values per complex sample, I first.
    """
    width = 2 if short_format else 3
    body = np.frombuffer(raw[:count * width], dtype=np.uint8).reshape(count, width).astype(np.int64)
    if short_format:
        values = body[:, 0] | body[:, 1] << 8
        values = np.where(values >= 1 << 15, values - (1 << 16), values)
    else:
        values = body[:, 0] | body[:, 1] << 8 | body[:, 2] << 16
        values = np.where(values >= 1 << 23, values - (1 << 24), values)
    used = count * width
    padded = -(-used // 16) * 16
    tail_zero = not any(raw[used:padded])
    return values, tail_zero


class Ring:
    """Geometry of the host ring and reads of its slots from memory."""

    def __init__(self, memory, base, slots, slot_shift):
        self.memory = memory
        self.base = base
        self.slots = slots
        self.slot_shift = slot_shift

    @property
    def slot_bytes(self):
        return 1 << self.slot_shift

    def slot_address(self, slot):
        return self.base + slot * self.slot_bytes

    def read_slot(self, slot):
        address = self.slot_address(slot)
        record = parse_header(slot, self.memory.peek(address, regs.HEADER_BYTES))
        if record.samples and not record.status & (regs.ST_DROPPED | regs.ST_NO_FIT):
            width = 2 if record.short_format else 3
            count = min(record.samples * record.values_per_sample, (self.slot_bytes - regs.HEADER_BYTES) // width)
            padded = -(-count * width // 16) * 16
            raw = self.memory.peek(address + regs.HEADER_BYTES, padded)
            record.data, record.tail_zero = unpack_samples(raw, count, record.short_format)
        else:
            record.data = np.zeros(0, dtype=np.int64)
        return record

    def clear(self):
        """Fill every slot with a marker so that an unwritten header is seen."""
        marker = bytes([0xA5]) * regs.HEADER_BYTES
        for slot in range(self.slots):
            self.memory.load(self.slot_address(slot), marker)

    def header_written(self, slot):
        return self.memory.peek(self.slot_address(slot), regs.HEADER_BYTES) != bytes([0xA5]) * regs.HEADER_BYTES
