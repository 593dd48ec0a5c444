# ============================================================================
# test_sequencer.py  Record fetch, prefetch, binding and skip reasons
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import simulation
from test_record_check import Record, validate

TOPLEVEL = "gmb_sequencer"
CHANNELS = 64
TABLE_BASE = (0x0000_1000, 0x0000_8000)
TX_PER_FRAME = 4
WINDOW_LEN = 2048
PITCH = 16
CHECK_CYCLES = 3000
SLVERR = 2


def decode(data):
    """Record fields as the window control sees them."""

    def s16(offset):
        value = data[offset] | data[offset + 1] << 8
        return value - 0x10000 if value & 0x8000 else value

    return {
        "tx_index": (data[0] | data[1] << 8) & 0xFFF,
        "overlap": data[2] & 1,
        "shape": data[2] >> 1 & 3,
        "fnumber": data[3],
        "sine_tx": s16(4),
        "sine": [s16(8 + 2 * line) for line in range(4)],
    }


# ============================================================================
# Memory and environment
# ============================================================================


class Memory:
    """Frame tables of both banks, answering each record burst after a delay."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.records = {}
        self.errors = set()
        self.latency = {}
        self.requests = []
        self.queue = []

    def put(self, address, record):
        self.records[address] = record.to_bytes()

    async def run(self):
        """One cycle per pass: both handshakes are decided at the falling edge."""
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
                assert int(dut.o_axi_arlen.value) == 3, "burst is not four beats"
                assert int(dut.o_axi_arsize.value) == 4, "beats are not 16 bytes"
                assert int(dut.o_axi_arburst.value) == 1, "burst is not INCR"
                assert int(dut.o_axi_arcache.value) == 0b0011, "arcache"
                assert int(dut.o_axi_arprot.value) == 0 and int(dut.o_axi_arlock.value) == 0
                ident = int(dut.o_axi_arid.value)
                outstanding = [item[1] for item in self.queue] + [beat[0] for beat in beats[:1]]
                assert ident not in outstanding, f"arid {ident} reused while its burst is outstanding"
                self.requests.append(address)
                due = cycle + self.latency.get(address, self.rng.randrange(4, 40))
                self.queue.append((due, ident, address))

            dut.i_axi_rvalid.value = 0
            if not beats:
                # Bursts of one ID return in the order of their requests
                due = [item for k, item in enumerate(self.queue) if item[0] <= cycle
                       and all(other[1] != item[1] for other in self.queue[:k])]
                if due:
                    item = due[0]
                    self.queue.remove(item)
                    _, ident, address = item
                    data = self.records.get(address, bytes(64))
                    resp = SLVERR if address in self.errors else 0
                    beats = [(ident, data[16 * k:16 * k + 16], resp, k == 3) for k in range(4)]
            if beats and self.rng.random() < 0.8:
                ident, chunk, resp, last = beats.pop(0)
                dut.i_axi_rvalid.value = 1
                dut.i_axi_rid.value = ident
                dut.i_axi_rdata.value = int.from_bytes(chunk, "little")
                dut.i_axi_rresp.value = resp
                dut.i_axi_rlast.value = int(last)


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(simulation.seed() + 21)
        self.memory = Memory(dut, self.rng)
        self.active = 0
        self.gen = 0
        self.commit = 0
        self.bound_slots = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_accept.value = 0
        dut.i_tx_index.value = 0
        dut.i_deadline.value = 0
        dut.i_release.value = 0
        dut.i_release_slot.value = 0
        for bank in range(2):
            dut.i_frame_table[bank].value = TABLE_BASE[bank]
            dut.i_tx_per_frame[bank].value = TX_PER_FRAME
            dut.i_window_len[bank].value = WINDOW_LEN
            dut.i_pitch[bank].value = PITCH
            dut.i_dead[bank].value = 0
        self.drive_bank()
        dut.i_rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.memory.run())

    def drive_bank(self):
        self.dut.i_active_bank.value = self.active
        self.dut.i_bank_gen.value = self.gen
        self.dut.i_commit_pending.value = self.commit

    async def accept(self, tx_index, swap=False):
        """A trigger accepted for tx_index; the bank state follows one cycle later."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_accept.value = 1
        if swap:
            self.active ^= 1
            self.gen += 1
            self.commit = 0
        await FallingEdge(dut.i_clk)
        dut.i_accept.value = 0
        dut.i_tx_index.value = tx_index
        self.drive_bank()

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    async def deadline(self):
        """Sample the bound slot at the deadline, as the window control does."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        result = {
            "valid": int(dut.o_bind_valid.value),
            "ready": int(dut.o_bind_ready.value),
            "reject": int(dut.o_bind_reject.value),
            "bus_error": int(dut.o_bind_bus_error.value),
            "slot": int(dut.o_bind_slot.value),
            "record": dut.o_bind_record.value,
        }
        dut.i_deadline.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_deadline.value = 0
        return result

    async def release(self, slot):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_release.value = 1
        dut.i_release_slot.value = slot
        await FallingEdge(dut.i_clk)
        dut.i_release.value = 0

    def take_requests(self):
        requests = list(self.memory.requests)
        self.memory.requests.clear()
        return requests


def record_fields(value):
    """Fields of o_bind_record, packed as record_t declares them."""
    bits = int(value)
    width = 228
    fields = {}
    position = width
    for name, size in (("tx_index", 12), ("overlap", 1), ("shape", 2), ("fnumber", 8),
                       ("sine_tx", 16), ("sine", 64)):
        position -= size
        fields[name] = bits >> position & ((1 << size) - 1)
    sines = fields["sine"]
    fields["sine"] = [sines >> (16 * line) & 0xFFFF for line in range(4)]
    fields["sine"] = [s - 0x10000 if s & 0x8000 else s for s in fields["sine"]]
    fields["sine_tx"] -= 0x10000 if fields["sine_tx"] & 0x8000 else 0
    return fields


def address(bank, tx_index):
    return TABLE_BASE[bank] + 64 * tx_index


def good_record(rng, tx_index):
    sine = rng.randrange(-23170, 23171)
    return Record(tx_index=tx_index, mode=rng.getrandbits(3), fnumber=rng.randrange(8, 64),
                  sine_tx=sine)


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def prefetch_and_binding(dut):
    """The demand record and t + 1, t + 2 are fetched once each and bound in order."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    records = {}
    for bank in range(2):
        for t in range(TX_PER_FRAME):
            records[(bank, t)] = good_record(rng, t)
            env.memory.put(address(bank, t), records[(bank, t)])

    # Transmit 0: demand fetch first, then the two prefetches
    await env.accept(0)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(0, 0), address(0, 1), address(0, 2)]
    result = await env.deadline()
    assert result["valid"] and result["ready"] and not result["reject"] and not result["bus_error"]
    fields = record_fields(result["record"])
    expected = decode(records[(0, 0)].to_bytes())
    for name in ("tx_index", "overlap", "shape", "fnumber", "sine_tx", "sine"):
        assert fields[name] == expected[name], f"record field {name}"
    first_slot = result["slot"]

    # Transmit 1 while window 0 is still in flight: only record 3 is new
    await env.accept(1)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(0, 3)]
    result = await env.deadline()
    assert result["valid"] and result["ready"] and result["slot"] != first_slot
    assert record_fields(result["record"])["tx_index"] == 1
    await env.release(first_slot)
    second_slot = result["slot"]

    # Transmit 2 with a commit pending: record 0 of the next frame comes from
    # the shadow bank
    env.commit = 1
    env.drive_bank()
    await env.accept(2)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(1, 0)]
    result = await env.deadline()
    assert result["ready"] and record_fields(result["record"])["tx_index"] == 2
    await env.release(second_slot)
    third_slot = result["slot"]

    # Transmit 3 crosses too: records 0 and 1 of bank 1
    await env.accept(3)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(1, 1)]
    result = await env.deadline()
    assert result["ready"] and record_fields(result["record"])["tx_index"] == 3
    await env.release(third_slot)
    fourth_slot = result["slot"]

    # Frame start with the swap: transmit 0 binds the bank 1 prefetch
    await env.accept(0, swap=True)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(1, 2)]
    result = await env.deadline()
    assert result["ready"] and not result["reject"]
    assert record_fields(result["record"])["sine_tx"] == records[(1, 0)].sine_tx
    await env.release(fourth_slot)


