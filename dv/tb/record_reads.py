# ============================================================================
# record_reads.py  Record read responder with interleaved bursts
# ============================================================================

from types import SimpleNamespace

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb.memory import BEAT_BYTES

BURST_BEATS = 4
READ_LATENCY = 8
AR_FIELDS = ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot")


class ReadBurst:
    def __init__(self, rid, address, accepted, held):
        self.id = rid
        self.address = address
        self.accepted = accepted
        self.held = held
        self.plan = None
        self.beats = []

    def done(self):
        return len(self.beats) == BURST_BEATS


class RecordReads:
    """AR and R channels of the AXI4 master, answered from the system memory.

    A burst whose address was held waits until the test plans the cycle of
    each of its beats, and bursts of different IDs then interleave beat by
    beat. Every other burst is answered from ``READ_LATENCY`` cycles after
    its address, one beat a cycle, oldest first, in cycles that no planned
    beat asks for. Bursts of one ID return in the order of their addresses.
    """

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.memory = tb.memory
        self.bursts = []
        self._held = set()
        self._plans = {}
        self._current = None
        self._drive_idle()
        self._task = cocotb.start_soon(self._run())

    # ========================================================================
    # Test interface
    # ========================================================================

    def hold(self, address):
        """Hold the next burst at ``address`` until its beats are planned."""
        self._held.add(address)

    def plan(self, address, cycles):
        """Send the beats of the held burst at ``address`` in absolute ``cycles``."""
        if len(cycles) != BURST_BEATS or list(cycles) != sorted(set(cycles)):
            raise ValueError(f"beat cycles {cycles} are not {BURST_BEATS} rising cycles")
        self._plans[address] = list(cycles)
        for burst in self.bursts:
            if burst.held and burst.plan is None and burst.address == address:
                burst.plan = self._plans.pop(address)
                return

    def burst_at(self, address, after=0):
        for burst in self.bursts:
            if burst.address == address and burst.accepted >= after:
                return burst
        return None

    # ========================================================================
    # Channels
    # ========================================================================

    def _drive_idle(self):
        dut = self.dut
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rlast.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rdata.value = 0

    def _open(self, rid):
        for burst in self.bursts:
            if burst.id == rid and not burst.done():
                return burst
        return None

    def _choose(self, cycle):
        """Burst whose next beat goes out in ``cycle``, or None."""
        heads = [burst for burst in self.bursts if not burst.done() and self._open(burst.id) is burst]
        planned = [burst for burst in heads if burst.plan is not None and burst.plan[len(burst.beats)] <= cycle]
        if planned:
            return min(planned, key=lambda burst: burst.plan[len(burst.beats)])
        free = [burst for burst in heads if not burst.held and burst.accepted + READ_LATENCY <= cycle]
        return free[0] if free else None

    def _drive_beat(self, burst):
        dut = self.dut
        beat = len(burst.beats)
        address = burst.address + beat * BEAT_BYTES
        dut.m_axi_rdata.value = int.from_bytes(self.memory.peek(address, BEAT_BYTES), "little")
        dut.m_axi_rid.value = burst.id
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = int(beat == BURST_BEATS - 1)
        dut.m_axi_rvalid.value = 1

    async def _run(self):
        dut = self.dut
        cycle = None
        while True:
            await RisingEdge(dut.clk)

            # Drive this cycle
            if dut.rst_n.value != 1:
                self.bursts = []
                self._current = None
                self._drive_idle()
            elif cycle is not None:
                cycle += 1
                dut.m_axi_arready.value = 1
                if self._current is None:
                    self._current = self._choose(cycle)
                if self._current is None:
                    dut.m_axi_rvalid.value = 0
                    dut.m_axi_rlast.value = 0
                else:
                    self._drive_beat(self._current)

            # Sample this cycle
            await ReadOnly()
            cycle = self.tb.timeline.cycle
            if dut.rst_n.value != 1 or not dut.m_axi_arvalid.value.is_resolvable:
                continue
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                fields = SimpleNamespace(**{name: int(getattr(dut, f"m_axi_{name}").value) for name in AR_FIELDS})
                self.memory.check_read_address(fields)
                held = fields.araddr in self._held
                self._held.discard(fields.araddr)
                burst = ReadBurst(fields.arid, fields.araddr, cycle, held)
                if held and fields.araddr in self._plans:
                    burst.plan = self._plans.pop(fields.araddr)
                self.bursts.append(burst)
            if self._current is not None and int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self._current.beats.append(cycle)
                self._current = None
