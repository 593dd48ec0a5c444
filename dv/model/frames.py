# ============================================================================
# frames.py  Banks, frames and expected results of multi-line runs
# ============================================================================

import math

import numpy as np

from .config import Bank
from .records import SECTOR_LINES, direction_limit, wide_sector_record

LINE_MODES = {4: 0, 8: 1, 16: 2}

# Counter names of BlockModel.counters by register
COUNTER_REGISTERS = {
    "CNT_TRANSMITS":    "transmits",
    "CNT_RECORDS":      "records",
    "CNT_LINE_DROP":    "line_drop",
    "CNT_WIN_FAULT":    "win_fault",
    "CNT_REC_REJECT":   "rec_reject",
    "CNT_REC_LATE":     "rec_late",
    "CNT_REC_BUS_ERR":  "rec_bus_err",
    "CNT_TRIG_OVERRUN": "trig_overrun",
    "CNT_LOST_COMP":    "lost_comp",
    "CNT_IQ_SAT":       "iq_sat",
}


# ============================================================================
# Banks and frames
# ============================================================================


def multiline_bank(build, lines, window, tx_per_frame=1, frame_table=0, pitch=256, **fields):
    """Bank of an 8- or 16-line run. Other fields as model.Bank takes them."""
    bank = Bank(channels=build.channels, window_len=window, tx_per_frame=tx_per_frame,
                frame_table=frame_table, pitch=pitch, line_mode=LINE_MODES[lines], **fields)
    assert bank.lines == lines
    return bank


def group_sources(size, sine_tx, distance=2100.0, step=2.0):
    """Virtual sources (x_v, z_v) in u of the N_c members of a group.

    Member k lies ``distance`` behind the array origin, opposite the direction
    at (k - (N_c - 1) / 2) ``step`` degrees from the transmit axis, so every
    line's path from its source is nearly the full distance.
    """
    axis = math.degrees(math.asin(sine_tx / 32768))
    sources = []
    for member in range(size):
        angle = math.radians(axis + (member - (size - 1) / 2) * step)
        sources.append((-distance * math.sin(angle), -distance * math.cos(angle)))
    return sources


def direction_fnumber(record, diverging):
    """Smallest F-number code, at least 16, whose V17 limit admits the record's lines."""
    deviation = max(abs(s - record.sine_tx) for s in record.sine)
    scale, factor = direction_limit(diverging)
    code = max(16, math.isqrt(-(-scale * deviation // factor)))
    while scale * deviation > factor * code * code:
        code += 1
    if code > 0xFF:
        raise ValueError(f"no F-number of one byte admits lines {deviation} from the axis, draw them closer")
    return code


DIVERGING_ZONES = {"zone_bound": (4096, 16384, 16384), "spacing": (3, 4, 5, 5)}


def multiline_frame(lines, groups, group_size=None, diverging=True, first_group=0, distance=2100.0,
                    step=2.0, fnumber=None, shape=1, **options):
    """Records of ``groups`` compounding groups of one frame, transmit indices 0 on.

    Group ``g`` forms sector directions L (first_group + g) to L (first_group + g) + L - 1,
    and each of its N_c members has its own virtual source from group_sources. Without
    ``group_size`` every transmit is a group of its own without compounding. The
    F-number defaults to the smallest that V17 accepts. A diverging frame takes
    its sources 2,100 u away and zones that rules V18 and D5 accept there.
    """
    size = 1 if group_size is None else group_size
    assert (first_group + groups) * lines <= SECTOR_LINES
    if diverging:
        options = {**DIVERGING_ZONES, **options}
    records = []
    for group in range(groups):
        axis = wide_sector_record(first_group + group, lines, line_pitch=options.get("line_pitch", 1.0))
        sources = group_sources(size, axis.sine_tx, distance, step)
        code = fnumber if fnumber is not None else direction_fnumber(axis, diverging)
        for member in range(size):
            record = wide_sector_record(
                first_group + group, lines, tx_index=group * size + member, fnumber=code, shape=shape,
                source=sources[member] if diverging else None, group_size=group_size,
                position=member if group_size is not None else 0, **options)
            records.append(record)
    return records


# ============================================================================
# Expected results
# ============================================================================


def header_fields(line_record):
    """Header fields of a ring record, named as the ring parser of the testbench names them."""
    header = line_record.header_bytes()
    return {
        "frame":     line_record.frame & 0xFFFF,
        "tx_index":  line_record.tx_index & 0xFFFF,
        "line":      line_record.line,
        "mode":      header[5],
        "direction": line_record.direction & 0xFFFF,
        "angle":     line_record.angle,
        "iq":        header[10],
        "contrib":   header[11],
        "status":    line_record.status,
        "samples":   line_record.samples,
        "length":    line_record.length,
        "slot":      line_record.slot,
        "lines":     header[28],
    }


def expected_counters(block):
    """Counter registers that the block model predicts, by register name."""
    counters = block.counters
    result = {name: counters[key] for name, key in COUNTER_REGISTERS.items()}
    result["ISSUED"] = counters["issued"]
    result["IQ_OPS"] = counters["iq_ops"]
    return result


def expected_causes(block):
    """Sticky bit 2 and interrupt cause 7 set by lines lost to compounding."""
    lost = block.counters["lost_comp"] > 0
    return {"STICKY_ERR[2]": lost, "COMPOUND_LOSS": lost}


def frame_windows(block, records, sample_sets, frame_start_first=True, fetches=None):
    """Run the block model over one frame, record t with corrected samples sample_sets[t].

    ``fetches`` gives "ok", "late" or "bus_error" per transmit. Returns the windows.
    """
    windows = []
    for index, record in enumerate(records):
        fetch = "ok" if fetches is None else fetches[index]
        samples = None if fetch != "ok" else np.asarray(sample_sets[index])
        windows.append(block.transmit(record.tx_index, frame_start=frame_start_first and index == 0,
                                      record=record, samples=samples, fetch=fetch))
    return windows