@cocotb.test()
async def commit_after_prefetch(dut):
    """A record prefetched before a commit is refetched from the new bank at the frame start."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    for bank in range(2):
        for t in range(TX_PER_FRAME):
            env.memory.put(address(bank, t), good_record(rng, t))

    await env.accept(3)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(0, 3), address(0, 0), address(0, 1)]
    result = await env.deadline()
    assert result["ready"]

    # The host commits after the prefetch; the swap moves to generation 1
    env.commit = 1
    env.drive_bank()
    await env.release(result["slot"])
    await env.accept(0, swap=True)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(1, 0), address(1, 1), address(1, 2)]
    result = await env.deadline()
    assert result["ready"] and not result["reject"]


@cocotb.test()
async def skip_reasons(dut):
    """Rejected, failed and late records are reported at the deadline and their slots freed."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    bad = Record(tx_index=1, fnumber=7)
    env.memory.put(address(0, 0), good_record(rng, 0))
    env.memory.put(address(0, 1), bad)
    env.memory.put(address(0, 2), good_record(rng, 2))
    env.memory.put(address(0, 3), good_record(rng, 3))
    env.memory.errors.add(address(0, 2))
    env.memory.latency[address(0, 3)] = 5 * CHECK_CYCLES

    expected_reject = not validate(bad.to_bytes(), 1, WINDOW_LEN, PITCH, [False] * CHANNELS,
                                   CHANNELS)
    assert expected_reject

    await env.accept(0)
    await env.wait(CHECK_CYCLES)
    result = await env.deadline()
    assert result["ready"] and not result["reject"] and not result["bus_error"]
    await env.release(result["slot"])

    await env.accept(1)
    await env.wait(CHECK_CYCLES)
    result = await env.deadline()
    assert result["ready"] and result["reject"] and not result["bus_error"], "record 1 not rejected"

    await env.accept(2)
    await env.wait(CHECK_CYCLES)
    result = await env.deadline()
    assert result["ready"] and result["bus_error"], "read error not reported"

    # Record 3 arrives after the deadline, so the window is late. The table
    # is repaired first, so the prefetches of this trigger read good records.
    for t in range(TX_PER_FRAME):
        env.memory.errors.discard(address(0, t))
        env.memory.put(address(0, t), good_record(rng, t))
    await env.accept(3)
    await env.wait(CHECK_CYCLES // 2)
    result = await env.deadline()
    assert result["valid"] and not result["ready"], "late record reported ready"

    # Every skipped slot comes back: four more transmits still bind
    await env.wait(4 * CHECK_CYCLES)
    env.memory.latency.clear()
    env.take_requests()
    for t in (0, 1, 2, 3):
        await env.accept(t)
        await env.wait(CHECK_CYCLES)
        result = await env.deadline()
        assert result["valid"] and result["ready"] and not result["reject"], f"transmit {t}"
        await env.release(result["slot"])


@cocotb.test()
async def index_jump(dut):
    """A trigger that skips a transmit discards the unused prefetch and still binds."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    for t in range(TX_PER_FRAME):
        env.memory.put(address(0, t), good_record(rng, t))

    await env.accept(0)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(0, 0), address(0, 1), address(0, 2)]
    result = await env.deadline()
    await env.release(result["slot"])

    await env.accept(2)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(0, 3), address(0, 0)]
    result = await env.deadline()
    assert result["ready"] and record_fields(result["record"])["tx_index"] == 2
    await env.release(result["slot"])

    # Transmit 1 was discarded, so it is a demand fetch now, and the released
    # slot of transmit 2 is refetched as a prefetch
    await env.accept(1)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(0, 1), address(0, 2)]
    result = await env.deadline()
    assert result["ready"] and record_fields(result["record"])["tx_index"] == 1


@cocotb.test()
async def late_read_keeps_id(dut):
    """A slot whose read is still outstanding when it is skipped or discarded keeps its ID."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    records = {}
    for bank in range(2):
        for t in range(TX_PER_FRAME):
            records[(bank, t)] = good_record(rng, t)
            env.memory.put(address(bank, t), records[(bank, t)])

    def check_bound(result, bank, t):
        assert result["valid"] and result["ready"], f"transmit {t} not ready"
        assert not result["reject"] and not result["bus_error"], f"transmit {t} skipped"
        fields = record_fields(result["record"])
        expected = decode(records[(bank, t)].to_bytes())
        for name in ("tx_index", "overlap", "shape", "fnumber", "sine_tx", "sine"):
            assert fields[name] == expected[name], f"transmit {t}: record field {name}"

    # The demand read of transmit 0 is still outstanding at its deadline, so
    # the window is skipped and the next trigger prefetches record 3 while
    # the read of record 0 has not returned.
    env.memory.latency[address(0, 0)] = 2 * CHECK_CYCLES
    await env.accept(0)
    await env.wait(CHECK_CYCLES // 2)
    result = await env.deadline()
    assert result["valid"] and not result["ready"], "late record reported ready"
    env.memory.latency.clear()
    await env.accept(1)
    await env.wait(CHECK_CYCLES)
    assert env.take_requests() == [address(0, 0), address(0, 1), address(0, 2), address(0, 3)]
    result = await env.deadline()
    check_bound(result, 0, 1)
    slot = result["slot"]

    # The late burst returns, then transmits 2, 3 and 0 bind their own records
    await env.wait(2 * CHECK_CYCLES)
    for t in (2, 3, 0):
        await env.release(slot)
        await env.accept(t)
        await env.wait(CHECK_CYCLES)
        result = await env.deadline()
        check_bound(result, 0, t)
        slot = result["slot"]

    # Prefetches of records 2 and 3 are stalled when a commit and a frame start
    # discard them, and the refetches from bank 1 must not reuse their IDs
    env.take_requests()
    env.memory.latency[address(0, 2)] = 2 * CHECK_CYCLES
    env.memory.latency[address(0, 3)] = 2 * CHECK_CYCLES
    await env.release(slot)
    await env.accept(1)
    await env.wait(CHECK_CYCLES // 2)
    result = await env.deadline()
    check_bound(result, 0, 1)
    env.memory.latency.clear()
    env.commit = 1
    env.drive_bank()
    await env.release(result["slot"])
    await env.accept(0, swap=True)
    await env.wait(CHECK_CYCLES)
    result = await env.deadline()
    check_bound(result, 1, 0)
    slot = result["slot"]
    await env.wait(2 * CHECK_CYCLES)
    for t in (1, 2):
        await env.release(slot)
        await env.accept(t)
        await env.wait(CHECK_CYCLES)
        result = await env.deadline()
        check_bound(result, 1, t)
        slot = result["slot"]


# ============================================================================
# Runner
# ============================================================================

TESTS = [
    "prefetch_and_binding",
    "commit_after_prefetch",
    "skip_reasons",
    "index_jump",
    "late_read_keeps_id",
]


@pytest.fixture(scope="module")
def runner():
    sources = [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "control" / "gmb_record_multiplier.sv",
        simulation.RTL / "control" / "gmb_record_check.sv",
        simulation.RTL / "control" / "gmb_record_line_unit.sv",
        simulation.RTL / "control" / "gmb_record_wide_fields.sv",
        simulation.RTL / "control" / "gmb_record_check_wide.sv",
        simulation.RTL / "control" / "gmb_sequencer.sv",
    ]
    return simulation.build(
        TOPLEVEL, sources, name="sequencer", parameters={"NUM_CHANNELS": CHANNELS}
    )


@pytest.mark.parametrize("testcase", TESTS)
def test_sequencer(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_sequencer", testcase=testcase)
