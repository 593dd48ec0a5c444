# ============================================================================
# test_last_output.py  Beat counts and beat checks of the last-output monitor
# ============================================================================

from collections import Counter
from types import SimpleNamespace

import numpy as np
import pytest

import model
from tb.last_output import LastOutputMonitor, WindowOutputs, data_beats
from tb.ring import Ring

RING_BASE = 0x0100_0000
SLOT_SHIFT = 12


class FakeBench:
    def __init__(self):
        self.errors = []
        self.cover = Counter()
        self.dut = SimpleNamespace(_log=SimpleNamespace(info=lambda *args: None))

    def check(self, condition, message):
        if not condition:
            self.errors.append(message)
        return condition


def line_record(length, format16=False, iq=False, decim=0, slot=0, status=0):
    return model.LineRecord(frame=0, tx_index=0, line=slot % 4, overlap=False, format16=format16,
                            direction=0, angle=0, status=status, length=length,
                            values=np.zeros(length >> decim if iq else length, dtype=np.int64), slot=slot,
                            iq=iq, decim=decim)


def monitor_for(records):
    """A monitor outside the simulator that expects one window of ``records``."""
    bench = FakeBench()
    monitor = LastOutputMonitor.__new__(LastOutputMonitor)
    monitor.tb = bench
    monitor.run = SimpleNamespace(ring=Ring(None, RING_BASE, 8, SLOT_SHIFT))
    monitor.expected, monitor.pending, monitor.addresses, monitor.beats = [], [], [], []
    monitor.triggers, monitor.stray = [], []
    monitor.holding, monitor.correction = None, 0
    outputs = WindowOutputs(SimpleNamespace(records=records, tx_index=0), monitor.run.ring)
    monitor.expected.append(outputs)
    monitor.pending.append(outputs)
    return bench, monitor, outputs


def write(monitor, address, beats, start):
    """One burst, its address and its beats in consecutive cycles from ``start``."""
    monitor.addresses.append((address, beats))
    for beat in range(beats):
        monitor.beats.append((start + beat, int(beat == beats - 1)))
        monitor._count(start + beat)
    return start + beats


@pytest.mark.parametrize("length", [256, 264, 1024, 16384])
@pytest.mark.parametrize("format16", [False, True])
@pytest.mark.parametrize("iq, decim", [(False, 0), (True, 0), (True, 1), (True, 3)])
def test_beats_match_the_model_data(length, format16, iq, decim):
    record = line_record(length, format16, iq, decim)
    assert data_beats(record) * 16 == record.data_length()


def test_no_fit_has_no_data():
    assert data_beats(line_record(256, status=model.NO_FIT)) == 0


def test_last_output_is_the_last_header_beat():
    records = [line_record(256, slot=slot) for slot in (2, 3)]
    bench, monitor, outputs = monitor_for(records)
    cycle = write(monitor, RING_BASE + 2 * 4096 + 32, 16, 100)
    cycle = write(monitor, RING_BASE + 3 * 4096 + 32, 16, cycle)
    cycle = write(monitor, RING_BASE + 2 * 4096 + 288, 16, cycle)
    cycle = write(monitor, RING_BASE + 3 * 4096 + 288, 16, cycle)
    cycle = write(monitor, RING_BASE + 2 * 4096 + 544, 16, cycle)
    cycle = write(monitor, RING_BASE + 2 * 4096, 2, cycle)
    cycle = write(monitor, RING_BASE + 3 * 4096 + 544, 16, cycle)
    assert outputs.last_cycle is None
    cycle = write(monitor, RING_BASE + 3 * 4096, 2, cycle + 5)
    assert outputs.total == 2 * (48 + 2) and outputs.done.is_set()
    assert outputs.last_cycle == cycle - 1
    monitor.check_window(outputs, monitor.beat_addresses())
    assert bench.errors == []


def test_repeated_beat_and_early_header_are_found():
    bench, monitor, outputs = monitor_for([line_record(256, slot=1)])
    cycle = write(monitor, RING_BASE + 4096, 2, 10)
    cycle = write(monitor, RING_BASE + 4096 + 32, 16, cycle)
    cycle = write(monitor, RING_BASE + 4096 + 32, 16, cycle)
    write(monitor, RING_BASE + 4096 + 544, 16, cycle)
    monitor.check_window(outputs, monitor.beat_addresses())
    assert any("beats at" in error for error in bench.errors)
    assert any("not the record's last write" in error for error in bench.errors)
    assert any("not the second header beat" in error for error in bench.errors)
