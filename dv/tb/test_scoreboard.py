# ============================================================================
# test_scoreboard.py  Ring parser and scoreboard against model-written slots
# ============================================================================

from collections import Counter

import numpy as np
from cocotbext.axi.sparse_memory import SparseMemory

import model
from tb.scenario import FRAME_TABLE_BASE, TopRun, sector_scatterers


class FakeMemory:
    def __init__(self):
        self.mem = SparseMemory(1 << 40)

    def load(self, address, data):
        self.mem[address:address + len(data)] = bytes(data)

    def peek(self, address, length):
        return bytes(self.mem[address:address + length])


class FakeBench:
    large = False

    def __init__(self):
        self.memory = FakeMemory()
        self.errors = []
        self.cover = Counter()

    def check(self, condition, message):
        if not condition:
            self.errors.append(message)
        return condition


def modelled_run(format16=False, window=256):
    bench = FakeBench()
    run = TopRun(bench)
    bank = model.Bank(channels=64, window_len=window, frame_table=FRAME_TABLE_BASE, pitch=64,
                      format16=format16)
    record = model.make_record(tx_index=0, sine_tx=model.sine_value(12), fnumber=8, shape=1)
    run.block.commit(bank)
    geometry = model.Ring(base=0x100000, slots=8, slot_shift=12)
    run.block.ring = geometry
    from tb.ring import Ring
    run.ring = Ring(bench.memory, geometry.base, geometry.slots, geometry.slot_shift)
    run.ring.clear()
    lanes = run.window_lanes(bank, sector_scatterers(record.sine_tx, window, seed=2), seed=2)
    window = run.block.transmit(0, frame_start=True, record=record,
                                lanes=lanes[:, :window + model.READ_LAG])
    window.lanes = lanes
    run.windows.append(window)
    for line_record in window.records:
        address = geometry.slot_address(line_record.slot)
        bench.memory.load(address + 32, line_record.data_bytes())
        bench.memory.load(address, line_record.header_bytes())
    return bench, run, window


def test_scoreboard_accepts_model_records():
    for format16 in (False, True):
        bench, run, window = modelled_run(format16)
        assert run.check_records() == 4
        assert bench.errors == []


def test_scoreboard_finds_one_wrong_sample():
    bench, run, window = modelled_run()
    target = window.records[2]
    address = run.ring.slot_address(target.slot) + 32 + 3 * 100
    bench.memory.load(address, bytes([bench.memory.peek(address, 1)[0] ^ 1]))
    run.check_records()
    assert len(bench.errors) == 1 and "first n=100" in bench.errors[0]


def test_scoreboard_finds_header_faults():
    bench, run, window = modelled_run()
    first = window.records[0]
    address = run.ring.slot_address(first.slot)
    bench.memory.load(address + 12, (1).to_bytes(4, "little"))
    bench.memory.load(run.ring.slot_address(window.records[1].slot), bytes([0xA5]) * 32)
    run.check_records()
    assert any("header status" in error for error in bench.errors)
    assert any("never written" in error for error in bench.errors)


def test_scoreboard_finds_nonzero_tail():
    bench, run, window = modelled_run(window=264)
    target = window.records[0]
    used = 3 * 264
    assert used % 16
    bench.memory.load(run.ring.slot_address(target.slot) + 32 + used, b"\x01")
    run.check_records()
    assert any("past the last sample" in error for error in bench.errors)


def test_error_to_signal_of_model():
    bench, run, window = modelled_run()
    esr = run.error_to_signal(window)
    assert esr < -45.0, esr
