# ============================================================================
# test_sequencer_wide.py  Record fetch and binding of 8- and 16-line banks
# ============================================================================

import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import simulation
from test_record_check_wide import WideRecord, diverging_record, first_broken_rule
from test_sequencer import CHANNELS, CHECK_CYCLES, PITCH, SLVERR, TABLE_BASE, TX_PER_FRAME, WINDOW_LEN
from test_sequencer import Env, Memory, good_record

TOPLEVEL = "gmb_sequencer"
LINES = {0: 4, 1: 8, 2: 16}


# ============================================================================
# Memory and environment
# ============================================================================


class WideMemory(Memory):
    """Frame tables answering four-beat and eight-beat record bursts."""

    def __init__(self, dut, rng):
        super().__init__(dut, rng)
        self.lengths = []

    async def run(self):
        dut = self.dut
        dut.i_axi_arready.value = 0
        dut.i_axi_rvalid.value = 0
        cycle = 0
        beats = []
        while True:
            await FallingEdge(dut.i_clk)
            cycle += 1
            ready = self.rng.random() < 0.7
            dut.i_axi_arready.value = ready
            if ready and int(dut.o_axi_arvalid.value):
                address = int(dut.o_axi_araddr.value)
                length = int(dut.o_axi_arlen.value)
                assert length in (3, 7), f"burst of {length + 1} beats"
                assert int(dut.o_axi_arsize.value) == 4 and int(dut.o_axi_arburst.value) == 1
                assert address // 4096 == (address + 16 * length + 15) // 4096, "burst crosses 4 KB"
                ident = int(dut.o_axi_arid.value)
                outstanding = [item[1] for item in self.queue] + [beat[0] for beat in beats[:1]]
                assert ident not in outstanding, f"arid {ident} reused while its burst is outstanding"
                self.requests.append(address)
                self.lengths.append(length + 1)
                due = cycle + self.latency.get(address, self.rng.randrange(4, 40))
                self.queue.append((due, ident, address, length + 1))

            dut.i_axi_rvalid.value = 0
            if not beats:
                due = [item for k, item in enumerate(self.queue) if item[0] <= cycle
                       and all(other[1] != item[1] for other in self.queue[:k])]
                if due:
                    item = due[0]
                    self.queue.remove(item)
                    _, ident, address, count = item
                    data = self.records.get(address, bytes(16 * count)).ljust(16 * count, b"\0")
                    resp = SLVERR if address in self.errors else 0
                    beats = [(ident, data[16 * k:16 * k + 16], resp, k == count - 1)
                             for k in range(count)]
            if beats and self.rng.random() < 0.8:
                ident, chunk, resp, last = beats.pop(0)
                dut.i_axi_rvalid.value = 1
                dut.i_axi_rid.value = ident
                dut.i_axi_rdata.value = int.from_bytes(chunk, "little")
                dut.i_axi_rresp.value = resp
                dut.i_axi_rlast.value = int(last)


class WideEnv(Env):
    def __init__(self, dut, line_modes, bases=TABLE_BASE):
        super().__init__(dut)
        self.memory = WideMemory(dut, self.rng)
        self.line_modes = list(line_modes)
        self.bases = list(bases)

    async def start(self):
        dut = self.dut
        for bank in range(2):
            dut.i_line_mode[bank].value = self.line_modes[bank]
            dut.i_iq_full_rate[bank].value = 0
        await super().start()
        for bank in range(2):
            dut.i_frame_table[bank].value = self.bases[bank]

    def address(self, bank, tx_index):
        stride = 64 if self.line_modes[bank] == 0 else 128
        return self.bases[bank] + stride * tx_index


def extension_fields(value, lines):
    """Fields of o_bind_extension, packed as record_extension_t declares them."""
    bits = int(value)
    width = 2 + 1 + 1 + 4 + 3 + 32 + 32 + 2 * 12 * 16
    fields = {}
    position = width
    for name, size in (("line_mode", 2), ("diverging", 1), ("compound", 1), ("group_size", 4),
                       ("position", 3), ("source_x", 32), ("source_z", 32), ("sine", 192),
                       ("cosine", 192)):
        position -= size
        fields[name] = bits >> position & ((1 << size) - 1)
    for name in ("sine", "cosine"):
        words = [fields[name] >> (16 * k) & 0xFFFF for k in range(12)]
        fields[name] = [w - 0x10000 if w & 0x8000 else w for w in words]
    for name in ("source_x", "source_z"):
        fields[name] -= 1 << 32 if fields[name] >> 31 else 0
    return fields


