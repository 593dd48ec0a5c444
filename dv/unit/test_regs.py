# ============================================================================
# test_regs.py  Register block against a model of the register map
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import simulation

TOPLEVEL = "gmb_regs"
STREAMS = 4
CHANNELS = 16 * STREAMS
SLICES = 2 * STREAMS
OKAY = 0
SLVERR = 2
MASK32 = 0xFFFFFFFF

# ============================================================================
# Register map
# ============================================================================

ID = 0x0000
BUILD = 0x0004
CTRL = 0x0008
COMMIT = 0x000C
STATUS = 0x0010
BANK_GEN = 0x0014
LAST_TX = 0x0018
FRAME = 0x001C
IRQ_STATUS = 0x0020
IRQ_ENABLE = 0x0024
IRQ_MOD_COUNT = 0x0028
IRQ_MOD_HOLDOFF = 0x002C
RING_BASE_LO = 0x0030
RING_BASE_HI = 0x0034
RING_SLOTS = 0x0038
RING_SLOT_SHIFT = 0x003C
RING_PRODUCER = 0x0040
RING_CONSUMER = 0x0044
RING_ERR_SLOT = 0x0048
COUNTERS = 0x0050
STICKY_ERR = 0x0074
ISSUED_LO = 0x0078
ISSUED_HI = 0x007C
CNT_MISSING = 0x0080
CNT_EXTRA = 0x00A0
CNT_IQ_SAT = 0x00C0
IQ_OPS_LO = 0x00C4
IQ_OPS_HI = 0x00C8
CNT_LOST_COMP = 0x00CC
WINDOW_LEN = 0x1000
TX_PER_FRAME = 0x1004
FRAME_TABLE_LO = 0x1008
FRAME_TABLE_HI = 0x100C
PITCH = 0x1010
FORMAT = 0x1014
IQ_CTRL = 0x1018
IQ_PHASE_INC = 0x101C
LINE_MODE = 0x1020
CHANNEL = 0x1100
GAIN = 0x1400
DEPTH_WEIGHT = 0x1900
IQ_COEFF = 0x1B00
UPPER_GAIN = 0x2000
UPPER_ENTRIES = 780

# Counter order from CNT_TRIG_OVERRUN
C_TRIG_OVERRUN, C_REC_REJECT, C_REC_LATE, C_REC_BUS_ERR = 0, 1, 2, 3
C_LINE_DROP, C_BUS_ERR, C_WIN_FAULT, C_TRANSMITS, C_RECORDS = 4, 5, 6, 7, 8
# After the stream counters
C_IQ_SAT = 9 + 2 * STREAMS
C_LOST_COMP = C_IQ_SAT + 1
IQ_TAPS = 64

# Interrupt causes
RECORD_DONE, TRIG_OVERRUN, RECORD_ERROR, LINE_DROP = 0, 1, 2, 3
BUS_ERROR, STREAM_ERROR, FAULT, COMPOUND_LOSS = 4, 5, 6, 7
CAUSES = 0xFF

RING_REGISTERS = (RING_BASE_LO, RING_BASE_HI, RING_SLOTS, RING_SLOT_SHIFT)

# Table load after reset, in cycles from the first cycle out of reset
TABLE_LOAD_CYCLES = 325

EVENT_DEFAULTS = {
    "swap": 0,
    "accept": 0,
    "overrun": 0,
    "reject": 0,
    "late": 0,
    "record_bus_error": 0,
    "missing": 0,
    "extra": (0,) * STREAMS,
    "fault": 0,
    "tag_error": 0,
    "issue": 0,
    "iq_ops": 0,
    "iq_sat": 0,
    "lost": 0,
    "record_done": 0,
    "line_drop": 0,
    "bus_error": 0,
    "header_error": 0,
    "header_slot": 0,
}


def merge(old, data, strobe):
    result = old
    for byte in range(4):
        if strobe >> byte & 1:
            mask = 0xFF << (8 * byte)
            result = (result & ~mask) | (data & mask)
    return result & MASK32


def strobe_bits(data, strobe):
    return merge(0, data, strobe)


def coeff_address(addr):
    """IQ_COEFF entries, whose reads are performed one cycle later."""
    return IQ_COEFF <= addr < IQ_COEFF + 4 * IQ_TAPS and addr % 4 == 0


def coeff_word(entry):
    """IQ_COEFF read: bits 17:0 with bit 17 repeated in bits 31:18."""
    return entry | 0xFFFC0000 if entry & 0x20000 else entry


# ============================================================================
# Model
# ============================================================================


