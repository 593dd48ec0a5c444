# ============================================================================
# test_window_ctrl.py  Trigger acceptance and window timeline against a model
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import simulation

TOPLEVEL = "gmb_window_ctrl"
SLICES = 8
PERIOD = 9
LAG = 272
DEADLINE = 240


# ============================================================================
# Model
# ============================================================================


class WindowModel:
    """Trigger acceptance, held frame start, frame count and timeline."""

    def __init__(self):
        self.recording = False
        self.pending_start = False
        self.started = False
        self.period = 0
        self.end_period = 0
        self.held = False
        self.frame = 0xFFFF
        self.last_tx = 0
        self.window_id = 3
        self.length = 0
        self.record_valid_next = False

    def cycle(self, tick, trig, tx_index, frame_start, enable, commit, active, lengths):
        """Outputs of this cycle, then the state update at its end."""
        # Period p starts at the p-th tick after period 0
        if tick and self.started:
            self.period += 1
        window_start = self.pending_start and tick
        end_tick = self.started and tick and self.period == self.end_period
        deadline = self.started and tick and self.period == DEADLINE
        accept = trig and enable and (not self.recording or end_tick)
        overrun = trig and enable and self.recording and not end_tick
        effective_start = frame_start or self.held
        swap = accept and effective_start and commit
        out = {
            "accept": accept,
            "overrun": overrun,
            "swap": swap,
            "recording": self.recording and not end_tick,
            "window_start": window_start,
            "deadline": deadline,
            "frame": self.frame,
            "last_tx": self.last_tx,
            "period": 0 if window_start else (self.period if self.started else None),
            "record_valid": self.record_valid_next,
        }
        self.record_valid_next = deadline

        if window_start:
            self.pending_start = False
            self.started = True
            self.period = 0
        elif end_tick:
            self.started = False
        if accept:
            bank = active ^ swap
            self.held = False
            self.frame = (self.frame + effective_start) & 0xFFFF
            self.last_tx = tx_index
            self.window_id = (self.window_id + 1) & 3
            self.length = lengths[bank] & 0x7FF8
            self.end_period = self.length + LAG
            self.recording = True
            self.pending_start = True
            out["bank"] = bank
        elif overrun and frame_start:
            self.held = True
        if end_tick and not accept:
            self.recording = False
        return out


# ============================================================================
# Test
# ============================================================================


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    dut.i_tick.value = 0
    dut.i_slot.value = 0
    dut.i_trig_valid.value = 0
    dut.i_trig_tx_index.value = 0
    dut.i_trig_frame_start.value = 0
    dut.i_enable.value = 0
    dut.i_commit_pending.value = 0
    dut.i_active_bank.value = 0
    dut.i_window_len[0].value = 256
    dut.i_window_len[1].value = 256
    dut.i_bind_valid.value = 0
    dut.i_bind_ready.value = 0
    dut.i_bind_reject.value = 0
    dut.i_bind_bus_error.value = 0
    dut.i_bind_slot.value = 0
    dut.i_bind_record.value = 0
    dut.i_missing_event.value = 0
    dut.i_fault_event.value = 0
    dut.i_tag_error_event.value = 0
    for k in range(SLICES):
        dut.i_tag_error_window[k].value = 0
    dut.i_abandon_event.value = 0
    dut.i_abandon_id.value = 0
    dut.i_window_done.value = 0
    dut.i_window_done_id.value = 0
    dut.i_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


