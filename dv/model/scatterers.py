# ============================================================================
# scatterers.py  Point-scatterer element RF and AFE beat packing
# ============================================================================

from dataclasses import dataclass

import numpy as np
from scipy.signal import gausspulse

from .build import LANES_PER_STREAM, READ_LAG

SAMPLE_RATE       = 40e6
CENTRE_FREQUENCY  = 2.5e6
BANDWIDTH         = 0.6


@dataclass
class Scatterer:
    """Point scatterer at range r (in u, the depth of one sample) and direction sine s."""

    range: float
    sine: float
    amplitude: float = 1.0

    @property
    def position(self):
        return self.range * self.sine, self.range * np.sqrt(1 - self.sine ** 2)


def element_positions(bank):
    """Element positions xi_g in u."""
    return bank.positions() / 32.0


def element_rf(scatterers, bank, count=None, margin=0, peak=6000, noise=0.0, seed=1, source=None):
    """Element RF in 14-bit integers, shape (channels, count).

    count defaults to the W + 272 samples that a window records, plus margin. Each
    scatterer contributes a gausspulse at its two-way delay (range from the array centre
    plus the distance to the element, halved, in samples) with 1/r attenuation on the
    receive path. The whole set is scaled so that its largest magnitude equals peak. With a
    virtual source (x_v, z_v) in u the transmit path is |S - V| - |V| instead of the range.
    """
    if count is None:
        count = bank.window + READ_LAG + margin
    xi = element_positions(bank)[:, None]
    t = np.arange(count, dtype=np.float64)[None, :]
    signal = np.zeros((bank.channels, count))
    for scatterer in scatterers:
        lateral, depth = scatterer.position
        if source is None:
            transmit = np.hypot(lateral, depth)
        else:
            transmit = np.hypot(lateral - source[0], depth - source[1]) - np.hypot(*source)
        receive = np.hypot(lateral - xi, depth)
        delay = (transmit + receive) / 2
        pulse = gausspulse((t - delay) / SAMPLE_RATE, fc=CENTRE_FREQUENCY, bw=BANDWIDTH)
        signal += scatterer.amplitude * pulse / np.maximum(receive, 1.0)
    largest = np.abs(signal).max()
    if largest > 0:
        signal *= peak / largest
    if noise > 0:
        signal += np.random.default_rng(seed).normal(0.0, noise, signal.shape)
    return np.clip(np.round(signal), -8192, 8191).astype(np.int64)


def afe_lanes(elements, bank, add_offset=True, upper_bits=None):
    """Lanes as the AFEs send them, shape (streams, samples, 16), 16-bit containers.

    Element g goes to lane CHANNEL[g].lane of stream g / 16, the inverse of the remap.
    With add_offset the bank's offset is added back (wrapping to 14 bits) so that the
    corrected sample equals the element sample wherever no saturation occurs. Bits 15:14
    carry the sign extension, or upper_bits when given. Lanes that no channel takes
    carry zero.
    """
    elements = np.asarray(elements, dtype=np.int64)
    channels, count = elements.shape
    streams = channels // LANES_PER_STREAM
    lanes = np.zeros((streams, count, LANES_PER_STREAM), dtype=np.int64)
    taken = np.zeros((streams, LANES_PER_STREAM), dtype=bool)
    for channel in range(channels):
        stream = channel // LANES_PER_STREAM
        lane = int(bank.lane[channel])
        if taken[stream, lane]:
            raise ValueError(f"lane {lane} of stream {stream} is taken by two channels")
        taken[stream, lane] = True
        value = elements[channel] + (int(bank.offset[channel]) if add_offset else 0)
        value &= 0x3FFF
        if upper_bits is None:
            value |= np.where(value & 0x2000, 0xC000, 0)
        else:
            value |= (upper_bits & 3) << 14
        lanes[stream, :, lane] = value
    return lanes


def pack_beats(lanes):
    """256-bit beat integers per stream, lane r in bits 16 r + 15 : 16 r."""
    lanes = np.asarray(lanes, dtype=np.int64)
    raw = (lanes & 0xFFFF).astype("<u2")
    return [[int.from_bytes(raw[stream, sample].tobytes(), "little") for sample in range(raw.shape[1])]
            for stream in range(raw.shape[0])]


def unpack_beats(beats):
    """Inverse of pack_beats, shape (streams, samples, 16)."""
    streams = len(beats)
    count = len(beats[0]) if streams else 0
    data = bytearray()
    for stream in beats:
        for beat in stream:
            data += int(beat).to_bytes(32, "little")
    return np.frombuffer(bytes(data), dtype="<u2").astype(np.int64).reshape(streams, count, LANES_PER_STREAM)