class RegsModel:
    """The register map as the interface specification states it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.staged = dict(EVENT_DEFAULTS)
        self.enable = 0
        self.commit = 0
        self.active = 0
        self.gen = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.mod_count = 1
        self.mod_holdoff = 0
        self.ring = {RING_BASE_LO: 0, RING_BASE_HI: 0, RING_SLOTS: 0, RING_SLOT_SHIFT: 16}
        self.consumer = 0
        self.err_slot = 0
        self.sticky = 0
        self.counters = [0] * (11 + 2 * STREAMS)
        self.issued = 0
        self.issued_latch = 0
        self.iq_ops = 0
        self.iq_ops_latch = 0
        self.unsignalled = 0
        self.holdoff_run = False
        self.elapsed = 0
        self.banks = [self.bank_reset() for _ in range(2)]

    @staticmethod
    def bank_reset():
        return {
            "window_len": 256,
            "tpf": 1,
            "ft_lo": 0,
            "ft_hi": 0,
            "pitch": 16,
            "format": 0,
            "channel": [g % 16 for g in range(CHANNELS)],
            "table": [16384] * 260 + [0] * 65 + [16384] * UPPER_ENTRIES,
            "iq_ctrl": 0,
            "phase_inc": 0,
            "line_mode": 0,
            "coeff": [0] * IQ_TAPS,
        }

    @property
    def shadow(self):
        return 1 - self.active

    def locked(self, busy):
        return bool(self.commit or (busy >> self.shadow) & 1)

    @staticmethod
    def table_index(addr):
        if GAIN <= addr < GAIN + 4 * 260:
            return (addr - GAIN) // 4
        if DEPTH_WEIGHT <= addr < DEPTH_WEIGHT + 4 * 65:
            return 260 + (addr - DEPTH_WEIGHT) // 4
        if UPPER_GAIN <= addr < UPPER_GAIN + 4 * UPPER_ENTRIES:
            return 325 + (addr - UPPER_GAIN) // 4
        return None

    def listed(self, addr):
        if addr & 3:
            return False
        if addr < 0x50:
            return addr != 0x4C
        if addr < 0x80:
            return True
        if CNT_MISSING <= addr < CNT_MISSING + 4 * STREAMS:
            return True
        if CNT_EXTRA <= addr < CNT_EXTRA + 4 * STREAMS:
            return True
        if CNT_IQ_SAT <= addr <= CNT_LOST_COMP:
            return True
        if WINDOW_LEN <= addr <= LINE_MODE:
            return True
        if IQ_COEFF <= addr < IQ_COEFF + 4 * IQ_TAPS:
            return True
        if CHANNEL <= addr < CHANNEL + 4 * CHANNELS:
            return True
        return self.table_index(addr) is not None

    def read(self, addr, inputs):
        if not self.listed(addr):
            return 0, SLVERR
        bank = self.banks[self.shadow]
        counter_regs = {COUNTERS + 4 * k: k for k in range(9)}
        counter_regs.update({CNT_MISSING + 4 * s: 9 + s for s in range(STREAMS)})
        counter_regs.update({CNT_EXTRA + 4 * s: 9 + STREAMS + s for s in range(STREAMS)})
        counter_regs[CNT_IQ_SAT] = C_IQ_SAT
        counter_regs[CNT_LOST_COMP] = C_LOST_COMP
        status = (
            inputs["recording"]
            | self.locked(inputs["busy"]) << 1
            | self.commit << 2
            | self.active << 3
            | inputs["dma_idle"] << 4
            | inputs["tick_locked"] << 5
            | self.pipeline_idle(inputs) << 6
        )
        fixed = {
            ID: 0x474D4231,
            BUILD: CHANNELS | STREAMS << 8 | SLICES << 12,
            CTRL: self.enable,
            COMMIT: self.commit,
            STATUS: status,
            BANK_GEN: self.gen,
            LAST_TX: inputs["last_tx"],
            FRAME: inputs["frame"],
            IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable,
            IRQ_MOD_COUNT: self.mod_count,
            IRQ_MOD_HOLDOFF: self.mod_holdoff,
            RING_PRODUCER: inputs["producer"],
            RING_CONSUMER: self.consumer,
            RING_ERR_SLOT: self.err_slot,
            STICKY_ERR: self.sticky,
            ISSUED_LO: self.issued & MASK32,
            ISSUED_HI: self.issued_latch,
            IQ_OPS_LO: self.iq_ops & MASK32,
            IQ_OPS_HI: self.iq_ops_latch,
            WINDOW_LEN: bank["window_len"],
            TX_PER_FRAME: bank["tpf"],
            FRAME_TABLE_LO: bank["ft_lo"],
            FRAME_TABLE_HI: bank["ft_hi"],
            PITCH: bank["pitch"],
            FORMAT: bank["format"],
            IQ_CTRL: bank["iq_ctrl"],
            IQ_PHASE_INC: bank["phase_inc"],
            LINE_MODE: bank["line_mode"],
        }
        fixed.update(self.ring)
        if addr in fixed:
            value = fixed[addr]
        elif addr in counter_regs:
            value = self.counters[counter_regs[addr]]
        elif CHANNEL <= addr < CHANNEL + 4 * CHANNELS:
            value = bank["channel"][(addr - CHANNEL) // 4]
        elif IQ_COEFF <= addr < IQ_COEFF + 4 * IQ_TAPS:
            value = coeff_word(bank["coeff"][(addr - IQ_COEFF) // 4])
        else:
            value = bank["table"][self.table_index(addr)]
        if addr == ISSUED_LO:
            self.issued_latch_next = self.issued >> 32
        if addr == IQ_OPS_LO:
            self.iq_ops_latch_next = self.iq_ops >> 32
        return value, OKAY

    @staticmethod
    def pipeline_idle(inputs):
        return int(not inputs["recording"] and inputs["busy"] == 0 and inputs["dma_idle"])

    def ring_in_range(self, addr, data, strobe):
        value = merge(self.ring[addr], data, strobe)
        if addr == RING_BASE_LO and value & 0xFFF != 0:
            return False
        if addr == RING_SLOTS and value & 0xFFFF < 2:
            return False
        if addr == RING_SLOT_SHIFT and not 12 <= value & 0x1F <= 17:
            return False

        # The ring with the written value must end at or below 2^40
        ring = dict(self.ring)
        ring[addr] = value
        base = ((ring[RING_BASE_HI] & 0xFF) << 32) | (ring[RING_BASE_LO] & MASK32)
        end = base + (ring[RING_SLOTS] & 0xFFFF) * (1 << (ring[RING_SLOT_SHIFT] & 0x1F))
        return end <= 1 << 40

    def cycle(self, inputs, events, write=None, read=None):
        """One clock cycle: a read sees the state from before the cycle."""
        # Error and count events take effect one cycle after their pulse.
        # The swap and the header error are not delayed.
        staged = self.staged
        self.staged = dict(events)
        events = dict(staged, swap=events["swap"], header_error=events["header_error"],
                      header_slot=events["header_slot"])
        self.issued_latch_next = None
        self.iq_ops_latch_next = None
        read_result = self.read(read, inputs) if read is not None else None
        busy = inputs["busy"]
        write_resp = None
        clears = set()
        w1c_irq = 0
        w1c_sticky = 0
        commit_write = False
        issued_clear = False
        iq_ops_clear = False

        if write is not None:
            addr, data, strobe = write
            bits = strobe_bits(data, strobe)
            if not self.listed(addr):
                write_resp = SLVERR
            elif addr in RING_REGISTERS and (self.enable or not self.pipeline_idle(inputs)
                                             or not self.ring_in_range(addr, data, strobe)):
                write_resp = SLVERR
            elif addr >= WINDOW_LEN and self.locked(busy):
                write_resp = SLVERR
            else:
                write_resp = OKAY
                bank = self.banks[self.shadow]
                if addr == CTRL:
                    self.enable = merge(self.enable, data, strobe) & 1
                elif addr == COMMIT:
                    commit_write = bool(bits & 1)
                elif addr == IRQ_STATUS:
                    w1c_irq = bits & CAUSES
                elif addr == IRQ_ENABLE:
                    self.irq_enable = merge(self.irq_enable, data, strobe) & CAUSES
                elif addr == IRQ_MOD_COUNT:
                    self.mod_count = merge(self.mod_count, data, strobe) & 0xFFFF
                elif addr == IRQ_MOD_HOLDOFF:
                    self.mod_holdoff = merge(self.mod_holdoff, data, strobe) & 0xFFFFFF
                elif addr in RING_REGISTERS:
                    widths = {RING_BASE_LO: MASK32, RING_BASE_HI: 0xFF, RING_SLOTS: 0xFFFF,
                              RING_SLOT_SHIFT: 0x1F}
                    self.ring[addr] = merge(self.ring[addr], data, strobe) & widths[addr]
                    self.consumer_clear = True
                elif addr == RING_CONSUMER:
                    self.consumer = merge(self.consumer, data, strobe) & 0xFFFF
                elif COUNTERS <= addr < STICKY_ERR:
                    clears.add((addr - COUNTERS) // 4)
                elif addr == STICKY_ERR:
                    w1c_sticky = bits & 7
                elif addr == ISSUED_HI:
                    issued_clear = True
                elif addr == CNT_IQ_SAT:
                    clears.add(C_IQ_SAT)
                elif addr == CNT_LOST_COMP:
                    clears.add(C_LOST_COMP)
                elif addr == IQ_OPS_HI:
                    iq_ops_clear = True
                elif CNT_MISSING <= addr < CNT_MISSING + 4 * STREAMS:
                    clears.add(9 + (addr - CNT_MISSING) // 4)
                elif CNT_EXTRA <= addr < CNT_EXTRA + 4 * STREAMS:
                    clears.add(9 + STREAMS + (addr - CNT_EXTRA) // 4)
                elif addr == WINDOW_LEN:
                    bank["window_len"] = merge(bank["window_len"], data, strobe) & 0x7FFF
                elif addr == TX_PER_FRAME:
                    bank["tpf"] = merge(bank["tpf"], data, strobe) & 0x1FFF
                elif addr == FRAME_TABLE_LO:
                    bank["ft_lo"] = merge(bank["ft_lo"], data, strobe)
                elif addr == FRAME_TABLE_HI:
                    bank["ft_hi"] = merge(bank["ft_hi"], data, strobe) & 0xFF
                elif addr == PITCH:
                    bank["pitch"] = merge(bank["pitch"], data, strobe) & 0xFFF
                elif addr == FORMAT:
                    bank["format"] = merge(bank["format"], data, strobe) & 1
                elif addr == IQ_CTRL:
                    bank["iq_ctrl"] = merge(bank["iq_ctrl"], data, strobe) & 0x7
                elif addr == IQ_PHASE_INC:
                    bank["phase_inc"] = merge(bank["phase_inc"], data, strobe) & 0xFFFF
                elif addr == LINE_MODE:
                    bank["line_mode"] = merge(bank["line_mode"], data, strobe) & 0x3
                elif IQ_COEFF <= addr < IQ_COEFF + 4 * IQ_TAPS:
                    i = (addr - IQ_COEFF) // 4
                    bank["coeff"][i] = merge(bank["coeff"][i], data, strobe) & 0x3FFFF
                elif CHANNEL <= addr < CHANNEL + 4 * CHANNELS:
                    g = (addr - CHANNEL) // 4
                    bank["channel"][g] = merge(bank["channel"][g], data, strobe) & 0x3FFF010F
                elif self.table_index(addr) is not None:
                    index = self.table_index(addr)
                    mask = 0x1FFFF if 260 <= index < 325 else 0xFFFF
                    bank["table"][index] = merge(bank["table"][index], data, strobe) & mask

        if getattr(self, "consumer_clear", False):
            self.consumer = 0
            self.consumer_clear = False

        # Counters, with the increment of a clearing cycle kept
        increments = [0] * len(self.counters)
        increments[C_TRIG_OVERRUN] = events["overrun"]
        increments[C_REC_REJECT] = events["reject"]
        increments[C_REC_LATE] = events["late"]
        increments[C_REC_BUS_ERR] = events["record_bus_error"]
        increments[C_LINE_DROP] = events["line_drop"]
        increments[C_BUS_ERR] = events["bus_error"]
        increments[C_WIN_FAULT] = bin(events["fault"]).count("1")
        increments[C_TRANSMITS] = events["accept"]
        increments[C_RECORDS] = events["record_done"]
        for s in range(STREAMS):
            increments[9 + s] = events["missing"] >> s & 1
            increments[9 + STREAMS + s] = events["extra"][s]
        increments[C_IQ_SAT] = events["iq_sat"]
        increments[C_LOST_COMP] = events["lost"]
        for k, increment in enumerate(increments):
            if k in clears:
                self.counters[k] = increment
            else:
                self.counters[k] = min(self.counters[k] + increment, MASK32)

        # Record-done moderation
        moderated = False
        if events["record_done"]:
            self.unsignalled += 1
            if self.unsignalled >= max(self.mod_count_before, 1):
                moderated = True
        if self.holdoff_run and self.mod_holdoff_before and self.elapsed == self.mod_holdoff_before:
            moderated = True
        if moderated:
            self.unsignalled = 0
            self.holdoff_run = False
            self.elapsed = 0
        elif events["record_done"] and not self.holdoff_run:
            self.holdoff_run = True
            self.elapsed = 1
        elif self.holdoff_run:
            self.elapsed += 1

        causes = (
            moderated << RECORD_DONE
            | events["overrun"] << TRIG_OVERRUN
            | (events["reject"] | events["late"] | events["record_bus_error"]) << RECORD_ERROR
            | events["line_drop"] << LINE_DROP
            | events["bus_error"] << BUS_ERROR
            | bool(events["missing"] or any(events["extra"])) << STREAM_ERROR
            | bool(events["fault"] or events["tag_error"]) << FAULT
            | bool(events["lost"]) << COMPOUND_LOSS
        )
        self.irq_status = (self.irq_status & ~w1c_irq) | causes
        self.sticky = ((self.sticky & ~w1c_sticky) | bool(events["fault"])
                       | bool(events["tag_error"]) << 1 | bool(events["lost"]) << 2)

        if events["header_error"]:
            self.err_slot = 1 << 31 | events["header_slot"]

        if issued_clear:
            self.issued = events["issue"]
        else:
            self.issued = (self.issued + events["issue"]) % (1 << 48)
        if self.issued_latch_next is not None:
            self.issued_latch = self.issued_latch_next

        if iq_ops_clear:
            self.iq_ops = events["iq_ops"]
        else:
            self.iq_ops = (self.iq_ops + events["iq_ops"]) % (1 << 64)
        if self.iq_ops_latch_next is not None:
            self.iq_ops_latch = self.iq_ops_latch_next

        # Commit and swap; a commit of the swap cycle stays pending
        if events["swap"]:
            self.active ^= 1
            self.gen = (self.gen + 1) & 0xFFFF
            self.commit = 0
        if commit_write:
            self.commit = 1
        return read_result, write_resp

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def begin_cycle(self):
        self.mod_count_before = self.mod_count
        self.mod_holdoff_before = self.mod_holdoff


# ============================================================================
# Environment
# ============================================================================


class Env:
    """Drives the DUT and the model in the same cycles."""

    def __init__(self, dut):
        self.dut = dut
        self.model = RegsModel()
        self.inputs = {
            "busy": 0,
            "dma_idle": 1,
            "recording": 0,
            "tick_locked": 0,
            "frame": 0xFFFF,
            "last_tx": 0,
            "producer": 0,
        }
        self.pending_reads = []
        self.pending_writes = []
        self.accepted_write = None
        self.accepted_read = None
        self.read_decoded = False
        self.ring_clears = 0
        self.now = 0
        self.write_answers = []
        self.read_answers = []
        self.last_write_resp = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        self.drive_idle()
        self.dut.i_rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()
        # The table RAMs load their reset values after reset
        await self.idle(340)

    def drive_idle(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, f"i_axil_{name}").value = 0
        dut.i_axil_awaddr.value = 0
        dut.i_axil_awprot.value = 0
        dut.i_axil_wdata.value = 0
        dut.i_axil_wstrb.value = 0
        dut.i_axil_araddr.value = 0
        dut.i_axil_arprot.value = 0
        dut.i_axil_bready.value = 1
        dut.i_axil_rready.value = 1
        dut.i_table_req.value = 0
        dut.i_table_bank.value = 0
        dut.i_table_addr.value = 0
        dut.i_upper_req.value = 0
        dut.i_upper_bank.value = 0
        dut.i_upper_addr.value = 0
        self.drive_inputs(EVENT_DEFAULTS)

    def drive_inputs(self, events):
        dut = self.dut
        dut.i_ring_producer.value = self.inputs["producer"]
        dut.i_dma_idle.value = self.inputs["dma_idle"]
        dut.i_recording.value = self.inputs["recording"]
        dut.i_tick_locked.value = self.inputs["tick_locked"]
        dut.i_frame.value = self.inputs["frame"]
        dut.i_last_tx.value = self.inputs["last_tx"]
        dut.i_bank_busy.value = self.inputs["busy"]
        dut.i_swap.value = events["swap"]
        dut.i_accept.value = events["accept"]
        dut.i_overrun.value = events["overrun"]
        dut.i_record_reject_event.value = events["reject"]
        dut.i_record_late_event.value = events["late"]
        dut.i_record_bus_error_event.value = events["record_bus_error"]
        dut.i_missing_event.value = events["missing"]
        for s in range(STREAMS):
            dut.i_extra_count[s].value = events["extra"][s]
        dut.i_fault_event.value = events["fault"]
        dut.i_tag_error_event.value = events["tag_error"]
        dut.i_issue_increment.value = events["issue"]
        dut.i_iq_ops_increment.value = events["iq_ops"]
        dut.i_iq_sat_increment.value = events["iq_sat"]
        dut.i_lost_comp_count.value = events["lost"]
        dut.i_record_done.value = events["record_done"]
        dut.i_line_drop_event.value = events["line_drop"]
        dut.i_bus_error_event.value = events["bus_error"]
        dut.i_header_error.value = events["header_error"]
        dut.i_header_error_slot.value = events["header_slot"]

    async def cycle(self, write=None, read=None, **overrides):
        """One cycle with optional write and read requests presented."""
        dut = self.dut
        events = dict(EVENT_DEFAULTS)
        events.update(overrides)
        self.drive_inputs(events)

        if write is not None:
            addr, data, strobe = write
            dut.i_axil_awvalid.value = 1
            dut.i_axil_wvalid.value = 1
            dut.i_axil_awaddr.value = addr
            dut.i_axil_wdata.value = data
            dut.i_axil_wstrb.value = strobe
        else:
            dut.i_axil_awvalid.value = 0
            dut.i_axil_wvalid.value = 0
        if read is not None:
            dut.i_axil_arvalid.value = 1
            dut.i_axil_araddr.value = read
        else:
            dut.i_axil_arvalid.value = 0

        # Handshakes and combinational outputs settle before the edge
        await Timer(1, unit="ns")
        write_taken = write is not None and bool(
            int(dut.o_axil_awready.value) and int(dut.o_axil_wready.value)
        )
        read_taken = read is not None and bool(int(dut.o_axil_arready.value))
        self.ring_clears += int(dut.o_ring_clear.value)

        # A write or read is performed in the cycle after its acceptance. An
        # IQ_COEFF read is performed one cycle later, and an IQ_COEFF or
        # CHANNEL write that is not refused waits with it when accepted in its
        # cycle.
        self.model.begin_cycle()
        performed_write, performed_read = self.accepted_write, self.accepted_read
        held_write = held_read = None
        if performed_read is not None and coeff_address(performed_read) and not self.read_decoded:
            held_read, performed_read = performed_read, None
            waiting_kind = (coeff_address(performed_write[0])
                            or CHANNEL <= performed_write[0] < CHANNEL + 4 * CHANNELS
                            ) if performed_write is not None else False
            if waiting_kind and not self.model.locked(self.inputs["busy"]):
                held_write, performed_write = performed_write, None
        self.read_decoded = held_read is not None
        read_result, write_resp = self.model.cycle(self.inputs, events, performed_write, performed_read)
        if performed_read is not None:
            self.pending_reads.append((performed_read, read_result))
        if performed_write is not None:
            self.pending_writes.append((performed_write, write_resp))
        assert not (write_taken and held_write is not None), "write taken while another waits"
        assert not (read_taken and held_read is not None), "read taken while another waits"
        self.accepted_write = write if write_taken else held_write
        self.accepted_read = read if read_taken else held_read

        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        self.now += 1
        if int(dut.o_axil_bvalid.value) and self.pending_writes:
            write_done, expected = self.pending_writes.pop(0)
            self.write_answers.append((write_done[0], self.now))
            got = int(dut.o_axil_bresp.value)
            assert got == expected, f"write {write_done[0]:#06x}: bresp {got}, model {expected}"
            self.last_write_resp = got
        if int(dut.o_axil_rvalid.value) and self.pending_reads:
            addr, (value, resp) = self.pending_reads.pop(0)
            self.read_answers.append((addr, self.now))
            got = int(dut.o_axil_rdata.value)
            got_resp = int(dut.o_axil_rresp.value)
            assert got_resp == resp, f"read {addr:#06x}: rresp {got_resp}, model {resp}"
            assert got == value, f"read {addr:#06x}: {got:#x}, model {value:#x}"
        assert int(dut.o_irq.value) == self.model.irq(), "o_irq differs from the model"
        return write_taken, read_taken

    async def idle(self, cycles=1, **overrides):
        for _ in range(cycles):
            await self.cycle(**overrides)

    async def write(self, addr, data, strobe=0xF, **overrides):
        while True:
            taken, _ = await self.cycle(write=(addr, data, strobe), **overrides)
            if taken:
                break
        await self.drain()

    async def read(self, addr, **overrides):
        while True:
            _, taken = await self.cycle(read=addr, **overrides)
            if taken:
                break
        await self.drain()

    def outstanding(self):
        return bool(self.pending_reads or self.pending_writes or self.accepted_write is not None
                    or self.accepted_read is not None)

    async def drain(self):
        for _ in range(8):
            if not self.outstanding():
                return
            await self.cycle()
        assert not self.outstanding(), "response missing"

    async def settle(self, limit):
        for _ in range(limit):
            if not self.outstanding():
                return
            await self.cycle()
        assert not self.outstanding(), f"response missing after {limit} cycles"

    def forget(self):
        self.pending_reads.clear()
        self.pending_writes.clear()
        self.accepted_write = None
        self.accepted_read = None
        self.read_decoded = False

    async def reset(self, cycles=2):
        """Reset with the ports idle, then count cycles from the first one out of reset."""
        self.drive_idle()
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()
        self.forget()
        self.now = 1
        self.write_answers.clear()
        self.read_answers.clear()


class TableEnables:
    """Counts the cycles in which each table RAM is enabled."""

    def __init__(self, dut):
        self.dut = dut
        self.rams = [dut.u_table.g_table[bank].u_table for bank in range(2)]
        self.counts = [0, 0]

    async def run(self):
        dut = self.dut
        while True:
            # Stimulus changes at the falling edge, so sample just before the rising edge
            await FallingEdge(dut.i_clk)
            await Timer(4, unit="ns")
            if str(dut.i_rst_n.value) != "1":
                continue
            for bank, ram in enumerate(self.rams):
                enable = str(ram.i_en.value)
                assert enable in ("0", "1"), f"table RAM {bank}: enable {enable} after reset"
                self.counts[bank] += enable == "1"

    def expect(self, counts, step):
        assert self.counts == counts, f"{step}: table RAM enables {self.counts}, expected {counts}"


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def reset_values(dut):
    """Every global register and a sample of banked entries read their reset values."""
    env = Env(dut)
    await env.start()
    for addr in list(range(0, 0x50, 4)) + list(range(0x50, 0xCC, 4)):
        await env.read(addr)
    for addr in (WINDOW_LEN, TX_PER_FRAME, FRAME_TABLE_LO, FRAME_TABLE_HI, PITCH, FORMAT,
                 IQ_CTRL, IQ_PHASE_INC):
        await env.read(addr)
    for g in (0, 1, 15, 16, 17, CHANNELS - 1):
        await env.read(CHANNEL + 4 * g)
    for index in (0, 64, 65, 259):
        await env.read(GAIN + 4 * index)
    for k in (0, 64):
        await env.read(DEPTH_WEIGHT + 4 * k)


@cocotb.test()
async def unlisted_addresses(dut):
    """Addresses off the map return SLVERR on reads and writes and change nothing."""
    env = Env(dut)
    await env.start()
    bad = [0x004C, 0x0002, 0x00D0, 0x0100, 0x0FFC, 0x1024, CHANNEL + 4 * CHANNELS,
           GAIN + 4 * 260, 0x18FC, DEPTH_WEIGHT + 4 * 65, 0x1AFC, IQ_COEFF + 4 * IQ_TAPS,
           IQ_COEFF + 2, 0x1FFC, UPPER_GAIN + 4 * UPPER_ENTRIES, UPPER_GAIN + 2, 0xFFFC,
           CNT_MISSING + 4 * STREAMS, CNT_EXTRA + 4 * STREAMS]
    for addr in bad:
        await env.write(addr, 0xFFFFFFFF)
        await env.read(addr)
    for addr in (CTRL, IRQ_ENABLE, WINDOW_LEN, PITCH, IQ_PHASE_INC, IQ_COEFF + 4 * (IQ_TAPS - 1)):
        await env.read(addr)


@cocotb.test()
async def byte_strobes(dut):
    """Bytes whose strobe is low keep their value, table entries included."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 11)
    targets = [IRQ_MOD_HOLDOFF, IRQ_MOD_COUNT, RING_BASE_LO, WINDOW_LEN, FRAME_TABLE_LO,
               CHANNEL + 4 * 5, CHANNEL + 4 * (CHANNELS - 1), GAIN + 4 * 7, GAIN + 4 * 259,
               DEPTH_WEIGHT, DEPTH_WEIGHT + 4 * 64, IQ_CTRL, IQ_PHASE_INC, IQ_COEFF,
               IQ_COEFF + 4 * 37]
    for addr in targets:
        for _ in range(4):
            await env.write(addr, rng.getrandbits(32), rng.getrandbits(4))
            await env.read(addr)