@cocotb.test()
async def timeline(dut):
    """Acceptance, overrun, held frame start, swap, timeline and deadline match the model."""
    await reset(dut)
    rng = random.Random(simulation.seed() + 31)
    model = WindowModel()
    slot = rng.randrange(PERIOD)
    active = 0
    commit = 0
    lengths = [256, 264]
    windows = []
    accepted = overruns = swaps = ends = 0
    cycles = 45000

    # Final status flags: done seen since acceptance, and no longer recording
    done_seen = [False] * 4
    final = [False] * 4
    done_id = None
    finals = 0

    for cycle in range(cycles):
        tick = slot == 0
        trig = rng.random() < 0.002 or (model.started and tick
                                         and model.period + 1 == model.end_period
                                         and rng.random() < 0.5)
        tx_index = rng.getrandbits(12)
        frame_start = rng.random() < 0.4
        enable = 0 if 12000 <= cycle < 13000 else 1
        if rng.random() < 0.001:
            commit = 1
        if rng.random() < 0.0005:
            lengths[rng.randrange(2)] = rng.choice((256, 264, 300, 512, 0x7FFF & 511))
        armed = rng.random() < 0.8

        dut.i_tick.value = tick
        dut.i_slot.value = slot
        dut.i_trig_valid.value = trig
        dut.i_trig_tx_index.value = tx_index
        dut.i_trig_frame_start.value = frame_start
        dut.i_enable.value = enable
        dut.i_commit_pending.value = commit
        dut.i_active_bank.value = active
        dut.i_window_len[0].value = lengths[0]
        dut.i_window_len[1].value = lengths[1]
        dut.i_bind_valid.value = 1
        dut.i_bind_ready.value = armed
        dut.i_bind_slot.value = cycle & 3
        await Timer(1, unit="ns")

        recording_before = model.recording
        newest_before = model.window_id
        got_final = int(dut.o_status_final.value)
        want_final = sum(int(f) << w for w, f in enumerate(final))
        assert got_final == want_final, f"cycle {cycle}: o_status_final {got_final:#x}, model {want_final:#x}"

        out = model.cycle(tick, trig, tx_index, frame_start, enable, commit, active, lengths)
        new_id = (newest_before + 1) & 3
        for w in range(4):
            if out["accept"] and w == new_id:
                done_seen[w] = final[w] = False
                continue
            if done_seen[w] and not (recording_before and newest_before == w):
                finals += not final[w]
                final[w] = True
            if done_id == w:
                done_seen[w] = True
        checks = {
            "o_accept": out["accept"],
            "o_overrun": out["overrun"],
            "o_swap": out["swap"],
            "o_recording": out["recording"],
            "o_window_start": out["window_start"],
            "o_deadline": out["deadline"],
            "o_frame": out["frame"],
            "o_last_tx": out["last_tx"],
            "o_record_valid": out["record_valid"],
        }
        for name, expected in checks.items():
            got = int(getattr(dut, name).value)
            assert got == int(expected), f"cycle {cycle}: {name} {got}, model {int(expected)}"
        if out["period"] is not None:
            got = int(dut.o_period.value)
            assert got == out["period"], f"cycle {cycle}: o_period {got}, model {out['period']}"

        if out["accept"]:
            accepted += 1
            windows.append((model.window_id, out["bank"], model.frame, tx_index, model.length))
        overruns += out["overrun"]
        if out["swap"]:
            swaps += 1
            active ^= 1
            commit = 0
        if out["deadline"]:
            ends += 1

        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)

        # Descriptor written at the trigger
        if out["accept"]:
            ident, bank, frame, tx, length = windows[-1]
            assert int(dut.o_window_id.value) == ident
            assert int(dut.o_length.value) == length
            desc = int(dut.o_desc[ident].value)
            assert desc >> 1 & 0x7FFF == length, f"descriptor length of window {ident}"
            assert desc >> 16 & 0xFFF == tx, f"descriptor transmit of window {ident}"
            assert desc >> 28 & 0xFFFF == frame, f"descriptor frame of window {ident}"
            assert desc >> 44 & 1 == bank, f"descriptor bank of window {ident}"
            assert desc & 1 == 1, "descriptor not skipped before the deadline"
        if out["deadline"]:
            assert int(dut.o_skip.value) == int(not armed), f"cycle {cycle}: skip"
            # Windows leave at once, so the next trigger finds a free identifier
            dut.i_window_done.value = 1
            dut.i_window_done_id.value = model.window_id
            done_id = model.window_id
        else:
            dut.i_window_done.value = 0
            done_id = None
        slot = (slot + 1) % PERIOD

    dut._log.info(f"{accepted} accepted, {overruns} overruns, {swaps} swaps, {ends} deadlines")
    assert finals >= 4, f"{finals} final status flags set"
    assert accepted >= 4 and overruns >= 10 and swaps >= 1 and ends >= 4, (
        f"{accepted} accepted, {overruns} overruns, {swaps} swaps, {ends} deadlines"
    )


async def time_base(dut):
    """Period tick in slot 0, slot counter 0 to 8."""
    slot = 0
    while True:
        dut.i_tick.value = int(slot == 0)
        dut.i_slot.value = slot
        await FallingEdge(dut.i_clk)
        slot = (slot + 1) % PERIOD


async def trigger(dut, tx_index):
    """Trigger once the newest window has stopped recording; the identifier of the accepted window."""
    while int(dut.o_recording.value):
        await FallingEdge(dut.i_clk)
    dut.i_trig_tx_index.value = tx_index
    dut.i_trig_valid.value = 1
    await Timer(1, unit="ns")
    assert int(dut.o_accept.value), f"trigger {tx_index} not accepted"
    await FallingEdge(dut.i_clk)
    dut.i_trig_valid.value = 0
    return int(dut.o_window_id.value)