def base_sines(value):
    """Line sines 0 to 3 of o_bind_record."""
    bits = int(value) >> (228 - 12 - 1 - 2 - 8 - 16 - 64)
    words = [bits >> (16 * k) & 0xFFFF for k in range(4)]
    return [w - 0x10000 if w & 0x8000 else w for w in words]


def expected_extension(record, mode):
    """The normalized fields of section 16.5.2 of the record of a bank of line mode mode."""
    lines = LINES[mode]
    diverging = mode != 0 and bool(record.mode & 8)
    compound = mode != 0 and bool(record.mode & 16)
    sines = [record.sines[l] if l < lines else 0 for l in range(4, 16)]
    cosines = [record.cosines[l] if l < lines else 0 for l in range(4, 16)]
    return {
        "line_mode": mode,
        "diverging": int(diverging),
        "compound": int(compound),
        "group_size": record.group_size & 0xF if compound else 1,
        "position": record.position & 0x7 if compound else 0,
        "source_x": record.source[0] if diverging else 0,
        "source_z": record.source[1] if diverging else 0,
        "sine": sines,
        "cosine": cosines,
    }


def wide_good(rng, lines, tx_index):
    record = diverging_record(lines, rng.randrange(-4000, 4000), 10, rng.randrange(2100, 4000),
                              rng.randrange(-100, 100), fnumber=200, tx_index=tx_index)
    if rng.random() < 0.5:
        record.mode |= 16
        record.group_size = 3
        record.position = tx_index % 3
    return record


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def wide_fetch_and_bind(dut):
    """Records of a 16-line bank are read as eight beats at a 128-byte stride and bound with
    every wide field as the record gives it."""
    env = WideEnv(dut, (2, 2))
    await env.start()
    rng = env.rng
    records = {}
    for t in range(TX_PER_FRAME):
        records[t] = wide_good(rng, 16, t)
        env.memory.put(env.address(0, t), records[t])

    slot = None
    for t in range(TX_PER_FRAME):
        await env.accept(t)
        await env.wait(CHECK_CYCLES)
        result = await env.deadline()
        expected = first_broken_rule(records[t].to_bytes(), 16, t, WINDOW_LEN, PITCH,
                                     [False] * CHANNELS, CHANNELS, False)
        assert result["valid"] and result["ready"], f"transmit {t} not ready"
        assert result["reject"] == (expected != 0), f"transmit {t}: reject {result['reject']}, V{expected}"
        fields = extension_fields(dut.o_bind_extension.value, 16)
        assert fields == expected_extension(records[t], 2), f"transmit {t}: {fields}"
        assert base_sines(result["record"]) == records[t].sines[:4], f"transmit {t}: lines 0 to 3"
        if slot is not None:
            await env.release(slot)
        slot = result["slot"]
    assert all(length == 8 for length in env.memory.lengths), env.memory.lengths
    requests = env.take_requests()
    assert requests[:4] == [env.address(0, t) for t in (0, 1, 2, 3)], [hex(r) for r in requests]
    assert set(requests) <= {env.address(0, t) for t in range(TX_PER_FRAME)}


