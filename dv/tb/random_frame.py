# ============================================================================
# random_frame.py  Seeded random banks, records and memory behaviour
# ============================================================================

from dataclasses import dataclass

import numpy as np

import model
from model.build import NUM_LINES, TABLE_POINTS
from tb.scenario import FRAME_TABLE_BASE

ZONE_MINIMUM = model.records.ZONE_MINIMUM


@dataclass
class RandomFrame:
    seed: int
    bank: model.Bank
    records: list
    mode: str
    read_latency: tuple
    ready_fraction: float


def random_zones(rng, window):
    """Zone bounds and spacings that satisfy V5 to V8, with bounds mostly inside the window."""
    while True:
        spacing = [3] + [int(s) for s in rng.choice([3, 4, 5, 6, 7, 8], size=3, p=[.3, .3, .2, .1, .05, .05])]
        bounds = []
        previous = 0
        for j in range(3):
            step = 1 << max(spacing[j], spacing[j + 1])
            low = max(previous, ZONE_MINIMUM[spacing[j + 1]])
            target = low + int(rng.integers(0, max(1, window // 2)))
            bound = -(-target // step) * step
            bounds.append(min(bound, 16384))
            previous = bounds[-1]
        record = model.make_record(zone_bound=bounds, spacing=spacing)
        failed = [rule for rule in model.validate(record, model.Bank(channels=64), 0) if rule in ("V5", "V6", "V7", "V8")]
        if not failed:
            return tuple(bounds), tuple(spacing)


def random_bank(rng, channels, transmits):
    window = int(rng.integers(32, 257)) * 8
    lane = np.concatenate([rng.permutation(16) for _ in range(channels // 16)])
    gain = rng.integers(12000, 20000, size=(NUM_LINES, TABLE_POINTS))
    return model.Bank(
        channels=channels,
        window_len=window,
        tx_per_frame=transmits,
        frame_table=FRAME_TABLE_BASE,
        pitch=int(rng.integers(96, 321)),
        format16=bool(rng.integers(2)),
        lane=lane,
        dead=rng.random(channels) < 0.06,
        offset=rng.integers(-300, 301, size=channels),
        gain=gain,
        depth_weight=rng.integers(0, 32769, size=TABLE_POINTS),
    )


def random_record(rng, bank, tx_index, overlap, sector_transmit=None):
    """A record that passes every validation rule for ``bank``."""
    for _ in range(1000):
        zones, spacing = random_zones(rng, bank.window)
        options = dict(fnumber=int(rng.integers(8, 41)), shape=int(rng.integers(4)),
                       zone_bound=zones, spacing=spacing)
        if sector_transmit is not None:
            record = model.sector_record(sector_transmit, overlap=overlap, tx_index=tx_index, **options)
        else:
            sine_tx = int(rng.integers(-23170, 23171))
            spread = int(rng.integers(0, 1500))
            low = sine_tx - spread // 2
            sines = sorted(int(s) for s in rng.integers(low, low + spread + 1, size=4))
            sines = [max(-32767, min(32767, s)) for s in sines]
            record = model.make_record(tx_index=tx_index, sine_tx=sine_tx, sines=sines, overlap=overlap,
                                       **options)
        if not model.validate(record, bank, tx_index):
            return record
    raise RuntimeError("no valid record drawn")


def draw(seed, channels=64):
    """Bank, records and memory behaviour of one seed.

    A frame is in overlap mode (consecutive sector transmits, so lines pair), in
    no-overlap mode with random line sines, or mixed, with one transmit of the
    other mode in the middle.
    """
    rng = np.random.default_rng(seed)
    transmits = int(rng.integers(3, 5))
    bank = random_bank(rng, channels, transmits)
    mode = str(rng.choice(["overlap", "no-overlap", "mixed"]))
    first = int(rng.integers(0, model.sector_transmits(True) - transmits))
    records = []
    for t in range(transmits):
        if mode == "no-overlap":
            records.append(random_record(rng, bank, t, False))
        elif mode == "mixed" and t == transmits // 2:
            records.append(random_record(rng, bank, t, False))
        else:
            records.append(random_record(rng, bank, t, True, sector_transmit=first + t))
    low = int(rng.integers(1, 20))
    return RandomFrame(seed=seed, bank=bank, records=records, mode=mode,
                       read_latency=(low, low + int(rng.integers(0, 60))),
                       ready_fraction=float(rng.uniform(0.5, 0.95)))
