# ============================================================================
# config.py  Register banks, ring geometry and register writes
# ============================================================================

from dataclasses import dataclass

import numpy as np

from .build import LANES_PER_STREAM, MAX_LINES, NUM_LINES, TABLE_POINTS

# ============================================================================
# Register offsets
# ============================================================================

REG_ID              = 0x0000
REG_BUILD           = 0x0004
REG_CTRL            = 0x0008
REG_COMMIT          = 0x000C
REG_STATUS          = 0x0010
REG_BANK_GEN        = 0x0014
REG_LAST_TX         = 0x0018
REG_FRAME           = 0x001C
REG_IRQ_STATUS      = 0x0020
REG_IRQ_ENABLE      = 0x0024
REG_IRQ_MOD_COUNT   = 0x0028
REG_IRQ_MOD_HOLDOFF = 0x002C
REG_RING_BASE_LO    = 0x0030
REG_RING_BASE_HI    = 0x0034
REG_RING_SLOTS      = 0x0038
REG_RING_SLOT_SHIFT = 0x003C
REG_RING_PRODUCER   = 0x0040
REG_RING_CONSUMER   = 0x0044
REG_RING_ERR_SLOT   = 0x0048
REG_WINDOW_LEN      = 0x1000
REG_TX_PER_FRAME    = 0x1004
REG_FRAME_TABLE_LO  = 0x1008
REG_FRAME_TABLE_HI  = 0x100C
REG_PITCH           = 0x1010
REG_FORMAT          = 0x1014
REG_IQ_CTRL         = 0x1018
REG_IQ_PHASE_INC    = 0x101C
REG_LINE_MODE       = 0x1020
REG_CHANNEL         = 0x1100
REG_GAIN            = 0x1400
REG_DEPTH_WEIGHT    = 0x1900
REG_IQ_COEFF        = 0x1B00
REG_UPPER_GAIN      = 0x2000
REG_CNT_LOST_COMP   = 0x00CC

UPPER_LINES = MAX_LINES - NUM_LINES
LINE_COUNTS = {0: 4, 1: 8, 2: 16, 3: None}

IQ_TAPS = 64

BLOCK_ID = 0x474D4231


def build_register(build):
    return build.channels & 0xFF | (build.streams & 0xF) << 8 | (build.slices & 0x1F) << 12


# ============================================================================
# Configuration bank
# ============================================================================