@cocotb.test()
async def status_held_until_reuse(dut):
    """Window A (identifier 0, W = 256) leaves the corrector with a window
    fault while B, C, D and E are accepted, E reusing identifier 0 with a
    missing beat. A's final flag and status hold from A's done pulse to E's
    acceptance, so a DMA that copies them once the flag rises takes A's
    flags, and E's acceptance clears both."""
    await reset(dut)
    await FallingEdge(dut.i_clk)
    cocotb.start_soon(time_base(dut))
    dut.i_enable.value = 1
    dut.i_bind_valid.value = 1
    dut.i_bind_ready.value = 1
    fault = 1 << 1
    missing = 1 << 0

    async def pulse(name, value=1):
        getattr(dut, name).value = value
        await FallingEdge(dut.i_clk)
        getattr(dut, name).value = 0

    # Window A records with a fault, then B starts and A's last token leaves
    assert await trigger(dut, 0) == 0
    await ClockCycles(dut.i_clk, 100 * PERIOD, rising=False)
    await pulse("i_fault_event")
    assert await trigger(dut, 1) == 1
    await ClockCycles(dut.i_clk, 20 * PERIOD, rising=False)
    dut.i_window_done_id.value = 0
    await pulse("i_window_done")
    await FallingEdge(dut.i_clk)
    assert int(dut.o_status_final.value) & 1, "A not final after its done pulse"
    final_cycle = 0

    async def watch_a():
        nonlocal final_cycle
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_window_id.value) == 0:
                return
            final_cycle += 1
            assert int(dut.o_status_final.value) & 1, "A's final flag fell before its identifier was reused"
            assert int(dut.o_status[0].value) == fault, f"A's status changed to {int(dut.o_status[0].value):#x}"

    watcher = cocotb.start_soon(watch_a())

    # B, C and D leave in turn, each during its successor
    for tx_index, done_id in ((2, 1), (3, 2)):
        assert await trigger(dut, tx_index) == done_id + 1
        await ClockCycles(dut.i_clk, 20 * PERIOD, rising=False)
        dut.i_window_done_id.value = done_id
        await pulse("i_window_done")
    window_id = await trigger(dut, 4)
    assert window_id == 0, "E does not reuse identifier 0"
    await watcher
    dut._log.info(f"A final for {final_cycle} cycles before E's acceptance")
    assert final_cycle >= (3 * 528 - 20) * PERIOD, f"A held final for {final_cycle} cycles only"

    # E's acceptance clears identifier 0, and E's missing beat is its own
    assert not int(dut.o_status_final.value) & 1, "final flag not cleared by E's acceptance"
    assert int(dut.o_status[0].value) == 0, "status not cleared by E's acceptance"
    await ClockCycles(dut.i_clk, 50 * PERIOD, rising=False)
    await pulse("i_missing_event")
    await FallingEdge(dut.i_clk)
    assert int(dut.o_status[0].value) == missing
    assert not int(dut.o_status_final.value) & 1, "E final while it records"
    dut.i_window_done_id.value = 3
    await pulse("i_window_done")


@cocotb.test()
async def abandon_marks_own_window(dut):
    """Window A (identifier 0) records and B (identifier 1) is accepted. An
    abandonment of A while B records sets WINDOW_FAULT in A's status only,
    and one of B then sets it in B's status only."""
    await reset(dut)
    await FallingEdge(dut.i_clk)
    cocotb.start_soon(time_base(dut))
    dut.i_enable.value = 1
    dut.i_bind_valid.value = 1
    dut.i_bind_ready.value = 1
    fault = 1 << 1

    async def abandon(window_id):
        dut.i_abandon_id.value = window_id
        dut.i_abandon_event.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_abandon_event.value = 0
        await FallingEdge(dut.i_clk)

    assert await trigger(dut, 0) == 0
    assert await trigger(dut, 1) == 1
    await ClockCycles(dut.i_clk, 100 * PERIOD, rising=False)
    assert int(dut.o_status[0].value) == 0 and int(dut.o_status[1].value) == 0, "status set before any event"

    await abandon(0)
    assert int(dut.o_status[0].value) == fault, f"A's status {int(dut.o_status[0].value):#x} after its abandonment"
    for other in (1, 2, 3):
        assert int(dut.o_status[other].value) == 0, (
            f"status of identifier {other} {int(dut.o_status[other].value):#x} after A's abandonment")

    await abandon(1)
    assert int(dut.o_status[1].value) == fault, f"B's status {int(dut.o_status[1].value):#x} after its abandonment"
    for other in (2, 3):
        assert int(dut.o_status[other].value) == 0, (
            f"status of identifier {other} {int(dut.o_status[other].value):#x} after B's abandonment")