@cocotb.test()
async def commit_swap_lock(dut):
    """COMMIT locks the shadow bank, a swap clears it, and in-flight windows keep the lock."""
    env = Env(dut)
    await env.start()

    await env.write(PITCH, 77)
    await env.write(COMMIT, 1)
    await env.read(COMMIT)
    await env.read(STATUS)
    await env.write(PITCH, 99)
    await env.write(GAIN + 4 * 3, 1234)
    await env.write(CHANNEL + 8, 0x0100)
    await env.read(PITCH)

    # The swap makes bank 1 active; windows on bank 0 keep bank 0 locked
    env.inputs["busy"] = 0b01
    await env.cycle(swap=1)
    await env.read(BANK_GEN)
    await env.read(STATUS)
    await env.write(PITCH, 55)
    await env.read(PITCH)
    env.inputs["busy"] = 0b10
    await env.idle(1)
    await env.write(PITCH, 55)
    await env.write(GAIN + 4 * 3, 4321)
    await env.read(PITCH)
    await env.read(GAIN + 4 * 3)
    await env.read(STATUS)
    assert int(dut.o_active_bank.value) == 1
    assert int(dut.o_pitch[1].value) == 77, "committed pitch is not active"

    # A commit performed in the swap cycle stays pending for the next frame
    # start. The write is performed one cycle after it is accepted, so it is
    # accepted in the cycle before the swap.
    await env.write(COMMIT, 1)
    await env.idle(1)
    generation = env.model.gen
    taken, _ = await env.cycle(write=(COMMIT, 1, 0xF))
    assert taken, "COMMIT not accepted in the cycle before the swap"
    await env.cycle(swap=1)
    assert env.model.gen == generation + 1 and env.model.commit == 1
    await env.drain()
    await env.read(COMMIT)
    await env.read(BANK_GEN)
    await env.read(STATUS)


@cocotb.test()
async def channel_write_then_commit(dut):
    """A channel word written just before a COMMIT and a swap is in the bank that becomes active."""
    env = Env(dut)
    await env.start()
    model = env.model

    def check_channels(step):
        active = model.active
        assert int(dut.o_active_bank.value) == active, f"{step}: active bank"
        for bank in range(2):
            dead = int(dut.o_dead[bank].value)
            for g in range(CHANNELS):
                word = model.banks[bank]["channel"][g]
                assert (dead >> g & 1) == (word >> 8 & 1), f"{step}: dead bit {g} of bank {bank}"
        for g in range(CHANNELS):
            word = model.banks[active]["channel"][g]
            offset = word >> 16 & 0x3FFF
            offset -= 0x4000 if offset & 0x2000 else 0
            assert int(dut.o_remap[g].value) == word & 0xF, f"{step}: lane of channel {g}"
            assert dut.o_offset[g].value.to_signed() == offset, f"{step}: offset of channel {g}"

    # Each write is presented again as soon as the previous response is taken,
    # and the swap follows the COMMIT in the next cycle.
    await env.write(CHANNEL + 4 * 5, 0x2ABC_0107)
    await env.write(CHANNEL + 4 * (CHANNELS - 1), 0x0000_0100, strobe=0x2)
    await env.write(COMMIT, 1)
    await env.cycle(swap=1)
    await env.idle(1)
    check_channels("after the swap")
    await env.read(CHANNEL + 4 * 5)

    # The new shadow bank takes a write and a read right behind it
    await env.write(CHANNEL + 4 * 6, 0x1FFF_0003, strobe=0xC)
    await env.read(CHANNEL + 4 * 6)
    await env.idle(1)
    check_channels("shadow write")


