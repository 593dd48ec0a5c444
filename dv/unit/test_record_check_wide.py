# ============================================================================
# test_record_check_wide.py  Validation of 8- and 16-line records in Python
# ============================================================================

import math
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import simulation
from test_record_check import ZMIN, aperture_edge, cosine, valid_zones

TOPLEVEL = "gmb_record_check_wide"
WATCHDOG_CYCLES = 4000
SINE_LIMIT = 23170
LINE_MODE = {8: 1, 16: 2}
POSITIVE_BOUND = {8: 247, 16: 245}
STORE_SAMPLES = 131072


# ============================================================================
# Reference rules
# ============================================================================


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class WideRecord:
    """A record of an 8- or 16-line bank, packed as the frame table holds it."""

    def __init__(self, lines=16, tx_index=0, mode=0, fnumber=16, sine_tx=0, sines=None,
                 cosines=None, group_size=1, position=0, source=(0, 0), zone_bound=(0, 0, 0),
                 spacing=(3, 3, 3, 3)):
        self.lines = lines
        self.tx_index = tx_index
        self.mode = mode
        self.fnumber = fnumber
        self.sine_tx = sine_tx
        self.sines = list(sines if sines is not None else [sine_tx] * lines)
        self.cosines = list(cosines if cosines is not None else [cosine(s) for s in self.sines])
        self.group_size = group_size
        self.position = position
        self.source = source
        self.zone_bound = list(zone_bound)
        self.spacing = list(spacing)

    def to_bytes(self):
        data = bytearray(128)
        data[0:2] = (self.tx_index & 0xFFFF).to_bytes(2, "little")
        data[2] = self.mode & 0xFF
        data[3] = self.fnumber & 0xFF
        data[4:6] = (self.sine_tx & 0xFFFF).to_bytes(2, "little")
        data[6] = self.group_size & 0xFF
        data[7] = self.position & 0xFF
        data[8:12] = (self.source[0] & 0xFFFFFFFF).to_bytes(4, "little")
        data[12:16] = (self.source[1] & 0xFFFFFFFF).to_bytes(4, "little")
        for zone in range(3):
            data[24 + 2 * zone:26 + 2 * zone] = (self.zone_bound[zone] & 0xFFFF).to_bytes(2, "little")
        for zone in range(4):
            data[30 + zone] = self.spacing[zone] & 0xFF
        for line in range(len(self.sines)):
            data[64 + 2 * line:66 + 2 * line] = (self.sines[line] & 0xFFFF).to_bytes(2, "little")
            data[96 + 2 * line:98 + 2 * line] = (self.cosines[line] & 0xFFFF).to_bytes(2, "little")
        return bytes(data)


def rounded_down_cosine(sine):
    """A cosine with sine^2 + cosine^2 <= 2^30, as a diverging record needs."""
    return math.isqrt((1 << 30) - sine * sine)


