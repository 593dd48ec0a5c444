# ============================================================================
# memory.py  System memory behind the AXI4 master
# ============================================================================

import random

from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBus, AxiSlave, AxiSlaveWrite
from cocotbext.axi.sparse_memory import SparseMemory

from tb import regs

ADDRESS_SPACE = 1 << 40
BEAT_BYTES = 16


class BusError(Exception):
    """Raised by the memory to answer a beat with SLVERR."""


class ProtocolLog:
    """Rule breaks of the AXI4 master seen by the memory, kept for the test."""

    def __init__(self):
        self.errors = []
        self.log = None

    def check(self, condition, message):
        if not condition and len(self.errors) < 50:
            self.errors.append(message)
            if self.log is not None:
                self.log(f"memory port: {message}")


class SystemMemory:
    """Sparse memory with latency, stalls and SLVERR on chosen bursts.

    Every write and read burst of the master is checked against the
    rules of the AXI4 master port and logged. A write predicate returning
    True for a beat address makes that burst answer SLVERR and stores
    nothing for the beat. Without ``reads`` the read channels are left to
    another responder.
    """

    def __init__(self, dut, clock, reset, read_latency=8, write_latency=0, reads=True):
        self.clock = clock
        self.mem = SparseMemory(ADDRESS_SPACE)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.write_fault = None
        self.read_fault = None
        self.read_delay = {}
        self.read_gate = {}
        self.latency_random = None
        self.latency_range = (read_latency, read_latency)
        self.protocol = ProtocolLog()
        self.write_bursts = []
        self.read_bursts = []
        self.wide_tables = []
        self.write_listeners = []
        self.faulted_writes = []
        self._read_beat = 0
        self._burst_beats = 4

        bus = AxiBus.from_prefix(dut, "m_axi")
        if reads:
            self.slave = AxiSlave(bus, clock, reset, target=self, reset_active_level=False)
            self.write_if = self.slave.write_if
            self.read_if = self.slave.read_if
        else:
            self.slave = None
            self.write_if = AxiSlaveWrite(bus.write, clock, reset, target=self, reset_active_level=False)
            self.read_if = None
        for interface in (self.write_if, self.read_if):
            if interface is not None:
                interface.log.setLevel("WARNING")

        self._wrap_channels()

    # ========================================================================
    # Backdoor
    # ========================================================================

    def load(self, address, data):
        self.mem[address:address + len(data)] = bytes(data)

    def peek(self, address, length):
        return bytes(self.mem[address:address + length])

    # ========================================================================
    # Stalls and faults
    # ========================================================================

    def set_stalls(self, seed, ready_fraction=0.7, channels=("aw", "w", "b", "ar", "r")):
        rng = random.Random(seed)

        def pattern():
            while True:
                yield rng.random() > ready_fraction

        names = {
            "aw": self.write_if.aw_channel,
            "w": self.write_if.w_channel,
            "b": self.write_if.b_channel,
        }
        if self.read_if is not None:
            names["ar"] = self.read_if.ar_channel
            names["r"] = self.read_if.r_channel
        for name in channels:
            names[name].set_pause_generator(pattern())

    def random_latency(self, seed, low, high):
        """Draw each read burst's latency uniformly from low to high cycles."""
        self.latency_random = random.Random(seed)
        self.latency_range = (low, high)

    def stall_writes(self, cycles):
        """Hold awready and wready low for ``cycles`` cycles, then release."""
        def pattern():
            for _ in range(cycles):
                yield True
            while True:
                yield False

        self.write_if.aw_channel.set_pause_generator(pattern())
        self.write_if.w_channel.set_pause_generator(pattern())

    def clear_stalls(self):
        channels = [self.write_if.aw_channel, self.write_if.w_channel, self.write_if.b_channel]
        if self.read_if is not None:
            channels += [self.read_if.ar_channel, self.read_if.r_channel]
        for channel in channels:
            channel.clear_pause_generator()
            channel.pause = False

    # ========================================================================
    # Slave target
    # ========================================================================

    async def write(self, address, data):
        if self.write_fault is not None and self.write_fault(address):
            self.faulted_writes.append(address)
            raise BusError(f"injected SLVERR at 0x{address:x}")
        self.mem[address:address + len(data)] = data
        for listener in self.write_listeners:
            listener(address, len(data))

    async def read(self, address, length):
        if self._read_beat == 0:
            gate = self.read_gate.get(address)
            if gate is not None:
                await gate.wait()
            latency = self.read_latency
            if self.latency_random is not None:
                latency = self.latency_random.randint(*self.latency_range)
            latency = self.read_delay.get(address, latency)
            if latency:
                await ClockCycles(self.clock, latency)
        self._read_beat = (self._read_beat + 1) % self._burst_beats
        if self.read_fault is not None and self.read_fault(address):
            raise BusError(f"injected SLVERR at 0x{address:x}")
        return bytes(self.mem[address:address + length])

    # ========================================================================
    # Port rules
    # ========================================================================

    def _wrap_channels(self):
        aw_recv = self.write_if.aw_channel.recv
        w_recv = self.write_if.w_channel.recv
        check = self.protocol.check

        async def aw_checked():
            aw = await aw_recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            check(int(aw.awid) == 0, f"awid {int(aw.awid)} is not 0")
            check(int(aw.awsize) == 4, f"awsize {int(aw.awsize)} is not 4")
            check(int(aw.awburst) == 1, f"awburst {int(aw.awburst)} is not INCR")
            check(1 <= beats <= 16, f"write burst of {beats} beats")
            check(address % BEAT_BYTES == 0, f"awaddr 0x{address:x} is not beat aligned")
            check((address & 0xFFF) + beats * BEAT_BYTES <= 0x1000,
                  f"write burst at 0x{address:x} of {beats} beats crosses 4 KB")
            check(int(aw.awcache) == 0b0011, f"awcache {int(aw.awcache):#x} is not 0011")
            check(int(aw.awprot) == 0, f"awprot {int(aw.awprot)} is not 0")
            check(int(aw.awlock) == 0, "awlock is set")
            self.write_bursts.append((address, beats))
            if self.write_latency:
                await ClockCycles(self.clock, self.write_latency)
            return aw

        async def w_checked():
            w = await w_recv()
            check(int(w.wstrb) == 0xFFFF, f"wstrb {int(w.wstrb):#x} is not all set")
            return w

        async def ar_checked():
            ar = await ar_recv()
            self.check_read_address(ar)
            self._read_beat = 0
            self._burst_beats = int(ar.arlen) + 1
            return ar

        self.write_if.aw_channel.recv = aw_checked
        self.write_if.w_channel.recv = w_checked
        if self.read_if is not None:
            ar_recv = self.read_if.ar_channel.recv
            self.read_if.ar_channel.recv = ar_checked

    def in_wide_table(self, address):
        """True for an address inside a frame table of 128-byte records."""
        return any(base <= address < base + length for base, length in self.wide_tables)

    def check_read_address(self, ar):
        """Check and log one record read address, given by its AR fields."""
        check = self.protocol.check
        address = int(ar.araddr)
        wide = self.in_wide_table(address)
        beats, size = (regs.WIDE_RECORD_BEATS, regs.WIDE_RECORD_BYTES) if wide else (4, regs.RECORD_BYTES)
        check(int(ar.arlen) == beats - 1, f"arlen {int(ar.arlen)} is not {beats - 1} at 0x{address:x}")
        check(int(ar.arsize) == 4, f"arsize {int(ar.arsize)} is not 4")
        check(int(ar.arburst) == 1, f"arburst {int(ar.arburst)} is not INCR")
        check(address % size == 0, f"araddr 0x{address:x} is not record aligned")
        check(int(ar.arcache) == 0b0011, f"arcache {int(ar.arcache):#x} is not 0011")
        check(int(ar.arprot) == 0, f"arprot {int(ar.arprot)} is not 0")
        check(int(ar.arlock) == 0, "arlock is set")
        check(int(ar.arid) < 4, f"arid {int(ar.arid)} is not a record slot")
        self.read_bursts.append((address, int(ar.arid)))