@cocotb.test()
async def interrupts_and_sticky(dut):
    """Causes are sticky, clear by W1C, and a cause set in the clearing cycle stays."""
    env = Env(dut)
    await env.start()
    await env.write(IRQ_ENABLE, 0x7F)
    await env.idle(1, overrun=1)
    await env.idle(1, line_drop=1, fault=0b100)
    await env.idle(1, extra=(0, 2, 0, 0), tag_error=0b1)
    await env.read(IRQ_STATUS)
    await env.read(STICKY_ERR)
    await env.write(IRQ_STATUS, 1 << TRIG_OVERRUN)
    await env.read(IRQ_STATUS)

    # Clearing write performed in the cycle the cause sets again, one cycle
    # after its pulse, so accepted with the pulse
    taken, _ = await env.cycle(write=(IRQ_STATUS, 1 << LINE_DROP, 0xF), line_drop=1)
    assert taken, "clearing write not taken in the cycle of the pulse"
    await env.drain()
    await env.read(IRQ_STATUS)
    await env.write(STICKY_ERR, 0b11)
    await env.read(STICKY_ERR)

    # Sticky clear performed in the cycle its bit sets keeps the bit, and one
    # performed a cycle later clears it
    taken, _ = await env.cycle(write=(STICKY_ERR, 0b01, 0xF), fault=0b10)
    assert taken, "sticky clear not taken in the cycle of the pulse"
    await env.drain()
    assert env.model.sticky & 0b01, "model lost the window fault"
    await env.read(STICKY_ERR)
    await env.write(STICKY_ERR, 0b01)
    await env.cycle(tag_error=0b1)
    taken, _ = await env.cycle(write=(STICKY_ERR, 0b10, 0xF))
    assert taken, "sticky clear not taken in the cycle after the pulse"
    await env.drain()
    assert env.model.sticky == 0, "model kept the tag mismatch"
    await env.read(STICKY_ERR)
    await env.write(IRQ_ENABLE, 0)
    await env.write(IRQ_STATUS, 0x7F)
    await env.read(IRQ_STATUS)


@cocotb.test()
async def counters_clear(dut):
    """Counters count events, clear on any write, and keep the increment of the clearing cycle."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 12)
    for _ in range(60):
        await env.idle(
            1,
            overrun=rng.random() < 0.3,
            reject=rng.random() < 0.2,
            late=rng.random() < 0.2,
            record_bus_error=rng.random() < 0.2,
            line_drop=rng.random() < 0.3,
            bus_error=rng.random() < 0.3,
            header_error=rng.random() < 0.2,
            header_slot=rng.getrandbits(16),
            fault=rng.getrandbits(SLICES) if rng.random() < 0.3 else 0,
            accept=rng.random() < 0.3,
            record_done=rng.random() < 0.3,
            missing=rng.getrandbits(STREAMS),
            extra=tuple(rng.randrange(4) for _ in range(STREAMS)),
            issue=rng.randrange(33),
        )
    await env.idle(3)
    for addr in list(range(COUNTERS, STICKY_ERR, 4)) + [RING_ERR_SLOT]:
        await env.read(addr)
    for s in range(STREAMS):
        await env.read(CNT_MISSING + 4 * s)
        await env.read(CNT_EXTRA + 4 * s)
    await env.read(ISSUED_LO)
    await env.read(ISSUED_HI)

    # Clear performed with an increment in the same cycle, one cycle after
    # its pulse, so accepted with the pulse
    for addr, event in ((COUNTERS + 4 * C_TRANSMITS, {"accept": 1}),
                        (CNT_EXTRA + 4, {"extra": (0, 3, 0, 0)}),
                        (COUNTERS + 4 * C_LINE_DROP, {})):
        taken, _ = await env.cycle(write=(addr, 0, 0x0), **event)
        assert taken, f"clearing write of {addr:#06x} not taken in the cycle of the pulse"
        await env.drain()
        await env.read(addr)

    # ISSUED_HI clears all 48 bits and keeps the increment
    taken, _ = await env.cycle(write=(ISSUED_HI, 0, 0xF), issue=5)
    assert taken, "ISSUED_HI write not taken in the cycle of the pulse"
    await env.drain()
    await env.read(ISSUED_LO)
    await env.read(ISSUED_HI)


@cocotb.test()
async def moderation(dut):
    """RECORD_DONE sets at IRQ_MOD_COUNT records or IRQ_MOD_HOLDOFF cycles after the first."""
    env = Env(dut)
    await env.start()
    await env.write(IRQ_ENABLE, 1 << RECORD_DONE)
    await env.write(IRQ_MOD_COUNT, 3)
    for _ in range(2):
        await env.idle(1, record_done=1)
        await env.idle(2)
    await env.read(IRQ_STATUS)
    await env.idle(1, record_done=1)
    await env.read(IRQ_STATUS)
    await env.write(IRQ_STATUS, 1)

    # Holdoff timer from the first unsignalled record
    await env.write(IRQ_MOD_COUNT, 100)
    await env.write(IRQ_MOD_HOLDOFF, 20)
    await env.idle(1, record_done=1)
    for _ in range(24):
        await env.read(IRQ_STATUS)
    await env.write(IRQ_STATUS, 1)

    # Count of zero acts as one
    await env.write(IRQ_MOD_COUNT, 0)
    await env.write(IRQ_MOD_HOLDOFF, 0)
    await env.idle(1, record_done=1)
    await env.read(IRQ_STATUS)


@cocotb.test()
async def ring_geometry(dut):
    """Ring registers take writes only while disabled and idle, and a write clears the indexes."""
    env = Env(dut)
    await env.start()
    await env.write(RING_CONSUMER, 9)
    await env.write(CTRL, 1)
    await env.write(RING_SLOTS, 8)
    await env.read(RING_SLOTS)
    await env.write(CTRL, 0)
    env.inputs["dma_idle"] = 0
    await env.write(RING_SLOTS, 8)
    env.inputs["dma_idle"] = 1
    await env.idle(1)
    clears = env.ring_clears
    await env.write(RING_SLOTS, 8)
    # The clear pulse is registered and comes in the cycle after the write
    await env.idle(1)
    assert env.ring_clears == clears + 1, "no ring clear pulse"
    await env.read(RING_SLOTS)
    await env.read(RING_CONSUMER)
    for addr in RING_REGISTERS:
        await env.write(addr, 0xFFFFFFFF)
        await env.read(addr)
    env.inputs["producer"] = 5
    await env.read(RING_PRODUCER)


@cocotb.test()
async def ring_idle_rule(dut):
    """Ring writes are refused with no effect while any window is between
    acceptance and the ring, and the idle status bit shows when they are taken."""
    env = Env(dut)
    await env.start()
    await env.write(RING_SLOTS, 8)
    await env.write(RING_CONSUMER, 5)
    busy_states = [
        {"recording": 1},
        {"busy": 0b01},
        {"busy": 0b10},
        {"dma_idle": 0},
        {"recording": 1, "busy": 0b11, "dma_idle": 0},
    ]
    for state in busy_states:
        env.inputs.update({"recording": 0, "busy": 0, "dma_idle": 1})
        env.inputs.update(state)
        await env.idle(1)
        clears = env.ring_clears
        await env.read(STATUS)
        for addr, value in ((RING_SLOTS, 12), (RING_SLOT_SHIFT, 13), (RING_BASE_LO, 0x2000),
                            (RING_BASE_HI, 0x3)):
            await env.write(addr, value)
            await env.read(addr)
        await env.idle(2)
        assert env.ring_clears == clears, f"ring cleared by a refused write in {state}"
        await env.read(RING_CONSUMER)

    # A window that has not opened its first line still holds the write off
    env.inputs.update({"recording": 0, "busy": 0b01, "dma_idle": 1})
    await env.write(RING_SLOTS, 16)
    env.inputs.update({"busy": 0})
    await env.read(STATUS)
    clears = env.ring_clears
    await env.write(RING_SLOTS, 16)
    await env.idle(2)
    assert env.ring_clears == clears + 1, "no ring clear pulse"
    await env.read(RING_SLOTS)
    await env.read(RING_CONSUMER)


@cocotb.test()
async def ring_ranges(dut):
    """Ring geometry outside its ranges is refused and leaves every register unchanged."""
    env = Env(dut)
    await env.start()
    cases = [
        (RING_SLOTS, 2, 0xF), (RING_SLOTS, 1, 0xF), (RING_SLOTS, 0, 0xF), (RING_SLOTS, 0xFFFF, 0xF),
        (RING_SLOTS, 0x0100, 0xF), (RING_SLOTS, 0x0000, 0b0010), (RING_SLOTS, 0x0001, 0b0001),
        (RING_SLOTS, 0xABCD0003, 0xF),
        (RING_SLOT_SHIFT, 12, 0xF), (RING_SLOT_SHIFT, 11, 0xF), (RING_SLOT_SHIFT, 16, 0xF),
        (RING_SLOT_SHIFT, 17, 0xF), (RING_SLOT_SHIFT, 18, 0xF), (RING_SLOT_SHIFT, 0, 0xF), (RING_SLOT_SHIFT, 31, 0xF),
        (RING_SLOT_SHIFT, 0x2D, 0xF), (RING_SLOT_SHIFT, 0x0E00, 0b0010),
        (RING_BASE_LO, 0x1000, 0xF), (RING_BASE_LO, 0x1001, 0xF), (RING_BASE_LO, 0x800, 0xF),
        (RING_BASE_LO, 0xFFFFF000, 0xF), (RING_BASE_LO, 0x0000_0F00, 0b0010),
        (RING_BASE_LO, 0x0012_0000, 0b0100),
        (RING_BASE_HI, 0xFF, 0xF), (RING_BASE_HI, 0xFFFFFFFF, 0xF),
    ]
    outcomes = set()
    for addr, value, strobe in cases:
        await env.write(RING_CONSUMER, 7)
        clears = env.ring_clears
        in_range = env.model.ring_in_range(addr, value, strobe)
        outcomes.add((addr, in_range))
        await env.write(addr, value, strobe)
        await env.idle(2)
        assert env.ring_clears == clears + int(in_range), f"ring clear for {addr:#x} = {value:#x}"
        for register in RING_REGISTERS + (RING_CONSUMER,):
            await env.read(register)
    for addr in (RING_SLOTS, RING_SLOT_SHIFT, RING_BASE_LO):
        assert {(addr, True), (addr, False)} <= outcomes, f"{addr:#x}: both outcomes not exercised"


@cocotb.test()
async def ring_end(dut):
    """A ring that would run past 2^40 is refused, whichever register the write
    completes it with, and a ring that ends exactly at 2^40 is taken."""
    env = Env(dut)
    await env.start()
    cases = [
        (RING_SLOTS, 2, True),
        (RING_BASE_LO, 0xFFFFF000, True),
        (RING_BASE_HI, 0xFF, False),
        (RING_BASE_LO, 0xFFFE0000, True),
        (RING_BASE_HI, 0xFF, True),
        (RING_SLOTS, 3, False),
        (RING_SLOT_SHIFT, 15, True),
        (RING_SLOTS, 4, True),
        (RING_SLOTS, 5, False),
        (RING_SLOT_SHIFT, 16, False),
        (RING_BASE_LO, 0xFFFF0000, False),
        (RING_BASE_LO, 0, True),
        (RING_SLOTS, 0xFFFF, True),
        (RING_SLOT_SHIFT, 16, True),
        (RING_BASE_HI, 0xFE, True),
        (RING_BASE_LO, 0xFFFFF000, True),
        (RING_BASE_HI, 0xFF, False),
    ]
    for addr, value, accepted in cases:
        assert env.model.ring_in_range(addr, value, 0xF) == accepted, f"case {addr:#x} = {value:#x}"
        clears = env.ring_clears
        await env.write(addr, value)
        await env.idle(2)
        assert env.ring_clears == clears + int(accepted), f"ring clear for {addr:#x} = {value:#x}"
        for register in RING_REGISTERS:
            await env.read(register)


@cocotb.test()
async def ring_end_every_shift(dut):
    """At every slot shift a ring of two slots that ends exactly at 2^40 is
    taken, and one slot more, a larger shift or a base one page higher is refused."""
    env = Env(dut)
    await env.start()
    for shift in range(12, 18):
        top = (1 << 40) - (2 << shift)
        cases = [
            (RING_BASE_HI, 0, True),
            (RING_BASE_LO, 0, True),
            (RING_SLOTS, 2, True),
            (RING_SLOT_SHIFT, shift, True),
            (RING_BASE_HI, top >> 32, True),
            (RING_BASE_LO, top & MASK32, True),
            (RING_SLOTS, 3, False),
            (RING_SLOT_SHIFT, shift + 1, False),
            (RING_BASE_LO, (top & MASK32) + 0x1000, False),
        ]
        for addr, value, accepted in cases:
            case = f"shift {shift}: {addr:#x} = {value:#x}"
            clears = env.ring_clears
            await env.write(addr, value)
            await env.idle(2)
            assert env.last_write_resp == (0 if accepted else 2), f"{case}: bresp {env.last_write_resp}"
            assert env.ring_clears == clears + int(accepted), f"{case}: ring clear"
            for register in RING_REGISTERS:
                await env.read(register)
        assert int(dut.o_ring_slot_shift.value) == shift, f"shift {shift}: o_ring_slot_shift"
        assert int(dut.o_ring_slots.value) == 2, f"shift {shift}: o_ring_slots"
        assert int(dut.o_ring_base.value) == top, f"shift {shift}: o_ring_base"


@cocotb.test()
async def read_write_same_cycle(dut):
    """A read accepted with a write in the same cycle returns the value from before the write."""
    env = Env(dut)
    await env.start()
    for addr, data in ((IRQ_MOD_HOLDOFF, 0x1234), (PITCH, 300), (CHANNEL + 12, 0x00010105),
                       (GAIN + 4 * 100, 777), (COUNTERS + 4 * C_TRANSMITS, 0)):
        await env.idle(1, accept=1)
        write_taken = read_taken = False
        while not (write_taken and read_taken):
            write_taken, read_taken = await env.cycle(write=(addr, data, 0xF), read=addr)
        await env.drain()
        await env.read(addr)


@cocotb.test()
async def table_port(dut):
    """Corrector reads return the entry one cycle later and host table reads wait for them."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 13)
    entries = {}
    for index in rng.sample(range(325), 12):
        value = rng.getrandbits(16 if index < 260 else 17)
        addr = GAIN + 4 * index if index < 260 else DEPTH_WEIGHT + 4 * (index - 260)
        await env.write(addr, value)
        entries[index] = value

    # Commit and swap, so the written bank becomes active and the corrector reads it
    await env.write(COMMIT, 1)
    env.inputs["busy"] = 0b10
    await env.idle(1)
    await env.cycle(swap=1)
    await env.idle(1)
    for index, value in entries.items():
        dut.i_table_req.value = 1
        dut.i_table_bank.value = 1
        dut.i_table_addr.value = index
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_table_req.value = 0
        got = int(dut.o_table_data.value)
        assert got == value, f"table entry {index}: {got}, expected {value}"

    # A host read of the shadow bank waits while the corrector reads it
    env.inputs["busy"] = 0b11
    dut.i_table_req.value = 1
    dut.i_table_bank.value = 0
    dut.i_table_addr.value = 0
    while True:
        _, taken = await env.cycle(read=GAIN + 4 * 5)
        if taken:
            break
    accepted = env.now - 1
    corrector_reads = 4
    for _ in range(corrector_reads):
        await env.cycle()
    assert env.pending_reads, "host read finished while the corrector held the bank"
    dut.i_table_req.value = 0
    env.read_answers.clear()
    await env.drain()

    # One cycle added for each corrector read in the cycle the host read needs
    answered = env.read_answers[0][1] - accepted
    assert answered == 3 + corrector_reads, f"host read answered {answered} cycles after acceptance"


