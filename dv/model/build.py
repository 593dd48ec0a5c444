# ============================================================================
# build.py  Build sizes and fixed timing constants
# ============================================================================

from dataclasses import dataclass

# ============================================================================
# Constants
# ============================================================================

READ_LAG           = 272
NUM_LINES          = 4
MAX_LINES          = 16
LINES_PER_GROUP    = 4
LANES_PER_STREAM   = 16
CHANNELS_PER_SLICE = 8
WAKE_LEAD          = 16
RING_WORDS         = 66
TABLE_POINTS       = 65
SINE_LIMIT_45      = 23170
HEADER_BYTES       = 32
BEAT_BYTES         = 16


@dataclass(frozen=True)
class Build:
    channels: int

    @property
    def streams(self):
        return self.channels // LANES_PER_STREAM

    @property
    def slices(self):
        return self.channels // CHANNELS_PER_SLICE

    @property
    def name(self):
        return f"gmb_bf{self.channels}"


BF64 = Build(64)
BF128 = Build(128)
