# ============================================================================
# env.py  Testbench environment: clock, reset, ports and helpers
# ============================================================================

import os
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from tb import regs
from tb.memory import SystemMemory
from tb.record_reads import RecordReads
from tb.timeline import Timeline

CLOCK_PERIOD_PS = 2778
POLL_GAP = 4

# Readies sampled in the first cycle after reset
FIRST_CYCLE_READIES = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "m_axi_bready", "m_axi_rready",
                       "afe0_tready")


def handshake(valid, ready):
    """A valid and ready both resolved and high in the sampled cycle."""
    return valid.value.is_resolvable and ready.value.is_resolvable and \
        int(valid.value) == 1 and int(ready.value) == 1


class CheckFailed(AssertionError):
    pass


class Testbench:
    """Clock, reset, register port, memory, streams and trigger of the top."""

    __test__ = False

    def __init__(self, dut, large=None, phases=None, seed=1, read_latency=8, interleaved_reads=False):
        self.dut = dut
        if large is None:
            large = os.environ.get("GMB_TB_BUILD", "gmb_bf64") == "gmb_bf128"
        self.large = large
        self.num_streams = 8 if large else 4
        self.channels = 16 * self.num_streams
        self.seed = seed
        if phases is None:
            phases = [0] + [(s * 3) % (regs.MAX_SKEW + 1) for s in range(1, self.num_streams)]
        self.cover = Counter()
        self.timeline = Timeline(dut, self.num_streams, phases, noise_seed=seed, cover=self.cover)
        self.errors = []

        dut.rst_n.value = 0
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.axil.write_if.log.setLevel("WARNING")
        self.axil.read_if.log.setLevel("WARNING")
        self.memory = SystemMemory(dut, dut.clk, dut.rst_n, read_latency=read_latency,
                                   reads=not interleaved_reads)
        self.reads = RecordReads(self) if interleaved_reads else None
        self._timeline_task = None
        self._ready_task = None
        self.power = None

    # ========================================================================
    # Clock and reset
    # ========================================================================

    async def start(self, reset_cycles=12):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start())
        self._timeline_task = cocotb.start_soon(self.timeline.run())
        self._ready_task = cocotb.start_soon(self._ready_monitor())
        await self.reset(reset_cycles)

    async def reset(self, cycles=12):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    def check(self, condition, message):
        """Record a failed check and carry on, so one run reports every fault."""
        if not condition:
            self.errors.append(message)
            self.dut._log.error("check failed: %s", message)
        return condition

    def attach_power_monitor(self):
        from tb.power_monitor import PowerMonitor
        self.power = PowerMonitor.attach(self)
        return self.power

    def require_cover(self, points):
        """Fail for every named cover point that was not hit."""
        for point in points:
            self.check(self.cover[point] > 0, f"cover point {point} not hit")

    def finish(self):
        if self.power is not None:
            self.power.finish()
        for point in sorted(self.cover):
            self.dut._log.info("cover %s: %d", point, self.cover[point])
        self.check(self.timeline.expired is None, f"{self.timeline.expired}")
        faults = self.dut.ram_clock_faults.value
        faults = int(faults) if faults.is_resolvable else str(faults)
        self.check(faults == 0, f"{faults} memory clock edges against the RAM accesses out of rule, "
                                f"the first three of each RAM logged as 'ram clock fault'")
        for message in self.memory.protocol.errors:
            self.check(False, f"memory port: {message}")
        self.memory.protocol.errors.clear()
        if self.errors:
            raise CheckFailed(f"{len(self.errors)} checks failed, first: {self.errors[0]}")

    async def _ready_monitor(self):
        """bready, rready and tready never fall out of reset, and are high in
        the first cycle after reset. Watched on their edges, not every cycle."""
        dut = self.dut
        readies = [dut.m_axi_bready, dut.m_axi_rready] + \
            [getattr(dut, f"afe{s}_tready") for s in range(self.num_streams)]
        cocotb.start_soon(self._first_cycle_monitor(readies))
        while True:
            await First(*[FallingEdge(handle) for handle in readies])
            if dut.rst_n.value == 1:
                low = [h._name for h in readies if not h.value.is_resolvable or int(h.value) != 1]
                self.check(False, f"{', '.join(low)} fell out of reset at stream cycle "
                                  f"{self.timeline.stream_cycle()}")
                return

    async def _first_cycle_monitor(self, readies):
        """In the second cycle of each reset every ready, valid and o_irq is low,
        and in the first cycle after it the readies are high."""
        dut = self.dut
        quiet = readies + [dut.s_axil_awready, dut.s_axil_wready, dut.s_axil_arready, dut.s_axil_bvalid,
                           dut.s_axil_rvalid, dut.m_axi_awvalid, dut.m_axi_wvalid, dut.m_axi_arvalid, dut.irq]
        clock = RisingEdge(dut.clk)
        while True:
            if dut.rst_n.value == 1:
                await FallingEdge(dut.rst_n)
            await clock
            await clock
            if dut.rst_n.value == 0:
                high = [h._name for h in quiet if not h.value.is_resolvable or int(h.value) != 0]
                self.check(not high, f"{', '.join(high)} not low in the second cycle of reset")
                await RisingEdge(dut.rst_n)
            await clock
            low = [h._name for h in readies if not h.value.is_resolvable or int(h.value) != 1]
            self.check(not low, f"{', '.join(low)} low in the first cycle after reset")

    async def first_cycle_access(self, write_address, write_value, read_address, read_value, tx_index=1,
                                 pending=None):
        """Release reset with the streams restarting, and present a register
        write, a register read and a trigger in the first cycle after it.

        Every ready of the register port, the memory port and the streams must
        be high in that cycle, the write answered OKAY and the read give
        ``read_value``. ``pending`` is an access flushed by the reset, which is
        cancelled before the responses are taken so that it cannot take one.
        Returns the stream origin of the release.
        """
        dut = self.dut
        timeline = self.timeline
        timeline.stop_streams()
        await self.cycles(4)
        seen = {}

        def release():
            dut.rst_n.value = 1
            dut.s_axil_awvalid.value = 1
            dut.s_axil_awaddr.value = write_address
            dut.s_axil_awprot.value = 0
            dut.s_axil_wvalid.value = 1
            dut.s_axil_wdata.value = write_value & 0xFFFFFFFF
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_arvalid.value = 1
            dut.s_axil_araddr.value = read_address
            dut.s_axil_arprot.value = 0

        def sample():
            for name in FIRST_CYCLE_READIES:
                seen[name] = int(getattr(dut, name).value)
            for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid"):
                getattr(dut, name).value = 0

        timeline.start_streams(delay=3)
        released = timeline.origin
        timeline.actions[0] = release
        timeline.actions[1] = sample
        timeline.schedule_trigger(0, tx_index, True)
        await self.cycles(12)
        if pending is not None:
            pending.cancel()

        for name, value in seen.items():
            self.check(value == 1, f"{name} low in the first cycle after reset")
        self.check(len(seen) == len(FIRST_CYCLE_READIES), "first-cycle sample not taken")
        response = await self.axil.write_if.b_channel.recv()
        self.check(int(response.bresp) == 0, f"first-cycle write answered {int(response.bresp)}")
        response = await self.axil.read_if.r_channel.recv()
        self.check(int(response.rdata) == read_value,
                   f"first-cycle read of 0x{read_address:04x} gave 0x{int(response.rdata):x}, "
                   f"expected 0x{read_value:x}")
        return released

    # ========================================================================
    # Register port
    # ========================================================================

    async def write(self, address, value, expect=AxiResp.OKAY):
        response = await self.axil.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        if response is None:
            # A reset flushes an access in flight, which then has no response
            if expect is not None:
                self.check(False, f"write 0x{address:04x} flushed by a reset")
            return None
        if response.resp == AxiResp.SLVERR and address >= regs.WINDOW_LEN:
            self.cover["C8 write to a locked shadow bank"] += 1
        if expect is not None:
            self.check(response.resp == expect,
                       f"write 0x{address:04x} = 0x{value & 0xFFFFFFFF:x} answered {response.resp.name}, expected {expect.name}")
        return response.resp

    async def read(self, address, expect=AxiResp.OKAY):
        response = await self.axil.read(address, 4)
        if response is None:
            if expect is not None:
                self.check(False, f"read 0x{address:04x} flushed by a reset")
            return None
        if expect is not None:
            self.check(response.resp == expect,
                       f"read 0x{address:04x} answered {response.resp.name}, expected {expect.name}")
        return int.from_bytes(response.data, "little")

    def timed_write(self, stream_cycle, address, value, log):
        """Present a register write from ``stream_cycle`` so that, with awready and
        wready high, it is accepted on the next edge, together with whatever the
        timeline drives in that cycle. ``log`` receives True when both readies
        were high. The response is left for ``take_response``. The register
        master must be idle for writes."""
        dut = self.dut

        def present():
            dut.s_axil_awaddr.value = address
            dut.s_axil_awprot.value = 0
            dut.s_axil_wdata.value = value & 0xFFFFFFFF
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            log.append(int(dut.s_axil_awready.value) == 1 and int(dut.s_axil_wready.value) == 1)

        def withdraw():
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0

        self.timeline.actions[stream_cycle] = present
        self.timeline.actions[stream_cycle + 1] = withdraw

    async def take_response(self):
        response = await self.axil.write_if.b_channel.recv()
        return int(response.bresp)

    async def write_many(self, writes):
        for address, value in writes:
            await self.write(address, value)

    async def read_issued(self):
        low = await self.read(regs.ISSUED_LO)
        high = await self.read(regs.ISSUED_HI)
        return (high & 0xFFFF) << 32 | low

    async def wait_register(self, address, predicate, max_cycles, what):
        """Poll a register until predicate(value) holds, failing past max_cycles."""
        start = self.timeline.cycle
        while True:
            value = await self.read(address)
            if predicate(value):
                return value
            if self.timeline.cycle - start > max_cycles:
                self.check(False, f"{what} not reached within {max_cycles} cycles, last 0x{value:x}")
                return None
            await ClockCycles(self.dut.clk, POLL_GAP)

    # ========================================================================
    # Interrupt
    # ========================================================================

    async def check_irq_level(self):
        """o_irq equals the OR of enabled causes, read around one status read."""
        before = int(self.dut.irq.value == 1)
        status = await self.read(regs.IRQ_STATUS)
        enable = await self.read(regs.IRQ_ENABLE)
        after = int(self.dut.irq.value == 1)
        expected = int(status & enable != 0)
        self.check(expected in (before, after),
                   f"o_irq {before}/{after} while IRQ_STATUS 0x{status:x} and IRQ_ENABLE 0x{enable:x}")
        return status