@cocotb.test()
async def mode_change_at_frame_start(dut):
    """A prefetch across the frame start reads with the line mode of the committed bank, and
    the four-line records of the old bank keep their four beats and released fields."""
    env = WideEnv(dut, (0, 1))
    await env.start()
    rng = env.rng
    four = {t: good_record(rng, t) for t in range(TX_PER_FRAME)}
    eight = {t: wide_good(rng, 8, t) for t in range(TX_PER_FRAME)}
    for t in range(TX_PER_FRAME):
        env.memory.put(env.address(0, t), four[t])
        env.memory.put(env.address(1, t), eight[t])

    await env.accept(2)
    await env.wait(CHECK_CYCLES)
    result = await env.deadline()
    assert result["ready"] and not result["reject"]
    assert extension_fields(dut.o_bind_extension.value, 4) == expected_extension(four[2], 0)
    await env.release(result["slot"])

    # Commit of the 8-line bank before the last transmit: records 0 and 1 of
    # the next frame come from bank 1 as eight beats
    env.commit = 1
    env.drive_bank()
    env.take_requests()
    env.memory.lengths.clear()
    await env.accept(3)
    await env.wait(CHECK_CYCLES)
    requests = env.take_requests()
    assert requests == [env.address(1, 0), env.address(1, 1)], [hex(r) for r in requests]
    assert env.memory.lengths == [8, 8], env.memory.lengths
    result = await env.deadline()
    assert result["ready"] and not result["reject"]
    await env.release(result["slot"])

    await env.accept(0, swap=True)
    await env.wait(CHECK_CYCLES)
    result = await env.deadline()
    expected = first_broken_rule(eight[0].to_bytes(), 8, 0, WINDOW_LEN, PITCH, [False] * CHANNELS,
                                 CHANNELS, False)
    assert result["ready"] and result["reject"] == (expected != 0)
    assert extension_fields(dut.o_bind_extension.value, 8) == expected_extension(eight[0], 1)


async def check_unread(dut, modes, bases):
    env = WideEnv(dut, modes, bases)
    await env.start()
    for t in range(TX_PER_FRAME):
        env.memory.put(env.address(0, t), wide_good(env.rng, 16, t))
    for t in (0, 1):
        await env.accept(t)
        await env.wait(200)
        result = await env.deadline()
        assert result["valid"] and result["ready"] and result["reject"], f"modes {modes}: {result}"
        assert not result["bus_error"]
    assert env.take_requests() == [], "a record of a rejected bank was read"


@cocotb.test()
async def line_mode_three(dut):
    """Line mode 3 rejects every record of the bank without a read."""
    await check_unread(dut, (3, 3), TABLE_BASE)


@cocotb.test()
async def base_bit_six(dut):
    """A wide bank whose frame-table base has bit 6 set rejects every record without a read."""
    await check_unread(dut, (2, 2), (TABLE_BASE[0] + 64, TABLE_BASE[1]))


@cocotb.test()
async def lines_beyond_hardware(dut):
    """A bank with more lines than MAX_LINES has every record rejected without a read."""
    max_lines = int(dut.MAX_LINES.value)
    env = WideEnv(dut, (2, 1))
    await env.start()
    for t in range(TX_PER_FRAME):
        env.memory.put(env.address(0, t), wide_good(env.rng, 16, t))
    await env.accept(0)
    await env.wait(CHECK_CYCLES)
    result = await env.deadline()
    assert result["ready"]
    if max_lines < 16:
        assert result["reject"] and env.take_requests() == []
    else:
        assert env.take_requests() == [env.address(0, t) for t in (0, 1, 2)]


# ============================================================================
# Runner
# ============================================================================

BUILDS = {
    "lines16": {"NUM_CHANNELS": CHANNELS},
    "lines8": {"NUM_CHANNELS": CHANNELS, "MAX_LINES": 8},
}
TESTS = {
    "lines16": ["wide_fetch_and_bind", "mode_change_at_frame_start", "line_mode_three",
                "base_bit_six", "lines_beyond_hardware"],
    "lines8": ["lines_beyond_hardware"],
}


@pytest.mark.parametrize("build", BUILDS)
def test_sequencer_wide(build):
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "control" / "gmb_record_multiplier.sv",
        simulation.RTL / "control" / "gmb_record_check.sv",
        simulation.RTL / "control" / "gmb_record_line_unit.sv",
        simulation.RTL / "control" / "gmb_record_wide_fields.sv",
        simulation.RTL / "control" / "gmb_record_check_wide.sv",
        simulation.RTL / "control" / "gmb_sequencer.sv",
    ]
    runner = simulation.build(
        TOPLEVEL, sources, name=f"sequencer_wide_{build}", parameters=BUILDS[build]
    )
    simulation.run(runner, TOPLEVEL, "test_sequencer_wide", testcase=TESTS[build])
