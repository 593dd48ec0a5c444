# ============================================================================
# regs.py  Register map, status fields and header flags
# ============================================================================

# ============================================================================
# Global registers
# ============================================================================

ID               = 0x0000
BUILD            = 0x0004
CTRL             = 0x0008
COMMIT           = 0x000C
STATUS           = 0x0010
BANK_GEN         = 0x0014
LAST_TX          = 0x0018
FRAME            = 0x001C
IRQ_STATUS       = 0x0020
IRQ_ENABLE       = 0x0024
IRQ_MOD_COUNT    = 0x0028
IRQ_MOD_HOLDOFF  = 0x002C
RING_BASE_LO     = 0x0030
RING_BASE_HI     = 0x0034
RING_SLOTS       = 0x0038
RING_SLOT_SHIFT  = 0x003C
RING_PRODUCER    = 0x0040
RING_CONSUMER    = 0x0044
RING_ERR_SLOT    = 0x0048
CNT_TRIG_OVERRUN = 0x0050
CNT_REC_REJECT   = 0x0054
CNT_REC_LATE     = 0x0058
CNT_REC_BUS_ERR  = 0x005C
CNT_LINE_DROP    = 0x0060
CNT_BUS_ERR      = 0x0064
CNT_WIN_FAULT    = 0x0068
CNT_TRANSMITS    = 0x006C
CNT_RECORDS      = 0x0070
STICKY_ERR       = 0x0074
ISSUED_LO        = 0x0078
ISSUED_HI        = 0x007C
CNT_MISSING      = 0x0080
CNT_EXTRA        = 0x00A0
CNT_IQ_SAT       = 0x00C0
IQ_OPS_LO        = 0x00C4
IQ_OPS_HI        = 0x00C8

ID_VALUE = 0x474D4231

# ============================================================================
# Banked registers
# ============================================================================

WINDOW_LEN     = 0x1000
TX_PER_FRAME   = 0x1004
FRAME_TABLE_LO = 0x1008
FRAME_TABLE_HI = 0x100C
PITCH          = 0x1010
FORMAT         = 0x1014
IQ_CTRL        = 0x1018
IQ_PHASE_INC   = 0x101C
CHANNEL        = 0x1100
GAIN           = 0x1400
DEPTH_WEIGHT   = 0x1900
IQ_COEFF       = 0x1B00

TABLE_POINTS = 65
IQ_TAPS      = 64


def channel_address(channel):
    return CHANNEL + 4 * channel


def gain_address(line, point):
    return GAIN + 4 * (TABLE_POINTS * line + point)


def depth_weight_address(point):
    return DEPTH_WEIGHT + 4 * point


def iq_coeff_address(index):
    return IQ_COEFF + 4 * index


def missing_address(stream):
    return CNT_MISSING + 4 * stream


def extra_address(stream):
    return CNT_EXTRA + 4 * stream


def channel_value(lane, dead=False, offset=0):
    return (lane & 0xF) | (int(bool(dead)) << 8) | ((offset & 0x3FFF) << 16)


def iq_ctrl_value(enable, decimation):
    return int(bool(enable)) | (decimation & IQ_DECIMATION_MASK) << IQ_DECIMATION_SHIFT


def coefficient_value(coefficient):
    """IQ_COEFF word of a signed 18-bit coefficient."""
    return coefficient & IQ_COEFF_MASK


def coefficient_read(value):
    """Signed coefficient of an IQ_COEFF read, whose bit 17 repeats in bits 31:18."""
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


# ============================================================================
# Fields
# ============================================================================

CTRL_ENABLE = 1 << 0

STATUS_RECORDING      = 1 << 0
STATUS_SHADOW_LOCKED  = 1 << 1
STATUS_COMMIT_PENDING = 1 << 2
STATUS_ACTIVE_BANK    = 1 << 3
STATUS_DMA_IDLE       = 1 << 4
STATUS_TICK_LOCKED    = 1 << 5
STATUS_IDLE           = 1 << 6

IRQ_RECORD_DONE  = 1 << 0
IRQ_TRIG_OVERRUN = 1 << 1
IRQ_RECORD_ERROR = 1 << 2
IRQ_LINE_DROP    = 1 << 3
IRQ_BUS_ERROR    = 1 << 4
IRQ_STREAM_ERROR = 1 << 5
IRQ_FAULT        = 1 << 6
IRQ_ALL          = 0x7F

STICKY_WINDOW_FAULT = 1 << 0
STICKY_TAG_ERROR    = 1 << 1

IQ_ENABLE           = 1 << 0
IQ_DECIMATION_SHIFT = 1
IQ_DECIMATION_MASK  = 0x3
IQ_COEFF_MASK       = 0x3FFFF
IQ_COEFF_FRACTION   = 16

SLOT_SHIFT_MIN = 12
SLOT_SHIFT_MAX = 17

# ============================================================================
# Line record header
# ============================================================================

HEADER_BYTES = 32

ST_MISSING_SAMPLE = 1 << 0
ST_WINDOW_FAULT   = 1 << 1
ST_DROPPED        = 1 << 2
ST_BUS_ERROR      = 1 << 3
ST_NO_PARTNER     = 1 << 4
ST_COMBINED       = 1 << 5
ST_TAG_ERROR      = 1 << 6
ST_NO_FIT         = 1 << 7
ST_SATURATED      = 1 << 8

HEADER_IQ           = 1 << 0
HEADER_DECIM_SHIFT  = 1

# ============================================================================
# Frame table
# ============================================================================

RECORD_BYTES = 64

# ============================================================================
# Time base
# ============================================================================

CYCLES_PER_PERIOD = 9
READ_LAG          = 272
RECORD_DEADLINE   = 240
TICK_LEAD         = 5
MAX_SKEW          = 4