@cocotb.test()
async def table_ram_enables(dut):
    """Table RAMs are enabled only for the reset load and for real table accesses."""
    env = Env(dut)
    enables = TableEnables(dut)
    cocotb.start_soon(enables.run())
    await env.start()

    # Reset load writes every entry of both banks once
    expected = [325, 325]
    enables.expect(expected, "reset load")
    await env.idle(200)
    enables.expect(expected, "idle")

    # Other registers and unlisted table addresses
    await env.write(PITCH, 40)
    await env.read(PITCH)
    await env.write(CHANNEL + 4 * 9, 0x0103)
    await env.read(CHANNEL + 4 * 9)
    await env.read(STATUS)
    await env.write(GAIN + 4 * 260, 0x1234)
    await env.read(GAIN + 4 * 260)
    await env.write(DEPTH_WEIGHT + 4 * 65, 0x1234)
    await env.read(DEPTH_WEIGHT + 4 * 65)
    await env.idle(20)
    enables.expect(expected, "non-table registers")

    # Host accesses go to the shadow bank, one access each
    rng = random.Random(simulation.seed() + 14)
    indexes = rng.sample(range(325), 10)
    for index in indexes:
        addr = GAIN + 4 * index if index < 260 else DEPTH_WEIGHT + 4 * (index - 260)
        await env.write(addr, rng.getrandbits(32))
        expected[1] += 1
    for index in indexes[:6]:
        addr = GAIN + 4 * index if index < 260 else DEPTH_WEIGHT + 4 * (index - 260)
        await env.read(addr)
        expected[1] += 1
    await env.idle(20)
    enables.expect(expected, "host table writes and reads")

    # A write of some bytes of an entry reads it first
    await env.write(GAIN + 4 * 17, 0xAB00, 0b0010)
    await env.read(GAIN + 4 * 17)
    expected[1] += 3
    await env.idle(20)
    enables.expect(expected, "partial table write")

    # Corrector reads of the active bank, one access each
    env.inputs["busy"] = 0b01
    await env.idle(1)
    dut.i_table_bank.value = 0
    for index in range(0, 325, 27):
        dut.i_table_req.value = 1
        dut.i_table_addr.value = index
        await env.cycle()
        expected[0] += 1
    dut.i_table_req.value = 0
    await env.idle(20)
    enables.expect(expected, "corrector reads")

    # A locked shadow bank refuses the write without an access
    await env.write(COMMIT, 1)
    await env.write(GAIN + 4 * 30, 0x5555)
    await env.read(GAIN + 4 * 30)
    expected[1] += 1
    await env.idle(50)
    enables.expect(expected, "locked bank")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during traffic returns every register to reset, and the first cycle after accepts."""
    env = Env(dut)
    await env.start()
    await env.write(CTRL, 1)
    await env.write(IRQ_ENABLE, 0x7F)
    await env.idle(3, overrun=1, record_done=1)

    # Reset with a write address held and its data not yet taken
    dut.i_axil_awvalid.value = 1
    dut.i_axil_awaddr.value = PITCH
    await Timer(1, unit="ns")
    assert int(dut.o_axil_awready.value) == 1, "write address not taken"
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    await env.reset()
    await Timer(1, unit="ns")
    for name in ("o_axil_awready", "o_axil_wready", "o_axil_arready"):
        assert int(getattr(dut, name).value) == 1, f"{name} low in the first cycle after reset"
    taken, _ = await env.cycle(write=(CTRL, 1, 0xF))
    assert taken, "write not accepted in the first cycle after reset"
    await env.drain()
    await env.read(PITCH)
    await env.write(CTRL, 1)
    await env.write(IRQ_ENABLE, 0x7F)
    await env.idle(3, overrun=1, record_done=1)

    # Reset with a write and its data presented
    dut.i_axil_awvalid.value = 1
    dut.i_axil_wvalid.value = 1
    dut.i_axil_awaddr.value = PITCH
    dut.i_axil_wdata.value = 123
    dut.i_axil_wstrb.value = 0xF
    dut.i_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    for name in ("o_axil_awready", "o_axil_wready", "o_axil_arready", "o_axil_bvalid",
                 "o_axil_rvalid", "o_irq"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    env.model.reset()
    env.forget()
    env.drive_idle()
    await Timer(1, unit="ns")
    assert int(dut.o_axil_awready.value) == 1, "write address not accepted after reset"
    assert int(dut.o_axil_wready.value) == 1, "write data not accepted after reset"
    assert int(dut.o_axil_arready.value) == 1, "read address not accepted after reset"
    await env.write(CTRL, 1)
    await env.read(CTRL)
    await env.read(IRQ_STATUS)
    await env.read(COUNTERS + 4 * C_TRIG_OVERRUN)
    await env.idle(340)
    await env.read(PITCH)
    await env.read(GAIN)


@cocotb.test()
async def table_after_reset(dut):
    """Table accesses accepted in the first cycles after reset wait for the
    table load and are then performed one per cycle in their order."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 15)
    first = TABLE_LOAD_CYCLES + 1
    for index, same_cycle in ((100, True), (300, False), (7, True), (264, False)):
        addr = GAIN + 4 * index if index < 260 else DEPTH_WEIGHT + 4 * (index - 260)
        await env.write(addr, rng.getrandbits(17))
        await env.reset()

        # Cycle 1 takes the write, and the read with it or in cycle 2
        data = rng.getrandbits(17)
        if same_cycle:
            write_taken, read_taken = await env.cycle(write=(addr, data, 0xF), read=addr)
        else:
            write_taken, _ = await env.cycle(write=(addr, data, 0xF))
            _, read_taken = await env.cycle(read=addr)
        assert write_taken and read_taken, f"entry {index}: access not taken after reset"
        await env.settle(TABLE_LOAD_CYCLES + 20)

        # Read first when taken together, otherwise the write first
        if same_cycle:
            expected = {"read": first + 2, "write": first + 2}
        else:
            expected = {"write": first + 1, "read": first + 3}
        got = {"write": env.write_answers[0][1], "read": env.read_answers[0][1]}
        assert got == expected, f"entry {index}: responses in cycles {got}, expected {expected}"
        await env.read(addr)


