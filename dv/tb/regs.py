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
CNT_LOST_COMP    = 0x00CC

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
LINE_MODE      = 0x1020
CHANNEL        = 0x1100
GAIN           = 0x1400
DEPTH_WEIGHT   = 0x1900
IQ_COEFF       = 0x1B00
UPPER_GAIN     = 0x2000

TABLE_POINTS = 65
IQ_TAPS      = 64


def channel_address(channel):
    return CHANNEL + 4 * channel


def gain_address(line, point):
    return GAIN + 4 * (TABLE_POINTS * line + point)


def upper_gain_address(line, point):
    return UPPER_GAIN + 4 * (TABLE_POINTS * (line - 4) + point)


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
IRQ_COMPOUND_LOSS = 1 << 7
IRQ_ALL          = 0x7F
IRQ_ALL_WIDE     = 0xFF

STICKY_WINDOW_FAULT = 1 << 0
STICKY_TAG_ERROR    = 1 << 1
STICKY_COMPOUND_LOSS = 1 << 2

IQ_ENABLE           = 1 << 0
IQ_DECIMATION_SHIFT = 1
IQ_DECIMATION_MASK  = 0x3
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
ST_INCOMPLETE     = 1 << 9

MODE_COMPOUND  = 1 << 2
MODE_DIVERGING = 1 << 3

HEADER_IQ           = 1 << 0
HEADER_DECIM_SHIFT  = 1

# ============================================================================
# Frame table
# ============================================================================

RECORD_BYTES      = 64
WIDE_RECORD_BYTES = 128
WIDE_RECORD_BEATS = 8

# ============================================================================
# Time base
# ============================================================================

CYCLES_PER_PERIOD = 9
READ_LAG          = 272
RECORD_DEADLINE   = 240
TICK_LEAD         = 5
MAX_SKEW          = 4
