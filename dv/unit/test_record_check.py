# ============================================================================
# test_record_check.py  Record validation against the rules in Python
# ============================================================================

import math
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import simulation

TOPLEVEL = "gmb_record_check"
WATCHDOG_CYCLES = 4000
SINE_LIMIT = 23170
ZMIN = {3: 0, 4: 128, 5: 512, 6: 2048, 7: 8192, 8: 16384}


# ============================================================================
# Reference rules
# ============================================================================


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Record:
    """The record fields the rules read, packed as the frame table holds them."""

    def __init__(self, tx_index=0, mode=0, fnumber=16, sine_tx=0, sines=None, cosines=None,
                 zone_bound=(0, 0, 0), spacing=(3, 3, 3, 3)):
        self.tx_index = tx_index
        self.mode = mode
        self.fnumber = fnumber
        self.sine_tx = sine_tx
        self.sines = list(sines if sines is not None else [sine_tx] * 4)
        self.cosines = list(cosines if cosines is not None else [cosine(s) for s in self.sines])
        self.zone_bound = list(zone_bound)
        self.spacing = list(spacing)

    def to_bytes(self):
        data = bytearray(64)
        data[0:2] = (self.tx_index & 0xFFFF).to_bytes(2, "little")
        data[2] = self.mode & 0xFF
        data[3] = self.fnumber & 0xFF
        data[4:6] = (self.sine_tx & 0xFFFF).to_bytes(2, "little")
        for line in range(4):
            data[8 + 2 * line:10 + 2 * line] = (self.sines[line] & 0xFFFF).to_bytes(2, "little")
            data[16 + 2 * line:18 + 2 * line] = (self.cosines[line] & 0xFFFF).to_bytes(2, "little")
        for zone in range(3):
            data[24 + 2 * zone:26 + 2 * zone] = (self.zone_bound[zone] & 0xFFFF).to_bytes(2, "little")
        for zone in range(4):
            data[30 + zone] = self.spacing[zone] & 0xFF
        return bytes(data)


def cosine(sine):
    return min(32767, round(math.sqrt(max(0, (1 << 30) - sine * sine))))


def aperture_edge(fnumber, window_len, pitch, dead, channels):
    """Xm of rules V9 and V10, None when no live channel lies inside the aperture."""
    length = window_len & 0x7FF8
    inside = [abs((2 * g - channels + 1) * pitch) for g in range(channels)
              if not dead[g] and fnumber * abs((2 * g - channels + 1) * pitch) < 256 * (length - 1)]
    return max(inside) if inside else None


def check_time(data, window_len, pitch, dead, channels):
    """Check time C of the check schedule, from the record fields whether valid or not."""
    fnumber = data[3]
    s4 = max(abs(signed16(data[8 + 2 * line] | data[9 + 2 * line] << 8)) for line in range(4))
    if aperture_edge(fnumber, window_len, pitch, dead, channels) is None:
        return 188 + channels // 2
    if s4 * fnumber > 1 << 18:
        return 468 + channels // 2
    return 472 + channels // 2


def validate(data, expected_index, window_len, pitch, dead, channels):
    """Rules V1 to V10 and V21 of the record validation, from the byte image."""
    return first_broken_rule(data, expected_index, window_len, pitch, dead, channels) == 0


def first_broken_rule(data, expected_index, window_len, pitch, dead, channels):
    """Number n of the first rule Vn that the record breaks, 0 when it holds all eleven."""

    def u16(offset):
        return data[offset] | data[offset + 1] << 8

    tx_index = u16(0)
    fnumber = data[3]
    sine_tx = signed16(u16(4))
    sines = [signed16(u16(8 + 2 * line)) for line in range(4)]
    cosines = [signed16(u16(16 + 2 * line)) for line in range(4)]
    zone_bound = [u16(24 + 2 * zone) for zone in range(3)]
    spacing = [data[30 + zone] for zone in range(4)]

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

    # Delay range and four-line spread over the dynamic aperture
    geometric = geometric_rule(fnumber, sine_tx, sines, window_len, pitch, dead, channels)
    if geometric:
        return geometric

    # Line offsets, with or without an aperture
    dtx = max(abs(s - sine_tx) for s in sines)
    return 0 if 25 * dtx <= 256 * fnumber * fnumber else 21