@dataclass
class Bank:
    """One configuration bank, fields as written by the host."""

    channels: int
    window_len: int = 256
    tx_per_frame: int = 1
    frame_table: int = 0
    pitch: int = 16
    format16: bool = False
    lane: np.ndarray = None
    dead: np.ndarray = None
    offset: np.ndarray = None
    gain: np.ndarray = None
    depth_weight: np.ndarray = None
    iq_enable: bool = False
    decimation: int = 0
    phase_inc: int = 0
    iq_coeff: np.ndarray = None
    line_mode: int = 0
    upper_gain: np.ndarray = None

    def __post_init__(self):
        count = self.channels
        if self.lane is None:
            self.lane = np.arange(count) % LANES_PER_STREAM
        if self.dead is None:
            self.dead = np.zeros(count, dtype=bool)
        if self.offset is None:
            self.offset = np.zeros(count, dtype=np.int64)
        if self.gain is None:
            self.gain = np.full((NUM_LINES, TABLE_POINTS), 16384, dtype=np.int64)
        if self.depth_weight is None:
            self.depth_weight = np.zeros(TABLE_POINTS, dtype=np.int64)
        if self.iq_coeff is None:
            self.iq_coeff = np.zeros(IQ_TAPS, dtype=np.int64)
        if self.upper_gain is None:
            self.upper_gain = np.full((UPPER_LINES, TABLE_POINTS), 16384, dtype=np.int64)
        self.lane = np.asarray(self.lane, dtype=np.int64) & 0xF
        self.dead = np.asarray(self.dead, dtype=bool)
        self.offset = _signed(np.asarray(self.offset, dtype=np.int64), 14)
        self.gain = np.asarray(self.gain, dtype=np.int64).reshape(NUM_LINES, TABLE_POINTS) & 0xFFFF
        self.depth_weight = np.asarray(self.depth_weight, dtype=np.int64) & 0x1FFFF
        self.iq_coeff = _signed(np.asarray(self.iq_coeff, dtype=np.int64), 18)
        self.upper_gain = np.asarray(self.upper_gain, dtype=np.int64).reshape(UPPER_LINES, TABLE_POINTS) & 0xFFFF
        self.line_mode &= 3
        assert self.iq_coeff.shape == (IQ_TAPS,)
        assert self.lane.shape == (count,) and self.dead.shape == (count,)

    @property
    def window(self):
        """Window length W in force: the field modulo 2^15, rounded down to a multiple of 8."""
        return (self.window_len & 0x7FFF) & ~7

    @property
    def lines(self):
        """L of LINE_MODE, None for code 3."""
        return LINE_COUNTS[self.line_mode & 3]

    @property
    def wide(self):
        """An 8- or 16-line bank, with 128-byte records."""
        return self.line_mode & 3 in (1, 2)

    def gains(self, count=None):
        """GAIN tables of lines 0 to count - 1, shape (count, 65)."""
        table = np.concatenate([self.gain, self.upper_gain])
        return table[: NUM_LINES if count is None else count]

    @property
    def last_tx(self):
        return (self.tx_per_frame & 0x1FFF) - 1

    def copy(self):
        return Bank(
            channels=self.channels,
            window_len=self.window_len,
            tx_per_frame=self.tx_per_frame,
            frame_table=self.frame_table,
            pitch=self.pitch,
            format16=self.format16,
            lane=self.lane.copy(),
            dead=self.dead.copy(),
            offset=self.offset.copy(),
            gain=self.gain.copy(),
            depth_weight=self.depth_weight.copy(),
            iq_enable=self.iq_enable,
            decimation=self.decimation,
            phase_inc=self.phase_inc,
            iq_coeff=self.iq_coeff.copy(),
            line_mode=self.line_mode,
            upper_gain=self.upper_gain.copy(),
        )

    def positions(self):
        """X_g = (2 g - N + 1) PITCH, which is 32 times the element position in u."""
        index = np.arange(self.channels, dtype=np.int64)
        return (2 * index - self.channels + 1) * (self.pitch & 0xFFF)


def reset_bank(build):
    return Bank(channels=build.channels)