@cocotb.test()
async def events_quiet_in_reset(dut):
    """No event, pulse or valid output is high in reset or before any trigger."""
    events = ["o_accept", "o_swap", "o_overrun", "o_deadline", "o_release",
              "o_record_reject_event", "o_record_late_event", "o_record_bus_error_event",
              "o_window_start", "o_record_valid"]
    reset_task = cocotb.start_soon(reset(dut))
    await RisingEdge(dut.i_clk)
    seen = []
    for cycle in range(40):
        await FallingEdge(dut.i_clk)
        in_reset = int(dut.i_rst_n.value) == 0
        for name in events:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                seen.append((cycle, "reset" if in_reset else "idle", name, str(value)))
    await reset_task
    assert not seen, f"event outputs high without an event: {seen[:8]}"


# ============================================================================
# Records of multi-line banks
# ============================================================================

RECORD_FIELDS = (("tx_index", 12), ("overlap", 1), ("shape", 2), ("fnumber", 8), ("sine_tx", 16),
                 ("sine", 64), ("cosine", 64), ("zone_bound", 45), ("spacing", 16))
EXTENSION_FIELDS = (("line_mode", 2), ("diverging", 1), ("compound", 1), ("group_size", 4),
                    ("position", 3), ("source_x", 32), ("source_z", 32), ("sine_high", 192),
                    ("cosine_high", 192))
WIDE_FIELDS = (("tx_index", 12), ("line_mode", 2), ("overlap", 1), ("shape", 2), ("diverging", 1),
               ("compound", 1), ("fnumber", 8), ("sine_tx", 16), ("group_size", 4), ("position", 3),
               ("source_x", 32), ("source_z", 32), ("zone_bound", 45), ("spacing", 16),
               ("sine_all", 256), ("cosine_all", 256))


def pack(fields, layout):
    value = 0
    for name, width in layout:
        value = value << width | (fields[name] & ((1 << width) - 1))
    return value


def random_fields(rng):
    fields = {name: rng.getrandbits(width) for name, width in RECORD_FIELDS + EXTENSION_FIELDS}
    fields["sine_all"] = fields["sine_high"] << 64 | fields["sine"]
    fields["cosine_all"] = fields["cosine_high"] << 64 | fields["cosine"]
    return fields


@cocotb.test()
async def wide_record_per_window(dut):
    """The wide record of each window joins the bound record and its extension as the
    deadline takes them, and only an armed record enters the window's table entry."""
    await reset(dut)
    await FallingEdge(dut.i_clk)
    cocotb.start_soon(time_base(dut))
    rng = random.Random(simulation.seed() + 41)
    dut.i_enable.value = 1
    table = {}
    armed_windows = 0
    for number in range(8):
        fields = random_fields(rng)
        armed = rng.random() < 0.7
        dut.i_bind_valid.value = 1
        dut.i_bind_ready.value = 1
        dut.i_bind_reject.value = int(not armed)
        dut.i_bind_slot.value = number % 4
        dut.i_bind_record.value = pack(fields, RECORD_FIELDS)
        dut.i_bind_extension.value = pack(fields, EXTENSION_FIELDS)
        window = await trigger(dut, number)
        while not int(dut.o_record_valid.value):
            await FallingEdge(dut.i_clk)
        expected = pack(fields, WIDE_FIELDS)
        assert int(dut.o_wide_record.value) == expected, f"window {number}: wide record"
        assert int(dut.o_record.value) == pack(fields, RECORD_FIELDS), f"window {number}: record"

        # Inputs change after the deadline; the published record holds
        dut.i_bind_record.value = 0
        dut.i_bind_extension.value = 0
        await FallingEdge(dut.i_clk)
        assert int(dut.o_wide_record.value) == expected, f"window {number}: wide record not held"
        if armed:
            table[window] = expected
            armed_windows += 1
        for w, value in table.items():
            assert int(dut.o_wide_record_table[w].value) == value, f"window {number}: table entry {w}"
        dut.i_window_done.value = 1
        dut.i_window_done_id.value = window
        await FallingEdge(dut.i_clk)
        dut.i_window_done.value = 0
    assert 0 < armed_windows < 8, f"{armed_windows} armed windows"


# ============================================================================
# Runner
# ============================================================================


@pytest.fixture(scope="module")
def runner():
    sources = [simulation.RTL / "gmb_pkg.sv", simulation.RTL / "control" / "gmb_window_ctrl.sv"]
    return simulation.build(
        TOPLEVEL, sources, name="window_ctrl", parameters={"NUM_SLICES": SLICES}
    )


@pytest.mark.parametrize("testcase", ["timeline", "status_held_until_reuse", "abandon_marks_own_window",
                                      "events_quiet_in_reset", "wide_record_per_window"])
def test_window_ctrl(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_window_ctrl", testcase=testcase)