def geometric_rule(fnumber, sine_tx, sines, window_len, pitch, dead, channels):
    """9 or 10 when the record breaks V9 or V10, 0 when both hold."""
    xm = aperture_edge(fnumber, window_len, pitch, dead, channels)
    if xm is None:
        return 0
    f = fnumber
    s5 = max(abs(s) for s in sines + [sine_tx])
    s4 = max(abs(s) for s in sines)
    dsig = max(sines) - min(sines)
    if xm * s5 > 496 << 20:
        return 9
    if xm * xm * ((f * f << 13) + (1 << 19) + 4 * f * s5) > (126976 + f * xm) ** 2 << 13:
        return 9
    if s4 * f <= 1 << 18:
        spread_holds = (dsig * xm) ** 2 <= 207 * 207 * 16 * ((1 << 30) - s4 * s4)
    else:
        spread_holds = ((dsig * xm) ** 2 * f * f <=
                        207 * 207 * (1 << 19) * ((f * f << 15) + (1 << 21) - 16 * s4 * f))
    return 0 if spread_holds else 10


# ============================================================================
# Cases
# ============================================================================


def valid_zones(rng):
    """A zone table obeying V5 to V8."""
    while True:
        spacing = [3] + sorted(rng.randrange(3, 9) for _ in range(3))
        bounds = []
        start = 0
        ok = True
        for zone in range(1, 4):
            step = 1 << max(spacing[zone - 1], spacing[zone])
            low = max(start, ZMIN[spacing[zone]])
            low = -(-low // step) * step
            if low > 16384:
                ok = False
                break
            high = min(16384, low + 4 * step)
            start = rng.randrange(low, high + 1, step)
            bounds.append(start)
        if ok:
            return bounds, spacing


def geometry(rng, channels):
    pitch = rng.choice((16, 17, 64, 255, 1000, 4095, rng.randrange(16, 4096)))
    window_len = rng.choice((256, 512, 2048, 8192, 16384, rng.randrange(256, 16385)))
    dead = [rng.random() < 0.1 for _ in range(channels)]
    if rng.random() < 0.2:
        edge = rng.randrange(1, channels // 2)
        for g in list(range(edge)) + list(range(channels - edge, channels)):
            dead[g] = True
    return window_len, pitch, dead


def build_cases(channels, seed):
    rng = random.Random(seed)
    cases = []

    def add(record, index=None, window_len=2048, pitch=16, dead=None):
        cases.append((record.to_bytes(), record.tx_index if index is None else index, window_len,
                      pitch, dead or [False] * channels))

    # Field rules, each broken alone from a valid record
    for _ in range(6):
        bounds, spacing = valid_zones(rng)
        sine = rng.randrange(-SINE_LIMIT, SINE_LIMIT + 1)
        base = dict(tx_index=rng.getrandbits(12), fnumber=rng.randrange(8, 256), sine_tx=sine,
                    zone_bound=bounds, spacing=spacing, mode=rng.getrandbits(3))
        add(Record(**base))
        add(Record(**base), index=(base["tx_index"] + 1) % 4096)
        add(Record(**dict(base, sine_tx=SINE_LIMIT)))
        add(Record(**dict(base, sine_tx=-SINE_LIMIT - 1)))
        add(Record(**dict(base, fnumber=7)))
        add(Record(**dict(base, fnumber=8)))
        bad_cosines = [cosine(sine)] * 4
        bad_cosines[rng.randrange(4)] += rng.choice((-200, 200, 40))
        add(Record(**base, cosines=bad_cosines))
        add(Record(**dict(base, spacing=[3, 9] + spacing[2:])))
        add(Record(**dict(base, zone_bound=[bounds[1] + 8, bounds[1], bounds[2]])))
        add(Record(**dict(base, zone_bound=bounds[:2] + [16392])))
        add(Record(**dict(base, zone_bound=[bounds[0] + 8] + bounds[1:])))
        add(Record(**dict(base, spacing=[4] + spacing[1:])))
        add(Record(**dict(base, zone_bound=[0x8000 | bounds[0]] + bounds[1:])))
        other = sine + (1 if sine < SINE_LIMIT else -1)
        add(Record(**base, sines=[sine, sine, other, sine]))

    # Zone start minimum (V8) broken alone, one spacing below ZMIN and at it.
    # Zone j and the zones after it take spacing s, the zones before it 3.
    for s in range(4, 9):
        zone = 1 + s % 3
        spacing = [3] * zone + [s] * (4 - zone)
        for start, accepted in ((ZMIN[s] - (1 << s), False), (ZMIN[s], True)):
            bounds = [0] * (zone - 1) + [start] * (4 - zone)
            record = Record(tx_index=s, fnumber=16, zone_bound=bounds, spacing=spacing)
            assert validate(record.to_bytes(), s, 2048, 16, [False] * channels,
                            channels) == accepted, (s, zone, start)
            add(record)

    # Random geometry
    for _ in range(40):
        window_len, pitch, dead = geometry(rng, channels)
        sine = rng.randrange(-SINE_LIMIT, SINE_LIMIT + 1)
        sines = [max(-32768, min(32767, sine + rng.randrange(-700, 701))) for _ in range(4)]
        add(Record(tx_index=rng.getrandbits(12), fnumber=rng.choice((8, 9, 16, 40, 255)),
                   sine_tx=sine, sines=sines), window_len=window_len, pitch=pitch, dead=dead)

    # Both sides of every pass-to-fail edge along the pitch
    for _ in range(6):
        window_len = rng.choice((4096, 16384))
        fnumber = rng.choice((8, 10, 12))
        sine = rng.choice((0, SINE_LIMIT, -SINE_LIMIT, rng.randrange(-SINE_LIMIT, SINE_LIMIT)))
        sines = [sine, sine - 300, sine + 200, sine]
        dead = [rng.random() < 0.05 for _ in range(channels)]
        record = Record(fnumber=fnumber, sine_tx=sine, sines=sines)
        data = record.to_bytes()
        results = [validate(data, 0, window_len, p, dead, channels) for p in range(16, 4096)]
        edges = [p + 16 for p in range(len(results) - 1) if results[p] != results[p + 1]]
        for edge in edges[:4]:
            for pitch in (edge, edge + 1):
                add(record, window_len=window_len, pitch=pitch, dead=dead)

    # Both sides of the four-line spread limit along the sine difference.
    # F-numbers from 1.5 keep V21 looser than V10 in most draws, so the
    # edges found are mostly those of the spread limit.
    for _ in range(8):
        fnumber = rng.choice((24, 32, 48, 64, 128))
        base_sine = rng.choice((SINE_LIMIT, 16000, 8000, 2000, 32767))
        pitch = rng.choice((16, 40, 120, 400))
        window_len = rng.choice((2048, 16384))
        dead = [False] * channels
        sine_tx = min(base_sine, SINE_LIMIT)

        def spread_record(difference):
            return Record(fnumber=fnumber, sine_tx=sine_tx,
                          sines=[base_sine, base_sine - difference, base_sine, base_sine])

        results = [validate(spread_record(d).to_bytes(), 0, window_len, pitch, dead, channels)
                   for d in range(0, 2 * base_sine + 1, 1)]
        edges = [d for d in range(len(results) - 1) if results[d] != results[d + 1]]
        for edge in edges[:2]:
            for difference in (edge, edge + 1):
                add(spread_record(difference), window_len=window_len, pitch=pitch, dead=dead)
    return cases


def offset_rule_cases(channels):
    """Records at the V21 limit and one unit beyond it, each with its expected first broken rule.

    The line that sets Dtx is each of lines 0 to 3 in turn, on either side of
    sine_tx. Unless given, the other lines lie one unit inside the limit on
    the far side, so the rule must take the largest distance and not the
    first or the span of the lines.
    """
    live = [False] * channels
    dead = [True] * channels
    cases = []

    def add(fnumber, sine_tx, limit, line, side, beyond, window_len=2048, pitch=16, lit=live,
            others=None):
        sines = [sine_tx - side * (limit - 1 if others is None else others)] * 4
        sines[line] = sine_tx + side * (limit + beyond)
        record = Record(tx_index=line, fnumber=fnumber, sine_tx=sine_tx, sines=sines)
        case = (record.to_bytes(), line, window_len, pitch, lit)
        cases.append((case, 21 if beyond else 0))

    # F-number 0.625 (25 * 1024 == 256 * 10^2) and 0.5 (25 * 655 just below 256 * 8^2)
    for fnumber, sine_tx, limit in ((10, 0, 1024), (10, -12000, 1024), (8, SINE_LIMIT, 655),
                                    (8, -SINE_LIMIT, 655)):
        for line in range(4):
            for side in (1, -1):
                for beyond in (0, 1):
                    add(fnumber, sine_tx, limit, line, side, beyond)

    # F-number 2.5 with S4 * F above 2^18, in a narrow aperture that V10 admits
    for line in range(4):
        for side in (1, -1):
            for beyond in (0, 1):
                add(40, side * 16000, 16384, line, side, beyond, window_len=256, pitch=400,
                    others=0)

    # No aperture, every channel dead or every channel beyond the edge
    for line in range(4):
        for beyond in (0, 1):
            add(10, 5000, 1024, line, (1, -1)[line % 2], beyond, lit=dead)
            add(16, 0, 2621, line, (-1, 1)[line % 2], beyond, window_len=256, pitch=4095)

    # Line sines at the far ends of the field, Dtx 55938 in 16 bits
    for fnumber, beyond in ((74, 0), (73, 1)):
        record = Record(tx_index=9, fnumber=fnumber, sine_tx=SINE_LIMIT,
                        sines=[0, -32768, SINE_LIMIT, 32767])
        cases.append(((record.to_bytes(), 9, 2048, 16, dead), 21 if beyond else 0))
        record = Record(tx_index=9, fnumber=fnumber, sine_tx=-SINE_LIMIT,
                        sines=[-32768, 0, 32767, -SINE_LIMIT])
        cases.append(((record.to_bytes(), 9, 2048, 16, dead), 21 if beyond else 0))

    for case, rule in cases:
        assert first_broken_rule(*case, channels) == rule, (case[0].hex(), rule)
    return [case for case, _ in cases]


def check_time_cases(channels):
    """One record for each row of the check time table."""
    live = [False] * channels
    unlit = [True] * channels
    return [
        (Record(tx_index=1, fnumber=16).to_bytes(), 1, 2048, 16, unlit),
        (Record(tx_index=2, fnumber=32, sine_tx=16384).to_bytes(), 2, 2048, 16, live),
        (Record(tx_index=3, fnumber=16, sine_tx=16384).to_bytes(), 3, 2048, 16, live),
    ]


# ============================================================================
# Test
# ============================================================================


def present(dut, case, channels):
    data, index, window_len, pitch, dead = case
    dut.i_raw.value = int.from_bytes(data[:34], "little")
    dut.i_tx_index.value = index
    dut.i_window_len.value = window_len & 0x7FFF
    dut.i_pitch.value = pitch
    dut.i_dead.value = sum(1 << g for g in range(channels) if dead[g])
    dut.i_start.value = 1


async def result(dut, number, case, channels):
    """Wait for the result of the check started this cycle, compare it and its check time."""
    data, index, window_len, pitch, dead = case
    expected = validate(data, index, window_len, pitch, dead, channels)
    expected_time = check_time(data, window_len, pitch, dead, channels)

    # Cycles after the start cycle s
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
    assert got == expected, (
        f"case {number}: design {'accepts' if got else 'rejects'}, rules "
        f"{'accept' if expected else 'reject'} (pitch {pitch}, length {window_len}, "
        f"record {data[:34].hex()})"
    )

    # The sequencer arms the slot on the edge that ends the o_done cycle, and
    # the next check may start in the cycle after it. A check started in
    # cycle s therefore arms in cycle s + elapsed + 1, which is s + C.
    measured = elapsed + 1
    assert measured == expected_time, (
        f"case {number}: check arms its slot after {measured} cycles, C is {expected_time} "
        f"(pitch {pitch}, length {window_len}, record {data[:34].hex()})"
    )
    return expected, measured


async def start_clock(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    dut.i_start.value = 0
    dut.i_raw.value = 0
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
    """Every case is accepted exactly when the rules in Python accept it."""
    channels = int(dut.NUM_CHANNELS.value)
    cases = build_cases(channels, simulation.seed() + channels) + check_time_cases(channels)
    await start_clock(dut)

    # Each check starts in the cycle in which the one before arms its slot
    accepted = 0
    times = {188 + channels // 2: 0, 468 + channels // 2: 0, 472 + channels // 2: 0}
    rejected_by = {rule: 0 for rule in list(range(1, 11)) + [21]}
    for number, case in enumerate(cases):
        present(dut, case, channels)
        expected, measured = await result(dut, number, case, channels)
        accepted += expected
        times[measured] += 1
        if not expected:
            rejected_by[first_broken_rule(*case, channels)] += 1
        await FallingEdge(dut.i_clk)

    dut._log.info(f"{len(cases)} cases, {accepted} accepted, checks by check time C: {times}")
    assert all(times.values()), f"a row of the check time table has no case: {times}"

    # Rejections by the first rule broken, as cover point C12 counts them
    for rule, count in rejected_by.items():
        dut._log.info("cover %s: %d", f"C12 record rejected by V{rule}", count)

    # Both outcomes must appear, or the cases prove little
    assert 0 < accepted < len(cases), f"{accepted} of {len(cases)} accepted"


@cocotb.test()
async def offset_rule(dut):
    """Records at the V21 limit pass and one unit beyond fail, in the check time of the table."""
    channels = int(dut.NUM_CHANNELS.value)
    cases = offset_rule_cases(channels)
    await start_clock(dut)

    times = {}
    for number, case in enumerate(cases):
        present(dut, case, channels)
        _, measured = await result(dut, number, case, channels)
        times[measured] = times.get(measured, 0) + 1
        await FallingEdge(dut.i_clk)
    dut._log.info(f"{len(cases)} cases, checks by check time C: {times}")


def reset_pairs(channels, seed):
    """Pairs of an abandoned check and the check after the reset, of opposite outcome."""
    rng = random.Random(seed)
    live = [False] * channels
    dead = [True] * channels
    steep = dict(fnumber=8, sine_tx=SINE_LIMIT, sines=[SINE_LIMIT] * 4)

    # Deep aperture failing V9 against no channel inside the aperture
    wide = (Record(**steep).to_bytes(), 0, 16384, 4095, live)
    narrow = (Record(**dict(steep, fnumber=255)).to_bytes(), 0, 256, 4095, live)
    unlit = (Record(**steep).to_bytes(), 0, 16384, 4095, dead)
    pairs = [(wide, narrow), (narrow, wide), (wide, unlit), (unlit, wide)]
    for first, second in pairs:
        assert validate(*first, channels) != validate(*second, channels)

    # Random cases of opposite outcome
    cases = build_cases(channels, seed)
    outcome = [validate(*case, channels) for case in cases]
    for _ in range(6):
        first = rng.randrange(len(cases))
        others = [n for n in range(len(cases)) if outcome[n] != outcome[first]]
        pairs.append((cases[first], cases[rng.choice(others)]))
    return pairs, rng


@cocotb.test()
async def resets(dut):
    """A reset abandons the check in flight and a check may start in the first cycle after it."""
    channels = int(dut.NUM_CHANNELS.value)
    pairs, rng = reset_pairs(channels, simulation.seed() + 7 * channels)
    await start_clock(dut)

    number = 0
    for abandoned, following in pairs:
        # Full length of the abandoned check
        present(dut, abandoned, channels)
        _, length = await result(dut, number, abandoned, channels)
        number += 1
        await FallingEdge(dut.i_clk)

        # Reset from cycle s + 1 + offset, at the start, in the middle and in
        # the last two cycles before o_done
        offsets = sorted({0, 1, length - 4, length - 3, rng.randrange(length - 2)})
        for offset in (o for o in offsets if o >= 0):
            present(dut, abandoned, channels)
            await FallingEdge(dut.i_clk)
            dut.i_start.value = 0
            for _ in range(offset):
                await FallingEdge(dut.i_clk)
            dut.i_rst_n.value = 0
            for _ in range(rng.choice((1, 1, 2, 5))):
                await FallingEdge(dut.i_clk)
                assert not int(dut.o_done.value), f"case {number}: result during reset"
            dut.i_rst_n.value = 1

            # The check after the reset starts in its first cycle
            present(dut, following, channels)
            await result(dut, number, following, channels)
            number += 1
            await FallingEdge(dut.i_clk)

    dut._log.info(f"{len(pairs)} pairs, {number} checks")


@cocotb.test()
async def tx_index_width(dut):
    """A set bit above bit 11 of tx_index breaks V1 of an otherwise valid record."""
    channels = int(dut.NUM_CHANNELS.value)
    live = [False] * channels
    await start_clock(dut)

    number = 0
    for field, accepted in ((0x0001, True), (0x1001, False), (0x8001, False)):
        case = (Record(tx_index=field, fnumber=16).to_bytes(), 1, 2048, 16, live)
        assert first_broken_rule(*case, channels) == (0 if accepted else 1), hex(field)
        present(dut, case, channels)
        expected, _ = await result(dut, number, case, channels)
        assert expected == accepted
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
def test_record_check(build):
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "control" / "gmb_record_multiplier.sv",
        simulation.RTL / "control" / "gmb_record_check.sv",
    ]
    runner = simulation.build(
        TOPLEVEL, sources, name=f"record_check_{build}", parameters=BUILDS[build]
    )
    simulation.run(runner, TOPLEVEL, "test_record_check",
                   testcase=["rules", "offset_rule", "resets", "tx_index_width"])