def first_broken_rule(data, lines, expected_index, window_len, pitch, dead, channels, iq_full_rate):
    """Number n of the first rule Vn that a wide record breaks, 0 when it holds them all."""

    def u16(offset):
        return data[offset] | data[offset + 1] << 8

    tx_index = u16(0)
    mode = data[2]
    fnumber = data[3]
    sine_tx = signed(u16(4), 16)
    group_size, position = data[6], data[7]
    xv = signed(int.from_bytes(data[8:12], "little"), 32)
    zv = signed(int.from_bytes(data[12:16], "little"), 32)
    sines = [signed(u16(64 + 2 * line), 16) for line in range(lines)]
    cosines = [signed(u16(96 + 2 * line), 16) for line in range(lines)]
    zone_bound = [u16(24 + 2 * zone) for zone in range(3)]
    spacing = [data[30 + zone] for zone in range(4)]
    diverging = bool(mode & 8)
    compound = bool(mode & 16)
    length = window_len & 0x7FF8
    f = fnumber

    # V1 to V8
    rules = [
        tx_index == expected_index,
        abs(sine_tx) <= SINE_LIMIT,
        fnumber >= 8,
        all(abs(s * s + c * c - (1 << 30)) <= 1 << 21 for s, c in zip(sines, cosines)),
        all(3 <= s <= 8 for s in spacing),
        0 <= zone_bound[0] <= zone_bound[1] <= zone_bound[2] <= 16384,
    ]
    for number, holds in enumerate(rules, start=1):
        if not holds:
            return number
    if not all(zone_bound[j] % (1 << max(spacing[j], spacing[j + 1])) == 0 for j in range(3)):
        return 7
    starts = [0] + zone_bound
    if not all(starts[j] >= ZMIN[spacing[j]] for j in range(4)):
        return 8

    # V12 to V15
    if mode & 1:
        return 12
    if lines == 16 and iq_full_rate:
        return 13
    if compound and not (1 <= group_size <= 8 and position < group_size):
        return 14
    if compound and lines * length > STORE_SAMPLES:
        return 15

    # V16: source behind the array, every line turned away from it
    a = [-(s * xv + c * zv) for s, c in zip(sines, cosines)]
    if diverging:
        if not zv < 0:
            return 16
        if any(value < 0 for value in a):
            return 16
        if any(s * s + c * c > 1 << 30 for s, c in zip(sines, cosines)):
            return 16

    # V17: line directions
    if any(abs(s) > SINE_LIMIT for s in sines):
        return 17
    dtx = max(abs(s - sine_tx) for s in sines)
    if (625 * dtx > 768 * f * f) if diverging else (125 * dtx > 512 * f * f):
        return 17

    # V18: source distance and knot spacing
    q = xv * xv + zv * zv
    if diverging:
        if not (1 << 32) <= q < 1 << 38:
            return 18
        for j in range(4):
            used = starts[j] < length and (j == 3 or starts[j] < starts[j + 1])
            if used and not (q >= 1 << (20 + 4 * spacing[j]) or starts[j] >= 1 << (4 + 2 * spacing[j])):
                return 18

    # V19 and V20 over the dynamic aperture
    xm = aperture_edge(fnumber, window_len, pitch, dead, channels)
    if xm is None:
        return 0
    s5 = max(abs(s) for s in sines + [sine_tx])
    edge = 512 * POSITIVE_BOUND[lines]
    if xm * s5 > 496 << 20:
        return 19
    if xm * xm * ((f * f << 13) + (1 << 19) + 4 * f * s5) > (edge + f * xm) ** 2 << 13:
        return 19
    if diverging:
        deficit = max(xm * abs(s) - value for s, value in zip(sines, a))
        root = (496 << 20) - deficit
        if root < 0 or (1 << 30) * q > root * root:
            return 19

    for group in range(lines // 4):
        members = range(4 * group, 4 * group + 4)
        s4 = max(abs(sines[line]) for line in members)
        dsig = max(sines[line] for line in members) - min(sines[line] for line in members)
        spread_a = max(a[line] for line in members) - min(a[line] for line in members) if diverging else 0
        k = 3312 - ((spread_a + 8191) >> 13)
        if k < 0:
            return 20
        if s4 * f <= 1 << 18:
            holds = 16 * (dsig * xm) ** 2 <= k * k * ((1 << 30) - s4 * s4)
        else:
            holds = (dsig * xm) ** 2 * f * f <= k * k * (1 << 11) * ((f * f << 15) + (1 << 21) - 16 * s4 * f)
        if not holds:
            return 20
    return 0


def group_spread(record, window_len, pitch, dead, channels):
    """The group spread of V20 in samples, largest over the groups, None without an aperture."""
    xm = aperture_edge(record.fnumber, window_len, pitch, dead, channels)
    if xm is None:
        return None
    f = record.fnumber
    diverging = bool(record.mode & 8)
    xv, zv = record.source
    worst = 0.0
    for group in range(record.lines // 4):
        members = range(4 * group, 4 * group + 4)
        s4 = max(abs(record.sines[line]) for line in members)
        dsig = max(record.sines[line] for line in members) - min(record.sines[line] for line in members)
        a = [-(record.sines[line] * xv + record.cosines[line] * zv) for line in members]
        spread_a = max(a) - min(a) if diverging else 0
        if s4 * f <= 1 << 18:
            m = 1 - s4 * s4 / 2 ** 30
        else:
            m = 1 + 64 / f ** 2 - 16 * s4 / (32768 * f)
        spread = dsig / 32768 * (xm / 32) / (2 * math.sqrt(m)) + ((spread_a + 8191) >> 13) / 256 + 1 / 16
        worst = max(worst, spread)
    return worst


# ============================================================================
# Cases
# ============================================================================


def fan(sine_tx, lines, step):
    """Line sines spread evenly around the transmit axis."""
    return [sine_tx + round((line - (lines - 1) / 2) * step) for line in range(lines)]


def diverging_record(lines, sine_tx, step, depth, offset=0, fnumber=255, **extra):
    sines = fan(sine_tx, lines, step)
    return WideRecord(lines=lines, mode=8 | extra.pop("mode", 0), fnumber=fnumber, sine_tx=sine_tx,
                      sines=sines, cosines=[rounded_down_cosine(s) for s in sines],
                      source=(32 * offset, -32 * depth), **extra)


def spread_edges(channels, window_len, pitch, dead):
    """Line steps of 16-line diverging records at the group spread limit, accepted and rejected."""
    edges = []
    for sine, depth in ((5690, 4000), (-8000, 2500), (11000, 2100), (3000, 12000)):
        def spread_record(step, sine=sine, depth=depth):
            return diverging_record(16, sine, step, depth, 0, fnumber=255)

        rules = [first_broken_rule(spread_record(step).to_bytes(), 16, 0, window_len, pitch, dead,
                                   channels, False) for step in range(1, 400)]
        for k in range(len(rules) - 1):
            if rules[k] == 0 and rules[k + 1] == 20:
                edges.append((spread_record(k + 1), spread_record(k + 2)))
                break
    return edges


def build_cases(channels, seed):
    rng = random.Random(seed)
    cases = []
    live = [False] * channels

    def add(record, index=None, window_len=2048, pitch=16, dead=None, iq=False):
        cases.append((record.to_bytes(), record.lines, record.tx_index if index is None else index,
                      window_len, pitch, dead or live, iq))

    for lines in (8, 16):
        # Field rules, each broken alone from a valid focused record
        for _ in range(3):
            bounds, spacing = valid_zones(rng)
            sine = rng.randrange(-SINE_LIMIT + 400, SINE_LIMIT - 400)
            base = dict(lines=lines, tx_index=rng.getrandbits(12), fnumber=rng.randrange(16, 128),
                        sine_tx=sine, sines=fan(sine, lines, 10), zone_bound=bounds,
                        spacing=spacing, mode=rng.getrandbits(3) & 6)
            add(WideRecord(**base))
            add(WideRecord(**base), index=(base["tx_index"] + 1) % 4096)
            add(WideRecord(**dict(base, fnumber=7)))
            add(WideRecord(**dict(base, mode=base["mode"] | 1)))
            add(WideRecord(**base), iq=True)
            bad = fan(sine, lines, 10)
            bad[rng.randrange(lines)] = SINE_LIMIT + 1
            add(WideRecord(**dict(base, sines=bad)))
            bad_cosines = [cosine(line) for line in fan(sine, lines, 10)]
            bad_cosines[rng.randrange(lines)] += rng.choice((-200, 200, 40))
            add(WideRecord(**dict(base, cosines=bad_cosines)))
            add(WideRecord(**dict(base, spacing=[3, 9] + spacing[2:])))
            add(WideRecord(**dict(base, zone_bound=[0x8000 | bounds[0]] + bounds[1:])))

            # Compounding: group size, position and the capacity of the store
            compound = dict(base, mode=base["mode"] | 16)
            for size, position in ((1, 0), (8, 7), (3, 2), (0, 0), (9, 0), (3, 3), (0x13, 0),
                                   (4, 0x81)):
                add(WideRecord(**dict(compound, group_size=size, position=position)))
            limit = STORE_SAMPLES // lines
            for window_len in (limit, limit + 8):
                add(WideRecord(**dict(compound, group_size=2)), window_len=window_len)

            # The line steering against the transmit axis, both sides, at an
            # F-number whose limit stays inside the sine range
            f = rng.randrange(16, 24)
            edge = 512 * f * f // 125
            for difference in (edge, edge + 1):
                sines = [sine] * lines
                sines[rng.randrange(lines)] = sine + difference if sine < 0 else sine - difference
                add(WideRecord(**dict(base, fnumber=f, sines=sines)))

        # Diverging records, valid, then with each source rule broken alone
        for _ in range(3):
            depth = rng.randrange(2100, 8000)
            sine = rng.randrange(-8000, 8000)
            base = dict(lines=lines, sine_tx=sine, step=rng.choice((4, 12, 40)), depth=depth,
                        offset=rng.randrange(-200, 200), fnumber=rng.choice((128, 200, 255)),
                        tx_index=rng.getrandbits(12))
            add(diverging_record(**base))
            add(diverging_record(**dict(base, depth=0)))
            add(diverging_record(**dict(base, depth=-depth)))
            add(diverging_record(**dict(base, offset=80000)))
            for depth in (2047, 2048, 16383, 16384):
                add(diverging_record(**dict(base, depth=depth, offset=0)))

            # Zones that start at or after W, or are empty, are not used
            for bounds, spacing in (((512, 2048, 16384), (3, 3, 3, 8)), ((512, 2048, 2048), (3, 3, 6, 3)),
                                    ((512, 2048, 2040), (3, 3, 3, 3)), ((1024, 2048, 2048), (3, 3, 4, 4))):
                for window_len in (2048, 2056, 16384):
                    add(diverging_record(**base, zone_bound=bounds, spacing=spacing),
                        window_len=window_len)

            # The line steering of a diverging record, both sides, at an
            # F-number whose limit stays inside the sine range
            f = rng.randrange(32, 48)
            edge = 768 * f * f // 625
            for difference in (edge, edge + 1):
                record = diverging_record(**dict(base, fnumber=f))
                record.sines[rng.randrange(lines)] = base["sine_tx"] + difference
                record.cosines = [rounded_down_cosine(value) for value in record.sines]
                add(record)

            # A direction longer than one
            record = diverging_record(**base)
            record.cosines[rng.randrange(lines)] += 2
            add(record)

            # Knot spacing against the source distance: spacing 4 from 128
            # needs |V| >= 4,096 or a zone start of 2,048
            for depth in (4095, 4096):
                add(diverging_record(**dict(base, depth=depth), zone_bound=(128, 16384, 16384),
                                     spacing=(3, 4, 4, 4)))
            for start in (1024, 2048):
                add(diverging_record(**dict(base, depth=1100), zone_bound=(start, 16384, 16384),
                                     spacing=(3, 4, 4, 4)))

        # Random geometry
        for _ in range(16):
            window_len = rng.choice((512, 2048, 8192, 16384))
            pitch = rng.choice((16, 64, 255, 1000, rng.randrange(16, 4096)))
            dead = [rng.random() < 0.1 for _ in range(channels)]
            if rng.random() < 0.5:
                add(diverging_record(lines, rng.randrange(-6000, 6000), rng.choice((2, 10, 30)),
                                     rng.randrange(1024, 16000), rng.randrange(-500, 500),
                                     fnumber=rng.choice((64, 128, 255))),
                    window_len=window_len, pitch=pitch, dead=dead)
            else:
                sine = rng.randrange(-SINE_LIMIT, SINE_LIMIT)
                sines = [max(-SINE_LIMIT, min(SINE_LIMIT, sine + rng.randrange(-300, 301)))
                         for _ in range(lines)]
                add(WideRecord(lines=lines, fnumber=rng.choice((16, 40, 255)), sine_tx=sine,
                               sines=sines), window_len=window_len, pitch=pitch, dead=dead)

        # Both sides of every pass-to-fail edge along the pitch, focused and diverging
        for diverging in (False, True, True):
            window_len = rng.choice((4096, 8192))
            sine = rng.choice((0, 12000, -12000, SINE_LIMIT - 2000))
            if diverging:
                record = diverging_record(lines, sine, rng.choice((20, 40)), rng.randrange(1100, 3000),
                                          fnumber=rng.choice((128, 255)))
            else:
                record = WideRecord(lines=lines, fnumber=rng.choice((8, 16)), sine_tx=sine,
                                    sines=fan(sine, lines, rng.choice((20, 100))))
            data = record.to_bytes()
            results = [first_broken_rule(data, lines, 0, window_len, p, live, channels, False) == 0
                       for p in range(16, 4096, 3)]
            edges = [16 + 3 * p for p in range(len(results) - 1) if results[p] != results[p + 1]]
            for edge in edges[:3]:
                for pitch in range(edge, edge + 4):
                    add(record, window_len=window_len, pitch=pitch)

    # Group spread with the transmit terms at 13 samples and just beyond
    for accepted, rejected in spread_edges(channels, 8192, 128, live):
        add(accepted, window_len=8192, pitch=128)
        add(rejected, window_len=8192, pitch=128)
    return cases


# ============================================================================
# Test
# ============================================================================


def present(dut, case, channels):
    data, lines, index, window_len, pitch, dead, iq = case
    dut.i_raw.value = int.from_bytes(data[:34], "little") | int.from_bytes(data[64:], "little") << 272
    dut.i_line_mode.value = LINE_MODE[lines]
    dut.i_iq_full_rate.value = int(iq)
    dut.i_tx_index.value = index
    dut.i_window_len.value = window_len & 0x7FFF
    dut.i_pitch.value = pitch
    dut.i_dead.value = sum(1 << g for g in range(channels) if dead[g])
    dut.i_start.value = 1


async def result(dut, number, case, channels):
    """Wait for the result of the check started this cycle and compare it and its time."""
    data, lines, index, window_len, pitch, dead, iq = case
    rule = first_broken_rule(data, lines, index, window_len, pitch, dead, channels, iq)
    elapsed = 0
    while True:
        await FallingEdge(dut.i_clk)
        elapsed += 1
        dut.i_start.value = 0
        assert int(dut.o_busy.value), f"case {number}: checker free in cycle s + {elapsed}"
        if int(dut.o_done.value):
            break
        if elapsed == WATCHDOG_CYCLES:
            raise AssertionError(f"case {number}: no result in {WATCHDOG_CYCLES} cycles")
    got = bool(int(dut.o_pass.value))
    assert got == (rule == 0), (
        f"case {number}: design {'accepts' if got else 'rejects'}, rules give "
        f"{'acceptance' if rule == 0 else f'V{rule}'} ({lines} lines, pitch {pitch}, "
        f"length {window_len}, record {data.hex()})"
    )
    expected_time = 472 + channels // 2
    assert elapsed + 1 == expected_time, (
        f"case {number}: check arms its slot after {elapsed + 1} cycles, C is {expected_time}"
    )
    return rule


async def start_clock(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    dut.i_start.value = 0
    dut.i_raw.value = 0
    dut.i_line_mode.value = 1
    dut.i_iq_full_rate.value = 0
    dut.i_tx_index.value = 0
    dut.i_window_len.value = 0
    dut.i_pitch.value = 16
    dut.i_dead.value = 0
    dut.i_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


@cocotb.test()
async def rules(dut):
    """Every wide record is accepted exactly when the rules in Python accept it."""
    channels = int(dut.NUM_CHANNELS.value)
    cases = build_cases(channels, simulation.seed() + 3 * channels)
    await start_clock(dut)

    broken = {}
    for number, case in enumerate(cases):
        present(dut, case, channels)
        rule = await result(dut, number, case, channels)
        broken[rule] = broken.get(rule, 0) + 1
        await FallingEdge(dut.i_clk)

    dut._log.info(f"{len(cases)} cases, by first broken rule (0 accepted): {sorted(broken.items())}")
    for rule in (0, 1, 3, 4, 5, 6, 12, 13, 14, 15, 16, 17, 18, 19, 20):
        assert broken.get(rule, 0) > 0, f"no case reaches V{rule}" if rule else "no case accepted"


@cocotb.test()
async def spread_limit(dut):
    """A diverging 16-line record whose group spread is 13 samples is accepted, and one beyond is not."""
    channels = int(dut.NUM_CHANNELS.value)
    live = [False] * channels
    window_len, pitch = 8192, 128
    edges = spread_edges(channels, window_len, pitch, live)
    assert len(edges) >= 2, f"only {len(edges)} spread edges found"
    await start_clock(dut)

    number = 0
    for accepted, rejected in edges:
        for record, expected in ((accepted, 0), (rejected, 20)):
            case = (record.to_bytes(), 16, 0, window_len, pitch, live, False)
            present(dut, case, channels)
            rule = await result(dut, number, case, channels)
            assert rule == expected, f"case {number}: first broken rule V{rule}"
            number += 1
            await FallingEdge(dut.i_clk)
        inside = group_spread(accepted, window_len, pitch, live, channels)
        beyond = group_spread(rejected, window_len, pitch, live, channels)
        assert inside <= 13 < beyond, (inside, beyond)
        dut._log.info(f"group spread {inside:.4f} accepted, {beyond:.4f} rejected")


@cocotb.test()
async def resets(dut):
    """A reset abandons the check in flight and a check may start in the first cycle after it."""
    channels = int(dut.NUM_CHANNELS.value)
    rng = random.Random(simulation.seed() + 11 * channels)
    cases = build_cases(channels, simulation.seed() + 5 * channels)
    await start_clock(dut)
    length = 472 + channels // 2
    for number in range(6):
        first, second = rng.sample(cases, 2)
        present(dut, first, channels)
        await FallingEdge(dut.i_clk)
        dut.i_start.value = 0
        for _ in range(rng.choice((0, 1, length // 2, length - 4, length - 3))):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        await FallingEdge(dut.i_clk)
        assert not int(dut.o_done.value), f"pair {number}: result during reset"
        dut.i_rst_n.value = 1
        present(dut, second, channels)
        await result(dut, number, second, channels)
        await FallingEdge(dut.i_clk)


@cocotb.test()
async def tx_index_width(dut):
    """A set bit above bit 11 of tx_index breaks V1 of an otherwise valid wide record."""
    channels = int(dut.NUM_CHANNELS.value)
    live = [False] * channels
    await start_clock(dut)

    number = 0
    for lines in (8, 16):
        for field, rule in ((0x0001, 0), (0x2001, 1), (0x1001, 1), (0x8001, 1)):
            record = WideRecord(lines=lines, tx_index=field, sine_tx=1000, sines=fan(1000, lines, 10))
            case = (record.to_bytes(), lines, 1, 2048, 16, live, False)
            assert first_broken_rule(*case[:-1], channels, False) == rule, (lines, hex(field))
            present(dut, case, channels)
            assert await result(dut, number, case, channels) == rule
            number += 1
            await FallingEdge(dut.i_clk)


# ============================================================================
# Runner
# ============================================================================

BUILDS = {
    "n64": {"NUM_CHANNELS": 64},
    "n128": {"NUM_CHANNELS": 128},
}


@pytest.mark.parametrize("build", BUILDS)
def test_record_check_wide(build):
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "control" / "gmb_record_multiplier.sv",
        simulation.RTL / "control" / "gmb_record_line_unit.sv",
        simulation.RTL / "control" / "gmb_record_wide_fields.sv",
        simulation.RTL / "control" / "gmb_record_check_wide.sv",
    ]
    runner = simulation.build(
        TOPLEVEL, sources, name=f"record_check_wide_{build}", parameters=BUILDS[build]
    )
    simulation.run(runner, TOPLEVEL, "test_record_check_wide",
                   testcase=["rules", "spread_limit", "resets", "tx_index_width"])