@cocotb.test()
async def read_after_write(dut):
    """A read right behind a channel word or a partial table write waits for it,
    whatever the read's address, and returns the written value. An IQ_COEFF read
    waits one cycle less, and an IQ_COEFF or CHANNEL write accepted with it
    waits for it."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 16)
    channel = (CHANNEL + 4 * 9, 0xF)
    gain = (GAIN + 4 * 40, 0b0010)
    weight = (DEPTH_WEIGHT + 4 * 3, 0b0101)
    full_gain = (GAIN + 4 * 41, 0b0011)
    untouched = (GAIN + 4 * 42, 0b1100)
    unlisted = (GAIN + 4 * 260, 0b0010)
    coeff = (IQ_COEFF + 4 * 5, 0xF)
    counter = (CNT_IQ_SAT, 0xF)
    irq_status = (IRQ_STATUS, 0xF)

    # Write, its response delay, read address, read gap, cycles the read waits.
    # A table write waits a cycle for a table read accepted with it.
    cases = [
        (channel, 2, CHANNEL + 4 * 9, 0, 0),
        (channel, 2, CHANNEL + 4 * 9, 1, 1),
        (channel, 2, STATUS, 1, 1),
        (channel, 2, GAIN + 4 * 40, 1, 1),
        (channel, 2, CHANNEL + 4 * 9, 2, 0),
        (gain, 5, GAIN + 4 * 40, 0, 0),
        (gain, 4, STATUS, 0, 0),
        (gain, 4, GAIN + 4 * 40, 1, 2),
        (gain, 4, IRQ_MOD_COUNT, 1, 2),
        (gain, 4, GAIN + 4 * 40, 2, 1),
        (gain, 4, CHANNEL + 4 * 9, 2, 1),
        (gain, 4, PITCH, 3, 0),
        (weight, 4, DEPTH_WEIGHT + 4 * 3, 1, 2),
        (weight, 4, WINDOW_LEN, 2, 1),
        (weight, 4, DEPTH_WEIGHT + 4 * 3, 3, 0),
        (full_gain, 3, GAIN + 4 * 41, 0, 0),
        (full_gain, 2, GAIN + 4 * 41, 1, 0),
        (untouched, 2, GAIN + 4 * 42, 1, 0),
        (unlisted, 2, STATUS, 1, 0),
        (channel, 3, IQ_COEFF + 4 * 5, 0, 0),
        (channel, 2, IQ_COEFF + 4 * 5, 1, 0),
        (gain, 4, IQ_COEFF + 4 * 6, 0, 0),
        (gain, 4, IQ_COEFF + 4 * 6, 1, 1),
        (gain, 4, IQ_COEFF + 4 * 7, 2, 0),
        (full_gain, 2, IQ_COEFF + 4 * 8, 0, 0),
        (weight, 4, IQ_COEFF + 4 * 63, 1, 1),
        (coeff, 3, IQ_COEFF + 4 * 5, 0, 0),
        (coeff, 3, IQ_COEFF + 4 * 9, 0, 0),
        (coeff, 2, IQ_COEFF + 4 * 5, 1, 0),
        (counter, 2, IQ_COEFF + 4 * 5, 0, 0),
        (irq_status, 2, IQ_COEFF + 4 * 5, 0, 0),
    ]
    for (addr, strobe), write_delay, read_addr, gap, waited in cases:
        case = f"write {addr:#06x} strobe {strobe:#x}, read {read_addr:#06x} after {gap}"
        await env.idle(1)
        env.write_answers.clear()
        env.read_answers.clear()
        while True:
            write_taken, read_taken = await env.cycle(write=(addr, rng.getrandbits(32), strobe),
                                                      read=read_addr if gap == 0 else None)
            if write_taken:
                break
        accepted = env.now - 1
        if gap:
            await env.idle(gap - 1)
            _, read_taken = await env.cycle(read=read_addr)
        assert read_taken, f"{case}: read not taken"
        await env.drain()

        slow_read = env.model.table_index(read_addr) is not None or coeff_address(read_addr)
        read_expected = accepted + gap + 1 + waited + (2 if slow_read else 1)
        assert env.write_answers[0][1] == accepted + write_delay, \
            f"{case}: write response in cycle {env.write_answers[0][1] - accepted} after acceptance"
        assert env.read_answers[0][1] == read_expected, \
            f"{case}: read response in cycle {env.read_answers[0][1] - accepted}, " \
            f"expected {read_expected - accepted}"


@cocotb.test()
async def issued_latch_after_clear(dut):
    """The issued count carries into its high half, a read of ISSUED_LO latches
    that half, and a clearing write leaves the latched half until the next read."""
    env = Env(dut)
    await env.start()

    # Preload the low half close to its carry, in the model and the block alike
    start = 0xFFFF_FF00
    dut.u_events.u_issued.low_r.value = start
    env.model.issued = start
    await env.idle(1)
    await env.idle(3, issue=200)
    await env.idle(3)
    assert env.model.issued >> 32 == 1
    await env.read(ISSUED_LO)
    await env.read(ISSUED_HI)
    assert env.model.issued_latch == 1

    # The write clears all 48 bits, and ISSUED_HI still returns the latch
    await env.write(ISSUED_HI, 0)
    await env.read(ISSUED_HI)
    await env.read(ISSUED_LO)
    await env.read(ISSUED_HI)
    assert env.model.issued_latch == 0


# ============================================================================
# IQ registers
# ============================================================================


def check_iq_outputs(dut, model, step):
    """Both banks' IQ fields and coefficients at the outputs match the model."""
    for bank in range(2):
        fields = model.banks[bank]
        value = dut.o_iq_bank[bank].value
        ctrl = fields["iq_ctrl"]
        expected = (ctrl & 1) << 18 | (ctrl >> 1 & 3) << 16 | fields["phase_inc"]
        got = int(value)
        assert got == expected, f"{step}: o_iq_bank[{bank}] {got:#x}, expected {expected:#x}"
        table = int(dut.o_iq_coeff[bank].value)
        for i in range(IQ_TAPS):
            got = table >> (18 * i) & 0x3FFFF
            assert got == fields["coeff"][i], \
                f"{step}: o_iq_coeff[{bank}][{i}] {got:#x}, expected {fields['coeff'][i]:#x}"


def coeff_value(rng):
    """A coefficient write word, negative about half of the time."""
    value = rng.getrandbits(17)
    if rng.random() < 0.5:
        value |= 0x20000
    return value | rng.getrandbits(14) << 18


@cocotb.test()
async def iq_reset_values(dut):
    """Every IQ register and output holds 0 after reset, also after a reset that follows writes."""
    env = Env(dut)
    await env.start()
    check_iq_outputs(dut, env.model, "after the first reset")
    for addr in (IQ_CTRL, IQ_PHASE_INC, CNT_IQ_SAT, IQ_OPS_LO, IQ_OPS_HI):
        await env.read(addr)
    for i in range(IQ_TAPS):
        await env.read(IQ_COEFF + 4 * i)

    # Nonzero state in both banks and the counts, then reset again
    rng = random.Random(simulation.seed() + 21)
    for _ in range(2):
        await env.write(IQ_CTRL, 0x7)
        await env.write(IQ_PHASE_INC, 0xFFFF)
        for i in range(IQ_TAPS):
            await env.write(IQ_COEFF + 4 * i, coeff_value(rng))
        await env.write(COMMIT, 1)
        await env.cycle(swap=1)
        await env.idle(1)
    await env.idle(3, iq_ops=8, iq_sat=10)
    await env.read(IQ_OPS_LO)
    assert any(env.model.banks[b]["coeff"][i] for b in range(2) for i in range(IQ_TAPS))
    await env.reset()
    await env.idle(2)
    check_iq_outputs(dut, env.model, "after the second reset")
    for addr in (IQ_CTRL, IQ_PHASE_INC, CNT_IQ_SAT, IQ_OPS_LO, IQ_OPS_HI, IQ_COEFF,
                 IQ_COEFF + 4 * (IQ_TAPS - 1)):
        await env.read(addr)


@cocotb.test()
async def iq_fields_and_coefficients(dut):
    """Every IQ field and all 64 coefficients of both banks are written and read
    back, with byte strobes and sign extension, and the outputs follow."""
    env = Env(dut)
    await env.start()
    model = env.model
    rng = random.Random(simulation.seed() + 22)

    # Read values written out from the register description
    signs = [(0x0001FFFF, 0x0001FFFF), (0x00020000, 0xFFFE0000), (0xFFFFFFFF, 0xFFFFFFFF),
             (0x12345678, 0x00005678), (0xABCE0001, 0xFFFE0001), (0x00000000, 0x00000000)]
    for i, (data, expected) in enumerate(signs):
        await env.write(IQ_COEFF + 4 * i, data)
        await env.read(IQ_COEFF + 4 * i)
        assert model.read(IQ_COEFF + 4 * i, env.inputs)[0] == expected, f"model entry {i}"
    for data, ctrl in ((0xFFFFFFFF, 7), (0x00000005, 5), (0xFFFFFFF8, 0), (0x00000002, 2)):
        await env.write(IQ_CTRL, data)
        await env.read(IQ_CTRL)
        assert model.banks[1]["iq_ctrl"] == ctrl
    for data, phase in ((0xFFFFFFFF, 0xFFFF), (0x12345678, 0x5678), (0xABCD0000, 0)):
        await env.write(IQ_PHASE_INC, data)
        await env.read(IQ_PHASE_INC)
        assert model.banks[1]["phase_inc"] == phase

    # Every entry of each bank, the shadow bank first, then the other after a swap
    for _ in range(2):
        shadow = model.shadow
        for i in range(IQ_TAPS):
            await env.write(IQ_COEFF + 4 * i, coeff_value(rng))
        await env.write(IQ_CTRL, rng.getrandbits(32))
        await env.write(IQ_PHASE_INC, rng.getrandbits(32))
        for i in rng.sample(range(IQ_TAPS), 16):
            await env.write(IQ_COEFF + 4 * i, coeff_value(rng), rng.getrandbits(4))
        for addr in (IQ_CTRL, IQ_PHASE_INC):
            await env.write(addr, rng.getrandbits(32), rng.getrandbits(4))
        for i in range(IQ_TAPS):
            await env.read(IQ_COEFF + 4 * i)
        await env.read(IQ_CTRL)
        await env.read(IQ_PHASE_INC)
        check_iq_outputs(dut, model, f"bank {shadow} written")
        negative = sum(entry >> 17 for entry in model.banks[shadow]["coeff"])
        assert 0 < negative < IQ_TAPS, f"bank {shadow}: {negative} negative entries"
        await env.write(COMMIT, 1)
        await env.cycle(swap=1)
        await env.idle(1)
        assert int(dut.o_active_bank.value) == shadow
        check_iq_outputs(dut, model, f"bank {shadow} active")
    assert model.banks[0]["coeff"] != model.banks[1]["coeff"]