def _signed(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


# ============================================================================
# Register writes
# ============================================================================


def channel_register(bank, channel):
    return (
        int(bank.lane[channel]) & 0xF
        | int(bank.dead[channel]) << 8
        | (int(bank.offset[channel]) & 0x3FFF) << 16
    )


def bank_register_writes(bank):
    """Shadow-bank writes, as (byte address, 32-bit value), that load this bank."""
    writes = [
        (REG_WINDOW_LEN, bank.window_len & 0x7FFF),
        (REG_TX_PER_FRAME, bank.tx_per_frame & 0x1FFF),
        (REG_FRAME_TABLE_LO, bank.frame_table & 0xFFFFFFFF),
        (REG_FRAME_TABLE_HI, bank.frame_table >> 32 & 0xFF),
        (REG_PITCH, bank.pitch & 0xFFF),
        (REG_FORMAT, int(bank.format16)),
        (REG_IQ_CTRL, int(bank.iq_enable) | (bank.decimation & 3) << 1),
        (REG_IQ_PHASE_INC, bank.phase_inc & 0xFFFF),
        (REG_LINE_MODE, bank.line_mode & 3),
    ]
    for channel in range(bank.channels):
        writes.append((REG_CHANNEL + 4 * channel, channel_register(bank, channel)))
    for line in range(NUM_LINES):
        for point in range(TABLE_POINTS):
            index = TABLE_POINTS * line + point
            writes.append((REG_GAIN + 4 * index, int(bank.gain[line, point])))
    for point in range(TABLE_POINTS):
        writes.append((REG_DEPTH_WEIGHT + 4 * point, int(bank.depth_weight[point])))
    for index in range(IQ_TAPS):
        writes.append((REG_IQ_COEFF + 4 * index, int(bank.iq_coeff[index]) & 0x3FFFF))
    for line in range(UPPER_LINES):
        for point in range(TABLE_POINTS):
            index = TABLE_POINTS * line + point
            writes.append((REG_UPPER_GAIN + 4 * index, int(bank.upper_gain[line, point])))
    return writes


def bank_from_registers(build, registers):
    """Bank from a mapping of banked register address to value, reset values elsewhere."""
    bank = reset_bank(build)
    for address, value in registers.items():
        apply_bank_write(bank, address, value)
    return bank


def apply_bank_write(bank, address, value):
    """Apply one full-word write to a banked address. Returns False for an unmapped address."""
    value &= 0xFFFFFFFF
    if address == REG_WINDOW_LEN:
        bank.window_len = value & 0x7FFF
    elif address == REG_TX_PER_FRAME:
        bank.tx_per_frame = value & 0x1FFF
    elif address == REG_FRAME_TABLE_LO:
        bank.frame_table = bank.frame_table & ~0xFFFFFFFF | value
    elif address == REG_FRAME_TABLE_HI:
        bank.frame_table = bank.frame_table & 0xFFFFFFFF | (value & 0xFF) << 32
    elif address == REG_PITCH:
        bank.pitch = value & 0xFFF
    elif address == REG_FORMAT:
        bank.format16 = bool(value & 1)
    elif address == REG_IQ_CTRL:
        bank.iq_enable = bool(value & 1)
        bank.decimation = value >> 1 & 3
    elif address == REG_IQ_PHASE_INC:
        bank.phase_inc = value & 0xFFFF
    elif address == REG_LINE_MODE:
        bank.line_mode = value & 3
    elif REG_CHANNEL <= address < REG_CHANNEL + 4 * bank.channels and address % 4 == 0:
        channel = (address - REG_CHANNEL) // 4
        bank.lane[channel] = value & 0xF
        bank.dead[channel] = bool(value >> 8 & 1)
        bank.offset[channel] = _signed(value >> 16, 14)
    elif REG_GAIN <= address < REG_GAIN + 4 * NUM_LINES * TABLE_POINTS and address % 4 == 0:
        index = (address - REG_GAIN) // 4
        bank.gain[index // TABLE_POINTS, index % TABLE_POINTS] = value & 0xFFFF
    elif REG_DEPTH_WEIGHT <= address < REG_DEPTH_WEIGHT + 4 * TABLE_POINTS and address % 4 == 0:
        bank.depth_weight[(address - REG_DEPTH_WEIGHT) // 4] = value & 0x1FFFF
    elif REG_IQ_COEFF <= address < REG_IQ_COEFF + 4 * IQ_TAPS and address % 4 == 0:
        bank.iq_coeff[(address - REG_IQ_COEFF) // 4] = _signed(value, 18)
    elif REG_UPPER_GAIN <= address < REG_UPPER_GAIN + 4 * UPPER_LINES * TABLE_POINTS and address % 4 == 0:
        index = (address - REG_UPPER_GAIN) // 4
        bank.upper_gain[index // TABLE_POINTS, index % TABLE_POINTS] = value & 0xFFFF
    else:
        return False
    return True


# ============================================================================
# Ring
# ============================================================================


@dataclass
class Ring:
    base: int = 0
    slots: int = 0
    slot_shift: int = 16
    producer: int = 0
    consumer: int = 0
    allocate: int = 0

    @property
    def slot_bytes(self):
        return 1 << self.slot_shift

    def slot_address(self, slot):
        return self.base + slot * self.slot_bytes

    def take_slot(self):
        """Next free slot, or None when the ring is full."""
        if self.slots < 2 or (self.allocate + 1) % self.slots == self.consumer:
            return None
        slot = self.allocate
        self.allocate = (self.allocate + 1) % self.slots
        return slot

    def register_writes(self):
        """Ring writes in an order that every step accepts.

        Each write is refused when the ring it leaves would end above 2^40, so
        the high base is cleared first and written last.
        """
        return [
            (REG_RING_BASE_HI, 0),
            (REG_RING_BASE_LO, self.base & 0xFFFFFFFF),
            (REG_RING_SLOTS, self.slots & 0xFFFF),
            (REG_RING_SLOT_SHIFT, self.slot_shift & 0x1F),
            (REG_RING_BASE_HI, self.base >> 32 & 0xFF),
        ]
