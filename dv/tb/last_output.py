# ============================================================================
# last_output.py  Last output of each window on the AXI4 write channels
# ============================================================================

import cocotb
from cocotb.triggers import Event, FallingEdge

from tb import regs
from tb.env import handshake

BEAT_BYTES = 16
HEADER_BEATS = regs.HEADER_BYTES // BEAT_BYTES
TRIGGER_GAP = 64


def data_beats(record):
    """Write-data beats of a record's samples: 3 W, 2 W, 6 M or 4 M bytes in whole beats."""
    if record.status & regs.ST_NO_FIT:
        return 0
    if record.iq:
        size = (4 if record.format16 else 6) * (record.length >> record.decim)
    else:
        size = (2 if record.format16 else 3) * record.length
    return -(-size // BEAT_BYTES)


class WindowOutputs:
    """The write beats that a window's records must make, and the cycle of the last."""

    def __init__(self, window, ring):
        self.window = window
        self.slots = {}
        for record in window.records:
            self.slots[record.slot] = data_beats(record)
        self.total = sum(HEADER_BEATS + beats for beats in self.slots.values())
        self.countable = bool(window.records) and not any(
            record.status & regs.ST_DROPPED for record in window.records)
        self.ring = ring
        self.first = None
        self.seen = 0
        self.last_cycle = None
        self.done = Event()
        self.aim = None
        self.hold = None


class LastOutputMonitor:
    """W handshakes of the ring, counted against the beats that the model's records make.

    The interface gives a record's data as whole 16-byte beats from byte 32
    of its slot and its header as two beats at the start, written last. The
    beats of the windows are taken in the order in which the windows were
    expected, so a window must be expected before its first beat, and the
    window's last output is the beat that completes its count. Write data
    may lead its address, so the addresses are matched to the beats in
    ``check``, burst by burst in AW order, once every address has arrived.

    A window with an aim has its last header held on wready, so that the
    trigger 64 cycles after its last beat falls the aimed number of cycles
    after a tick. The hold starts after the beat before that header and
    ends in the cycle that puts the last beat, at one beat per cycle from
    the release, on the aim. The difference between that estimate and the
    beat as seen corrects the next aim.
    """

    def __init__(self, tb, run):
        self.tb = tb
        self.run = run
        self.expected = []
        self.pending = []
        self.addresses = []
        self.beats = []
        self.triggers = []
        self.stray = []
        self.holding = None
        self.correction = 0
        self._task = cocotb.start_soon(self._watch())

    def expect(self, window, aim=None):
        """Count the beats of a window from now on, and aim its last output when asked."""
        outputs = WindowOutputs(window, self.run.ring)
        outputs.aim = aim
        self.expected.append(outputs)
        self.pending.append(outputs)
        if not outputs.countable:
            self.tb.check(False, f"tx {window.tx_index}: the window has no records or a dropped one, "
                                 "so its beats cannot be counted")
            outputs.done.set()
            self.pending.remove(outputs)
        return outputs

    async def last_output(self, outputs):
        """Stream cycle of the window's last output, once its count is complete."""
        await outputs.done.wait()
        return outputs.last_cycle

    async def _watch(self):
        dut = self.tb.dut
        timeline = self.tb.timeline
        while True:
            await FallingEdge(dut.clk)
            cycle = timeline.stream_cycle()
            if handshake(dut.m_axi_awvalid, dut.m_axi_awready):
                self.addresses.append((int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1))
            beat = handshake(dut.m_axi_wvalid, dut.m_axi_wready)
            if beat:
                self.beats.append((cycle, int(dut.m_axi_wlast.value)))
                self._count(cycle)
            elif self.holding is not None and dut.m_axi_wvalid.value.is_resolvable and \
                    int(dut.m_axi_wvalid.value) == 1:
                self._release(cycle)
            if dut.trig_valid.value.is_resolvable and int(dut.trig_valid.value) == 1:
                self.triggers.append(cycle)

    def _release(self, cycle):
        """Lift the hold of wready in the cycle that puts the last beat on the aim.

        Lifted in cycle r, wready is high from r + 1, so the last of the n
        beats left is estimated at r + n. The hold lasts at least one cycle
        after the header is presented, because a release in the cycle of the
        presentation was seen to put the last beat one cycle later.
        """
        outputs = self.holding
        left = outputs.total - outputs.seen
        if outputs.hold["presented"] is None:
            outputs.hold["presented"] = cycle
            estimate = cycle + 1 + left + self.correction
            target = outputs.aim + regs.TICK_LEAD - TRIGGER_GAP
            outputs.hold["release"] = cycle + 1 + (target - estimate) % regs.CYCLES_PER_PERIOD
        if cycle >= outputs.hold["release"]:
            outputs.hold["estimate"] = cycle + left + self.correction
            self.tb.memory.write_if.w_channel.pause = False
            self.holding = None

    def _count(self, cycle):
        if not self.pending:
            self.stray.append((len(self.beats) - 1, cycle))
            return
        outputs = self.pending[0]
        if outputs.first is None:
            outputs.first = len(self.beats) - 1
        outputs.seen += 1
        if outputs.aim is not None and outputs.hold is None and outputs.seen == outputs.total - HEADER_BEATS:
            outputs.hold = {"presented": None, "release": None, "estimate": None}
            self.holding = outputs
            self.tb.memory.write_if.w_channel.pause = True
        if outputs.seen == outputs.total:
            outputs.last_cycle = cycle
            if self.holding is outputs:
                self.tb.memory.write_if.w_channel.pause = False
                self.holding = None
            if outputs.hold is not None and outputs.hold["estimate"] is not None:
                self.correction += cycle - outputs.hold["estimate"]
            self.pending.pop(0)
            outputs.done.set()

    # ========================================================================
    # Checks
    # ========================================================================

    def beat_addresses(self):
        """Address of each W beat whose burst address has arrived, in beat order."""
        addresses = []
        bursts = iter(self.addresses)
        burst = None
        index = 0
        for _, final in self.beats:
            if burst is None:
                burst = next(bursts, None)
                index = 0
            if burst is None:
                addresses.append(None)
            else:
                addresses.append(burst[0] + BEAT_BYTES * index)
                index += 1
            if final:
                if burst is not None:
                    self.tb.check(index == burst[1], f"W burst at 0x{burst[0]:x} has {index} beats, awlen gives "
                                                     f"{burst[1]}")
                burst = None
        return addresses

    def check_window(self, outputs, addresses):
        """Every beat of the window lies in one of its slots, once, header last."""
        tb = self.tb
        window = outputs.window
        where = f"tx {window.tx_index}"
        if not tb.check(outputs.last_cycle is not None,
                        f"{where}: {outputs.seen} write beats seen, the records make {outputs.total}"):
            return
        ring = outputs.ring
        seen = {slot: [] for slot in outputs.slots}
        for index in range(outputs.first, outputs.first + outputs.total):
            address = addresses[index]
            if not tb.check(address is not None, f"{where}: write beat {index} has no address"):
                return
            slot, offset = divmod(address - ring.base, ring.slot_bytes)
            if not tb.check(slot in seen and 0 <= address - ring.base,
                            f"{where}: write beat at 0x{address:x} outside the window's slots"):
                return
            seen[slot].append(offset)
        for slot, beats in outputs.slots.items():
            want = list(range(0, regs.HEADER_BYTES, BEAT_BYTES))
            want += [regs.HEADER_BYTES + BEAT_BYTES * k for k in range(beats)]
            tb.check(sorted(seen[slot]) == want,
                     f"{where} slot {slot}: {len(seen[slot])} beats at {len(set(seen[slot]))} offsets, the record "
                     f"makes {len(want)}")
            header = [n for n, offset in enumerate(seen[slot]) if offset < regs.HEADER_BYTES]
            tb.check(header and min(header) == len(seen[slot]) - HEADER_BEATS,
                     f"{where} slot {slot}: the header is not the record's last write")
        last = addresses[outputs.first + outputs.total - 1]
        tb.check((last - ring.base) % ring.slot_bytes == regs.HEADER_BYTES - BEAT_BYTES,
                 f"{where}: the last output at 0x{last:x} is not the second header beat of a record")

    def gaps(self):
        """Cycles from each window's last output to the next trigger seen on i_trig_valid."""
        result = []
        for before, after in zip(self.expected, self.expected[1:]):
            if before.last_cycle is None:
                result.append((after.window, None))
                continue
            later = [cycle for cycle in self.triggers if cycle > before.last_cycle]
            result.append((after.window, later[0] - before.last_cycle if later else None))
        return result

    def check(self, gap=TRIGGER_GAP):
        """Beats of every window, the measured gaps, logged, and the trigger phases.

        Returns the phase of each measured trigger in its sample period, 0 being
        the cycle of the tick.
        """
        tb = self.tb
        tb.check(not self.stray, f"{len(self.stray)} write beats outside every window, first at stream cycle "
                                 f"{self.stray[0][1] if self.stray else None}")
        addresses = self.beat_addresses()
        for outputs in self.expected:
            self.check_window(outputs, addresses)
            if outputs.hold is not None:
                tb.dut._log.info("tx %d: last header presented in stream cycle %s, wready held to %s, last output "
                                 "%s (estimate %s)", outputs.window.tx_index, outputs.hold["presented"],
                                 outputs.hold["release"], outputs.last_cycle, outputs.hold["estimate"])
        phases = []
        for number, ((window, measured), before) in enumerate(zip(self.gaps(), self.expected), 1):
            phase = (window.trigger_cycle - regs.TICK_LEAD) % regs.CYCLES_PER_PERIOD
            tb.dut._log.info("transmit %d (tx %d): trigger %s cycles after the last output of the window before "
                             "(stream cycle %s), %d cycles after its tick", number, window.tx_index, measured,
                             before.last_cycle, phase)
            tb.check(measured == gap, f"tx {window.tx_index}: trigger {measured} cycles after the last output, "
                                      f"not {gap}")
            tb.check(measured is None or window.trigger_cycle == before.last_cycle + measured,
                     f"tx {window.tx_index}: trigger seen in another cycle than scheduled")
            phases.append(phase)
        return phases