@cocotb.test()
async def iq_lock(dut):
    """Writes of the IQ fields and coefficients get SLVERR and change nothing
    while COMMIT is pending or the shadow bank is busy, and succeed otherwise."""
    env = Env(dut)
    await env.start()
    model = env.model
    rng = random.Random(simulation.seed() + 23)
    targets = [IQ_CTRL, IQ_PHASE_INC, IQ_COEFF, IQ_COEFF + 4 * 31, IQ_COEFF + 4 * (IQ_TAPS - 1)]

    async def write_all(expected):
        for addr in targets:
            before = len(env.write_answers)
            await env.write(addr, coeff_value(rng))
            assert len(env.write_answers) == before + 1, f"{addr:#06x}: no response"
            assert env.last_write_resp == expected, f"{addr:#06x}: response {env.last_write_resp}"
            await env.read(addr)
        await env.read(STATUS)
        check_iq_outputs(dut, model, f"after writes answered {expected}")

    # Unlocked, then a pending commit locks the shadow bank
    await write_all(OKAY)
    await env.write(COMMIT, 1)
    await write_all(SLVERR)

    # The swap clears the pending flag, and a hold on the new shadow bank
    # (bank 1, now active: bank 0 is the shadow) keeps it locked
    env.inputs["busy"] = 0b01
    await env.cycle(swap=1)
    await env.idle(1)
    await write_all(SLVERR)

    # A hold on the active bank alone leaves the shadow bank open
    env.inputs["busy"] = 0b10
    await env.idle(1)
    await write_all(OKAY)
    env.inputs["busy"] = 0b11
    await env.idle(1)
    await write_all(SLVERR)
    env.inputs["busy"] = 0
    await env.idle(1)
    await write_all(OKAY)
    check_iq_outputs(dut, model, "end")


@cocotb.test()
async def iq_commit_swap(dut):
    """Shadow writes reach only the shadow bank's outputs, and a swap makes them active."""
    env = Env(dut)
    await env.start()
    model = env.model
    rng = random.Random(simulation.seed() + 24)
    for round_ in range(4):
        shadow = model.shadow
        active_before = {key: list(value) if isinstance(value, list) else value
                         for key, value in model.banks[model.active].items()}
        await env.write(IQ_CTRL, rng.getrandbits(3))
        await env.write(IQ_PHASE_INC, rng.getrandbits(16))
        for i in rng.sample(range(IQ_TAPS), 8):
            await env.write(IQ_COEFF + 4 * i, coeff_value(rng))
        check_iq_outputs(dut, model, f"round {round_}: shadow written")
        assert model.banks[model.active] == active_before, "active bank changed"
        assert int(dut.o_active_bank.value) == 1 - shadow

        # The swap takes the pending commit at a frame start with the new
        # shadow bank busy, and the written bank becomes active
        await env.write(COMMIT, 1)
        await env.idle(rng.randrange(3))
        env.inputs["busy"] = 1 << shadow
        await env.cycle(swap=1)
        await env.idle(1)
        assert int(dut.o_active_bank.value) == shadow
        check_iq_outputs(dut, model, f"round {round_}: after the swap")
        await env.read(IQ_COEFF)
        await env.read(STATUS)
        env.inputs["busy"] = 0
        await env.idle(1)


@cocotb.test()
async def iq_sat_counter(dut):
    """CNT_IQ_SAT adds 0 to 10 per cycle, keeps the increment of its clearing
    cycle and saturates at 0xFFFFFFFF."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 25)
    for _ in range(40):
        await env.idle(1, iq_sat=rng.choice((0, 1, 2, 9, 10)))
    await env.idle(1, iq_sat=10)
    await env.idle(2)
    await env.read(CNT_IQ_SAT)
    assert env.model.counters[C_IQ_SAT] > 10

    # A read accepted in the cycle after a pulse
    await env.cycle(iq_sat=10)
    _, taken = await env.cycle(read=CNT_IQ_SAT)
    assert taken, "read not taken"
    await env.drain()
    await env.read(CNT_IQ_SAT)

    # Clear performed with an increment of 10 in the same cycle
    taken, _ = await env.cycle(write=(CNT_IQ_SAT, 0, 0x0), iq_sat=10)
    assert taken, "clearing write not taken in the cycle of the pulse"
    await env.drain()
    assert env.model.counters[C_IQ_SAT] == 10
    await env.read(CNT_IQ_SAT)
    await env.write(CNT_IQ_SAT, 0xFFFFFFFF)
    await env.read(CNT_IQ_SAT)

    # Saturation, from a value loaded close to it
    start = 0xFFFF_FFF0
    dut.u_events.counter_r[C_IQ_SAT].value = start
    env.model.counters[C_IQ_SAT] = start
    await env.idle(1, iq_sat=10)
    await env.idle(1, iq_sat=5)
    await env.idle(1, iq_sat=10)
    await env.idle(2)
    assert env.model.counters[C_IQ_SAT] == MASK32
    await env.read(CNT_IQ_SAT)
    await env.idle(1, iq_sat=10)
    await env.read(CNT_IQ_SAT)
    await env.write(CNT_IQ_SAT, 0)
    await env.read(CNT_IQ_SAT)

    # The other counters stay untouched
    for addr in list(range(COUNTERS, STICKY_ERR, 4)) + [CNT_EXTRA + 4 * (STREAMS - 1)]:
        await env.read(addr)


@cocotb.test()
async def iq_ops_count(dut):
    """IQ_OPS counts 0 to 8 per cycle over 64 bits, carries across bit 32, a read
    of IQ_OPS_LO latches the high half, and a write of IQ_OPS_HI clears the count
    but not the latch."""
    env = Env(dut)
    await env.start()
    model = env.model
    rng = random.Random(simulation.seed() + 26)

    for _ in range(30):
        await env.idle(1, iq_ops=rng.randrange(9))
    await env.idle(1, iq_ops=8)
    await env.idle(2)
    await env.read(IQ_OPS_LO)
    await env.read(IQ_OPS_HI)

    # Carry across bit 32, with a read of IQ_OPS_LO accepted in each of the
    # cycles around it. The pulse reaches the count one cycle late.
    for delay in range(-1, 4):
        start = 0x89AB_CDEF_FFFF_FFFA
        dut.u_events.u_iq_ops.low_r.value = start & MASK32
        dut.u_events.u_iq_ops.high_r.value = start >> 32
        model.iq_ops = start
        await env.idle(1)
        if delay < 0:
            _, taken = await env.cycle(read=IQ_OPS_LO, iq_ops=8)
            assert taken, "read not taken with the pulse"
            await env.drain()
        else:
            await env.cycle(iq_ops=8)
            await env.idle(delay)
            await env.read(IQ_OPS_LO)
        await env.read(IQ_OPS_HI)
        latched = 0x89AB_CDEF if delay < 0 else 0x89AB_CDF0
        assert model.iq_ops_latch == latched, f"delay {delay}: latched half"
        assert model.iq_ops == 0x89AB_CDF0_0000_0002

    # The clear keeps the increment of its cycle and leaves the latch, until
    # IQ_OPS_LO is read again
    taken, _ = await env.cycle(write=(IQ_OPS_HI, 0, 0xF), iq_ops=7)
    assert taken, "IQ_OPS_HI write not taken in the cycle of the pulse"
    await env.drain()
    assert model.iq_ops == 7 and model.iq_ops_latch == 0x89AB_CDF0
    await env.read(IQ_OPS_HI)
    await env.read(IQ_OPS_LO)
    await env.read(IQ_OPS_HI)
    assert model.iq_ops_latch == 0

    # A write of IQ_OPS_LO changes nothing
    await env.write(IQ_OPS_LO, 0xFFFFFFFF)
    await env.read(IQ_OPS_LO)

    # Wrap at 2^64
    start = (1 << 64) - 3
    dut.u_events.u_iq_ops.low_r.value = start & MASK32
    dut.u_events.u_iq_ops.high_r.value = start >> 32
    model.iq_ops = start
    await env.idle(1)
    await env.idle(1, iq_ops=8)
    await env.idle(3)
    assert model.iq_ops == 5
    await env.read(IQ_OPS_LO)
    await env.read(IQ_OPS_HI)

    # The issued count is a separate count
    await env.read(ISSUED_LO)
    await env.read(ISSUED_HI)


@cocotb.test()
async def iq_first_cycle_after_reset(dut):
    """IQ accesses in the first cycles after reset do not wait for the table load."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 27)
    cases = [
        (IQ_COEFF + 4 * 63, IQ_COEFF + 4 * 63, True),
        (IQ_COEFF + 4 * 9, IQ_COEFF + 4 * 9, False),
        (IQ_CTRL, IQ_CTRL, True),
        (IQ_PHASE_INC, IQ_PHASE_INC, False),
        (CNT_IQ_SAT, IQ_OPS_LO, True),
    ]
    for write_addr, read_addr, same_cycle in cases:
        case = f"write {write_addr:#06x}, read {read_addr:#06x}"
        await env.write(write_addr, coeff_value(rng))
        await env.reset()

        # Cycle 1 takes the write, and the read with it or in cycle 2
        data = coeff_value(rng)
        if same_cycle:
            write_taken, read_taken = await env.cycle(write=(write_addr, data, 0xF),
                                                      read=read_addr, iq_sat=3, iq_ops=4)
        else:
            write_taken, _ = await env.cycle(write=(write_addr, data, 0xF), iq_sat=3, iq_ops=4)
            _, read_taken = await env.cycle(read=read_addr)
        assert write_taken and read_taken, f"{case}: access not taken after reset"
        await env.drain()
        coeff_read = coeff_address(read_addr)
        read_accepted = 1 if same_cycle else 2
        expected = {"write": 3 + (same_cycle and coeff_read),
                    "read": read_accepted + (3 if coeff_read else 2)}
        got = {"write": env.write_answers[0][1], "read": env.read_answers[0][1]}
        assert got == expected, f"{case}: responses in cycles {got}, expected {expected}"
        await env.read(read_addr)
        await env.read(write_addr)
        check_iq_outputs(dut, env.model, case)


# ============================================================================
# Multi-line registers
# ============================================================================


def upper_place(entry):
    """Word and lane of upper gain entry 65 (l - 4) + k: word 65 h + k, lane j, l - 4 = 4 h + j."""
    line, point = divmod(entry, 65)
    return 65 * (line // 4) + point, line % 4


@cocotb.test()
async def line_mode_register(dut):
    """LINE_MODE is banked, reset to 0, takes byte 0 only, locks and swaps with the bank."""
    env = Env(dut)
    await env.start()
    await env.read(LINE_MODE)
    assert [int(dut.o_line_mode[b].value) for b in range(2)] == [0, 0], "line mode reset"
    for data, strobe in ((0xFFFFFFFF, 0xF), (0x1, 0x1), (0x2, 0xE), (0xFFFFFF03, 0x1), (0x2, 0x1)):
        await env.write(LINE_MODE, data, strobe)
        await env.read(LINE_MODE)
    assert int(dut.o_line_mode[1].value) == 2 and int(dut.o_line_mode[0].value) == 0

    # Locked by the commit, swapped by the frame start
    await env.write(COMMIT, 1)
    await env.write(LINE_MODE, 1)
    await env.read(LINE_MODE)
    env.inputs["busy"] = 0b10
    await env.cycle(swap=1)
    await env.idle(2)
    assert int(dut.o_line_mode[1].value) == 2, "active bank lost its line mode"
    await env.read(LINE_MODE)
    await env.write(LINE_MODE, 3)
    await env.read(LINE_MODE)
    assert int(dut.o_line_mode[0].value) == 3, "shadow bank write of code 3"
    env.inputs["busy"] = 0


@cocotb.test()
async def upper_gains(dut):
    """Gains of lines 4 to 15 reset to 1.0, take their byte strobes and are read back,
    every write being a read-modify-write answered in a + 4."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 31)
    for entry in (0, 64, 65, 259, 260, 519, 520, 779):
        await env.read(UPPER_GAIN + 4 * entry)

    # Whole and partial writes, each checked against the model by a read
    entries = rng.sample(range(UPPER_ENTRIES), 24) + [0, 779, 64, 65]
    for entry in entries:
        strobe = rng.choice((0xF, 0x3, 0x1, 0x2, 0xC, 0x0))
        env.write_answers.clear()
        accepted = env.now
        await env.write(UPPER_GAIN + 4 * entry, rng.getrandbits(32), strobe)
        answered = env.write_answers[0][1] - accepted
        expected = 2 if strobe & 0x3 == 0 else 4
        assert answered == expected, f"entry {entry}, strobe {strobe:#x}: answered after {answered}"
        await env.read(UPPER_GAIN + 4 * entry)

    # Neighbours in the same word keep their values
    for entry in entries:
        for other in (entry - 65, entry + 65):
            if 0 <= other < UPPER_ENTRIES:
                await env.read(UPPER_GAIN + 4 * other)

    # The released table is untouched
    for index in (0, 259):
        await env.read(GAIN + 4 * index)
    await env.read(DEPTH_WEIGHT + 4 * 64)


@cocotb.test()
async def upper_gain_port(dut):
    """The corrector reads four gains of a group per word, and host table reads wait for it."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 32)
    written = {}
    for entry in rng.sample(range(UPPER_ENTRIES), 40):
        value = rng.getrandbits(16)
        await env.write(UPPER_GAIN + 4 * entry, value)
        written[entry] = value

    await env.write(COMMIT, 1)
    env.inputs["busy"] = 0b10
    await env.idle(1)
    await env.cycle(swap=1)
    await env.idle(1)
    for word in sorted({upper_place(entry)[0] for entry in written}) + [0, 194]:
        dut.i_upper_req.value = 1
        dut.i_upper_bank.value = 1
        dut.i_upper_addr.value = word
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_upper_req.value = 0
        got = int(dut.o_upper_data.value)
        for lane in range(4):
            h, point = divmod(word, 65)
            entry = 65 * (4 * h + lane) + point
            expected = written.get(entry, 16384)
            value = got >> (16 * lane) & 0xFFFF
            assert value == expected, f"word {word} lane {lane}: {value}, expected {expected}"

    # A host table read of the corrector's bank waits while the corrector reads it
    env.inputs["busy"] = 0b11
    dut.i_upper_req.value = 1
    dut.i_upper_bank.value = 0
    dut.i_upper_addr.value = 3
    while True:
        _, taken = await env.cycle(read=GAIN + 4 * 5)
        if taken:
            break
    accepted = env.now - 1
    for _ in range(3):
        await env.cycle()
    dut.i_upper_req.value = 0
    env.read_answers.clear()
    await env.drain()
    answered = env.read_answers[0][1] - accepted
    assert answered == 3 + 3, f"host read answered {answered} cycles after acceptance"
    env.inputs["busy"] = 0


@cocotb.test()
async def upper_gains_after_reset(dut):
    """Upper gain accesses in the first cycles after reset wait for the load like the
    released tables, the write behind its read."""
    env = Env(dut)
    await env.start()
    rng = random.Random(simulation.seed() + 33)
    first = TABLE_LOAD_CYCLES + 1
    for entry in (5, 700):
        addr = UPPER_GAIN + 4 * entry
        await env.reset()
        write_taken, read_taken = await env.cycle(write=(addr, rng.getrandbits(16), 0xF), read=addr)
        assert write_taken and read_taken, "access not taken after reset"
        await env.settle(TABLE_LOAD_CYCLES + 20)
        got = {"write": env.write_answers[0][1], "read": env.read_answers[0][1]}
        expected = {"read": first + 2, "write": first + 4}
        assert got == expected, f"entry {entry}: responses in cycles {got}, expected {expected}"
        await env.read(addr)


@cocotb.test()
async def lost_compounding(dut):
    """CNT_LOST_COMP adds the lines of each discard, STICKY_ERR[2] and COMPOUND_LOSS set."""
    env = Env(dut)
    await env.start()
    await env.write(IRQ_ENABLE, 1 << COMPOUND_LOSS)
    for lines in (2, 8, 16, 0, 16):
        await env.idle(1, lost=lines)
        await env.idle(2)
        await env.read(CNT_LOST_COMP)
        await env.read(IRQ_STATUS)
        await env.read(STICKY_ERR)
    await env.write(IRQ_STATUS, 1 << COMPOUND_LOSS)
    await env.write(STICKY_ERR, 0b100)
    await env.read(STICKY_ERR)

    # A clear performed in the cycle of the count keeps the count
    taken, _ = await env.cycle(write=(CNT_LOST_COMP, 0, 0xF), lost=8)
    assert taken, "clear not taken in the cycle of the count"
    await env.drain()
    await env.read(CNT_LOST_COMP)
    taken, _ = await env.cycle(write=(STICKY_ERR, 0b100, 0xF), lost=2)
    assert taken, "sticky clear not taken in the cycle of the count"
    await env.drain()
    assert env.model.sticky & 0b100, "model lost the compounding loss"
    await env.read(STICKY_ERR)

    # Saturation at 0xFFFFFFFF
    env.model.counters[C_LOST_COMP] = MASK32 - 4
    dut.u_events.counter_r[C_LOST_COMP].value = MASK32 - 4
    await env.idle(1, lost=16)
    await env.idle(2)
    await env.read(CNT_LOST_COMP)


def test_header_multi_line_registers():
    """The register header gives the offsets and fields of multi-line acquisition."""
    header = simulation.REPO / "include" / "gmb_regs.h"
    defines = {}
    for line in header.read_text().splitlines():
        words = line.split(None, 2)
        if len(words) == 3 and words[0] == "#define":
            defines[words[1]] = words[2].strip()
    expected = {
        "GMB_CNT_LOST_COMP": CNT_LOST_COMP,
        "GMB_LINE_MODE": LINE_MODE,
        "GMB_LINE_MODE_MASK": 0x3,
        "GMB_IRQ_COMPOUND_LOSS": 1 << COMPOUND_LOSS,
        "GMB_IRQ_ALL": CAUSES,
        "GMB_STICKY_ERR_COMPOUND_LOSS_MASK": 0x4,
        "GMB_WIDE_RECORD_BYTES": 128,
        "GMB_WREC_SOURCE_X": 8,
        "GMB_WREC_SOURCE_Z": 12,
        "GMB_WREC_GROUP_SIZE": 6,
        "GMB_WREC_POSITION": 7,
        "GMB_HDR_CONTRIB": 11,
        "GMB_HDR_LINES": 28,
        "GMB_HDR_INCOMPLETE": 1 << 9,
    }
    for name, value in expected.items():
        assert name in defines, f"{name} is missing from the header"
        assert int(defines[name].rstrip("uU"), 0) == value, f"{name} is {defines[name]}"
    for name, offset in (("GMB_WREC_SINE(l)", 64), ("GMB_WREC_COSINE(l)", 96)):
        assert defines[name] == f"({offset}u + 2u * (unsigned)(l))", f"{name} is {defines[name]}"


# ============================================================================
# Runner
# ============================================================================

TESTS = [
    "reset_values",
    "ring_end",
    "unlisted_addresses",
    "byte_strobes",
    "commit_swap_lock",
    "channel_write_then_commit",
    "interrupts_and_sticky",
    "counters_clear",
    "moderation",
    "ring_geometry",
    "ring_idle_rule",
    "ring_ranges",
    "ring_end_every_shift",
    "read_write_same_cycle",
    "table_port",
    "table_ram_enables",
    "reset_mid_traffic",
    "table_after_reset",
    "read_after_write",
    "issued_latch_after_clear",
    "iq_reset_values",
    "iq_fields_and_coefficients",
    "iq_lock",
    "iq_commit_swap",
    "iq_sat_counter",
    "iq_ops_count",
    "iq_first_cycle_after_reset",
    "line_mode_register",
    "upper_gains",
    "upper_gain_port",
    "upper_gains_after_reset",
    "lost_compounding",
]


@pytest.fixture(scope="module")
def runner():
    sources = simulation.read_file_list(simulation.RTL / "sim_models.f") + [
        simulation.RTL / "gmb_pkg.sv",
        simulation.RTL / "common" / "gmb_ram_1rw.sv",
        simulation.RTL / "common" / "gmb_clock_gate.sv",
        simulation.RTL / "regs" / "gmb_regs_pkg.sv",
        simulation.RTL / "regs" / "gmb_regs_banks.sv",
        simulation.RTL / "regs" / "gmb_regs_events.sv",
        simulation.RTL / "regs" / "gmb_regs_read.sv",
        simulation.RTL / "regs" / "gmb_regs_ring.sv",
        simulation.RTL / "regs" / "gmb_regs_split_counter.sv",
        simulation.RTL / "regs" / "gmb_regs_table.sv",
        simulation.RTL / "regs" / "gmb_regs.sv",
    ]
    return simulation.build(
        TOPLEVEL, sources, name="regs", parameters={"NUM_STREAMS": STREAMS}
    )


@pytest.mark.parametrize("testcase", TESTS)
def test_regs(runner, testcase):
    simulation.run(runner, TOPLEVEL, "test_regs", testcase=testcase)


def test_header_iq_registers():
    """The register header gives the IQ offsets and fields of the register map."""
    header = simulation.REPO / "include" / "gmb_regs.h"
    defines = {}
    for line in header.read_text().splitlines():
        words = line.split(None, 2)
        if len(words) == 3 and words[0] == "#define":
            defines[words[1]] = words[2].strip()
    expected = {
        "GMB_CNT_IQ_SAT": CNT_IQ_SAT,
        "GMB_IQ_OPS_LO": IQ_OPS_LO,
        "GMB_IQ_OPS_HI": IQ_OPS_HI,
        "GMB_IQ_CTRL": IQ_CTRL,
        "GMB_IQ_PHASE_INC": IQ_PHASE_INC,
        "GMB_IQ_CTRL_ENABLE_MASK": 0x1,
        "GMB_IQ_CTRL_DECIMATION_MASK": 0x6,
        "GMB_IQ_PHASE_INC_MASK": 0xFFFF,
        "GMB_IQ_COEFF_MASK": 0x3FFFF,
        "GMB_IQ_TAPS": IQ_TAPS,
    }
    for name, value in expected.items():
        assert name in defines, f"{name} is missing from the header"
        assert int(defines[name].rstrip("uU"), 0) == value, f"{name} is {defines[name]}"
    coeff = f"(0x{IQ_COEFF:04X}u + 4u * (unsigned)(i))"
    assert defines["GMB_IQ_COEFF(i)"] == coeff, f"GMB_IQ_COEFF(i) is {defines['GMB_IQ_COEFF(i)']}"
