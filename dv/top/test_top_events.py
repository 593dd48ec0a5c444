# ============================================================================
# test_top_events.py  Cycle of each port event in its registers
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

import model
from tb import regs, top_build
from test_top import finish_run, lanes_for, make_bank, sector_records, start

BUILD = "gmb_bf64"

# Cycles from an event in cycle t to the cycle in which its registers change
LAST_TX_DELAY = 0
SWAP_DELAY = 0
TRANSMITS_DELAY = 1
OVERRUN_DELAY = 1
STREAM_DELAY = 2
ERR_SLOT_DELAY = 3
PRODUCER_DELAY = 3
BUS_ERROR_DELAY = 4
RECORDS_DELAY = 5

# A read performed in the cycle of the change returns the old value, one
# performed in the next cycle the new value
BEFORE = 0
AFTER = 1
SIDE_NAMES = ("old", "new")

# A read holds arready low until its data are taken two cycles later
READ_SPACING = 3
WORD = 0xFFFF_FFFF

# Cycles from acceptance to the cycle in which a read is performed
READ_LATENCY = 1
COEFF_READ_LATENCY = 2

# ============================================================================
# Helpers
# ============================================================================


def add_action(timeline, cycle, action):
    """Run ``action`` in stream cycle ``cycle`` after any action already there."""
    earlier = timeline.actions.get(cycle)
    if earlier is None:
        timeline.actions[cycle] = action
    else:
        def both():
            earlier()
            action()
        timeline.actions[cycle] = both


def read_cycle(event, delay, side, latency=READ_LATENCY):
    """Cycle in which the read must be accepted, ``latency`` cycles before it is performed."""
    return event + delay - latency + side


class TimedReads:
    """Register reads accepted in chosen cycles at the port pins.

    The responses are taken in the order of the reads. The register master
    must issue no read while one of these is outstanding.
    """

    def __init__(self, tb):
        self.tb = tb
        self.pending = []
        self.accepts = []
        self.done = []
        self.collector = None

    def can_accept(self, cycle):
        return cycle > self.tb.timeline.stream_cycle() and \
            all(abs(cycle - other) >= READ_SPACING for other in self.accepts)

    def schedule(self, cycle, address, mask, expected, label, latency=READ_LATENCY):
        tb = self.tb
        dut = tb.dut
        probe = {"cycle": cycle, "address": address, "mask": mask, "expected": expected,
                 "label": label, "ready": None, "performed": cycle + latency}

        def present():
            dut.s_axil_araddr.value = address
            dut.s_axil_arprot.value = 0
            dut.s_axil_arvalid.value = 1
            probe["ready"] = int(dut.s_axil_arready.value) == 1

        def withdraw():
            dut.s_axil_arvalid.value = 0

        if not tb.check(self.can_accept(cycle), f"{label}: read in cycle {cycle} cannot be placed"):
            return
        add_action(tb.timeline, cycle, present)
        add_action(tb.timeline, cycle + 1, withdraw)
        self.accepts.append(cycle)
        self.pending.append(probe)
        self.pending.sort(key=lambda item: item["cycle"])
        if self.collector is None:
            self.collector = cocotb.start_soon(self._collect())

    async def _collect(self):
        tb = self.tb
        while self.pending:
            response = await tb.axil.read_if.r_channel.recv()
            probe = self.pending.pop(0)
            value = int(response.rdata)
            label = probe["label"]
            tb.check(probe["ready"] is True, f"{label}: arready low in cycle {probe['cycle']}")
            tb.check(int(response.rresp) == 0, f"{label}: read answered {int(response.rresp)}")
            tb.dut._log.info("%s: read performed in cycle %d, 0x%x, expected 0x%x under mask 0x%x", label,
                             probe["performed"], value, probe["expected"], probe["mask"])
            tb.check(value & probe["mask"] == probe["expected"],
                     f"{label}: read performed in cycle {probe['performed']} gives 0x{value & probe['mask']:x}, "
                     f"expected 0x{probe['expected']:x}")
            self.done.append(label)
        self.collector = None

    async def drain(self, limit=400):
        for _ in range(limit):
            if not self.pending:
                return
            await self.tb.cycles(1)
        self.tb.check(False, f"{len(self.pending)} timed reads unanswered after {limit} cycles")
        self.pending.clear()


# ============================================================================
# 1 Accepted and overrun triggers
# ============================================================================


async def overrun_reads(tb, run, reads):
    """Four overrun triggers in the recording window, each with one read."""
    plan = (
        (regs.CNT_TRIG_OVERRUN, WORD, BEFORE),
        (regs.CNT_TRIG_OVERRUN, WORD, AFTER),
        (regs.IRQ_STATUS, regs.IRQ_TRIG_OVERRUN, BEFORE),
        (regs.IRQ_STATUS, regs.IRQ_TRIG_OVERRUN, AFTER),
    )
    count = 0
    for address, mask, side in plan:
        if address == regs.IRQ_STATUS:
            await tb.write(regs.IRQ_STATUS, regs.IRQ_TRIG_OVERRUN)
            expected = regs.IRQ_TRIG_OVERRUN if side else 0
            name = "TRIG_OVERRUN"
        else:
            expected = count + side
            name = "CNT_TRIG_OVERRUN"
        cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 24)
        run.overrun_trigger(cycle, 0, False)
        reads.schedule(read_cycle(cycle, OVERRUN_DELAY, side), address, mask, expected,
                       f"{name} {SIDE_NAMES[side]}, overrun in {cycle}")
        await reads.drain()
        count += 1


@cocotb.test()
async def trigger_event_timing(dut):
    """Four transmits of W = 256. An accepted trigger in cycle t changes LAST_TX in
    t and CNT_TRANSMITS in t + 1, and an overrun trigger changes CNT_TRIG_OVERRUN
    and TRIG_OVERRUN in t + 1. Each trigger meets one read, performed in the cycle
    of the change (old value) or in the next one (new value): CNT_TRANSMITS at the
    first two transmits, LAST_TX at the last two, and four overruns during the
    first window for the counter and the cause, the cause cleared before each."""
    bank = make_bank(64, 256, tx_per_frame=4, pitch=64)
    records = sector_records(4, fnumber=8)
    tb, run = await start(dut, bank, records)
    reads = TimedReads(tb)
    plan = (
        (regs.CNT_TRANSMITS, WORD, TRANSMITS_DELAY, BEFORE),
        (regs.CNT_TRANSMITS, WORD, TRANSMITS_DELAY, AFTER),
        (regs.LAST_TX, 0xFFF, LAST_TX_DELAY, BEFORE),
        (regs.LAST_TX, 0xFFF, LAST_TX_DELAY, AFTER),
    )
    accepted = 0
    last_tx = 0
    for t, (address, mask, delay, side) in enumerate(plan):
        record = records[t]
        cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(record.tx_index, t == 0, record, lanes_for(run, bank, record, 30 + t), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        if address == regs.LAST_TX:
            expected = record.tx_index if side else last_tx
            name = "LAST_TX"
        else:
            expected = accepted + side
            name = "CNT_TRANSMITS"
        reads.schedule(read_cycle(cycle, delay, side), address, mask, expected,
                       f"{name} {SIDE_NAMES[side]}, trigger of tx {record.tx_index} in {cycle}")
        await reads.drain()
        accepted += 1
        last_tx = record.tx_index
        if t == 0:
            await overrun_reads(tb, run, reads)
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))

    tb.check(len(reads.done) == 8, f"{len(reads.done)} of 8 timed reads answered")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_TRIG_OVERRUN)
    tb.finish()


# ============================================================================
# 2 Missing and extra beats
# ============================================================================

# Kind, stream, sample of the window, register and side of each beat event
STREAM_EVENTS = (
    ("missing", 1, 24, "counter", BEFORE),
    ("missing", 1, 48, "counter", AFTER),
    ("missing", 2, 72, "cause", BEFORE),
    ("missing", 3, 96, "cause", AFTER),
    ("extra", 0, 120, "counter", BEFORE),
    ("extra", 0, 144, "counter", AFTER),
)


@cocotb.test()
async def stream_event_timing(dut):
    """One window of W = 256 with four missing beats and two extra beats, each at
    its own sample. The tick in cycle t that captures the missing or discarded
    beat changes CNT_MISSING[s] or CNT_EXTRA[s] and STREAM_ERROR in t + 2. Each
    tick meets one read, performed in the cycle of the change or the next, and
    STREAM_ERROR is cleared before each of its two reads. Records bit-exact with
    the model, MISSING_SAMPLE on every line."""
    bank = make_bank(64, 256, pitch=64)
    records = sector_records(1, fnumber=8)
    tb, run = await start(dut, bank, records)
    reads = TimedReads(tb)
    missing = [(stream, sample) for kind, stream, sample, _, _ in STREAM_EVENTS if kind == "missing"]
    extra = [(stream, sample) for kind, stream, sample, _, _ in STREAM_EVENTS if kind == "extra"]
    cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
    window = run.transmit(0, True, records[0], lanes_for(run, bank, records[0], 7), cycle=cycle,
                          missing=missing, extra=extra)
    tb.timeline.set_watchdog(run.wait_budget(window) + 4000, "window")

    counts = {}
    for kind, stream, sample, register, side in STREAM_EVENTS:
        tick = tb.timeline.tick_cycle(window.first_beat + sample)
        if register == "cause":
            await tb.write(regs.IRQ_STATUS, regs.IRQ_STREAM_ERROR)
            tb.check(tb.timeline.stream_cycle() < tick - 4, f"STREAM_ERROR cleared too late for the tick in {tick}")
            address, mask = regs.IRQ_STATUS, regs.IRQ_STREAM_ERROR
            expected = regs.IRQ_STREAM_ERROR if side else 0
            name = f"STREAM_ERROR, {kind} beat of stream {stream}"
        else:
            address = regs.missing_address(stream) if kind == "missing" else regs.extra_address(stream)
            mask = WORD
            expected = counts.get((kind, stream), 0) + side
            name = f"CNT_{kind.upper()}[{stream}]"
        reads.schedule(read_cycle(tick, STREAM_DELAY, side), address, mask, expected,
                       f"{name} {SIDE_NAMES[side]}, tick of sample {sample} in {tick}")
        await reads.drain()
        counts[(kind, stream)] = counts.get((kind, stream), 0) + 1

    tb.check(len(reads.done) == len(STREAM_EVENTS), f"{len(reads.done)} of {len(STREAM_EVENTS)} timed reads answered")
    await run.wait_recorded(window)
    await run.wait_published(run.wait_budget(window))
    discarded = await tb.read(regs.extra_address(0))
    tb.check(discarded == 2, f"CNT_EXTRA[0] reads {discarded} at the end, 2 beats discarded")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_STREAM_ERROR)
    tb.finish()


# ============================================================================
# 3 Write responses
# ============================================================================

# One write response at most every RESPONSE_GAP cycles, so that the reads
# placed around one response never meet those of the next
RESPONSE_GAP = 8

# Slots whose data burst (0 or 1) or header gets SLVERR
DATA_FAULTS = {0: 0, 2: 1, 8: 0, 10: 1}
HEADER_FAULTS = (5, 13)

# The first record of windows 0 and 2 is kept for RECORD_DONE
RECORD_DONE_SLOTS = (0, 8)


class ResponseProbe:
    """One read placed around the change caused by a chosen write response."""

    def __init__(self, name, kind, slot, address, mask, delay, side, expected):
        self.name = name
        self.kind = kind
        self.slot = slot
        self.address = address
        self.mask = mask
        self.delay = delay
        self.side = side
        self.expected = expected

    def matches(self, response):
        if self.kind != response["kind"]:
            return False
        if self.slot is not None:
            return response["slot"] == self.slot
        return response["slot"] not in RECORD_DONE_SLOTS


class WriteResponses:
    """Write responses at the AXI4 master, each with its cycle, slot and kind.

    Responses come in burst order, so the n-th response belongs to the n-th
    burst address. The producer index follows the interface rules: a header
    response in cycle t lets the record publish in t + 3 at the earliest,
    one slot per cycle, in slot order.
    """

    def __init__(self, tb, ring, reads, probes):
        self.tb = tb
        self.ring = ring
        self.reads = reads
        self.probes = list(probes)
        self.responses = []
        self.errors = 0
        self.error_slot = 0
        self.complete = {}
        self.published = {}
        self.next_publish = 0
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.tb.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.rst_n.value != 1 or int(dut.m_axi_bvalid.value) != 1 or int(dut.m_axi_bready.value) != 1:
                continue
            self._response(self.tb.timeline.stream_cycle(), int(dut.m_axi_bresp.value))

    def _response(self, cycle, bresp):
        address, _ = self.tb.memory.write_bursts[len(self.responses)]
        offset = address - self.ring.base
        slot = offset // self.ring.slot_bytes
        header = offset % self.ring.slot_bytes < regs.HEADER_BYTES
        error = bresp != 0
        response = {"cycle": cycle, "slot": slot, "header": header, "error": error,
                    "errors_before": self.errors, "error_slot_before": self.error_slot}
        self.responses.append(response)
        if error:
            self.errors += 1
        if header and error:
            self.error_slot = 1 << 31 | slot
        if header:
            self.complete[slot] = cycle
            self._publish()

        if error:
            response["kind"] = "header error" if header else "data error"
        elif header and self.published.get(slot) == cycle + PRODUCER_DELAY:
            response["kind"] = "record done"
        else:
            response["kind"] = "other"
        for probe in self.probes:
            if probe.matches(response):
                accept = read_cycle(cycle, probe.delay, probe.side)
                if self.reads.can_accept(accept):
                    self.reads.schedule(accept, probe.address, probe.mask, probe.expected(response),
                                        f"{probe.name} {SIDE_NAMES[probe.side]}, response for slot {slot} "
                                        f"in {cycle}")
                    self.probes.remove(probe)
                break

    def _publish(self):
        previous = max(self.published.values(), default=None)
        while self.next_publish in self.complete:
            earliest = self.complete[self.next_publish] + PRODUCER_DELAY
            cycle = earliest if previous is None else max(earliest, previous + 1)
            self.published[self.next_publish] = cycle
            previous = cycle
            self.next_publish += 1

    async def wait_published(self, count, budget):
        """Wait until ``count`` records have published and every read is answered."""
        timeline = self.tb.timeline
        start = timeline.stream_cycle()
        while self.next_publish < count or max(self.published.values()) + 8 > timeline.stream_cycle():
            if timeline.stream_cycle() - start > budget:
                self.tb.check(False, f"{self.next_publish} of {count} records complete after {budget} cycles")
                return
            await self.tb.cycles(8)
        await self.reads.drain()


def response_probes():
    """Every read of the write-response case, fixed ones first."""
    def flag(bit):
        return lambda response: bit

    def count_before(response):
        return response["errors_before"]

    def count_after(response):
        return response["errors_before"] + 1

    return [
        ResponseProbe("BUS_ERROR", "data error", 0, regs.IRQ_STATUS, regs.IRQ_BUS_ERROR, BUS_ERROR_DELAY,
                      BEFORE, flag(0)),
        ResponseProbe("CNT_BUS_ERR", "data error", 2, regs.CNT_BUS_ERR, WORD, BUS_ERROR_DELAY, BEFORE,
                      count_before),
        ResponseProbe("RECORD_DONE", "record done", 0, regs.IRQ_STATUS, regs.IRQ_RECORD_DONE, RECORDS_DELAY,
                      BEFORE, flag(0)),
        ResponseProbe("RING_ERR_SLOT", "header error", 5, regs.RING_ERR_SLOT, WORD, ERR_SLOT_DELAY, BEFORE,
                      lambda response: response["error_slot_before"]),
        ResponseProbe("BUS_ERROR", "data error", 8, regs.IRQ_STATUS, regs.IRQ_BUS_ERROR, BUS_ERROR_DELAY,
                      AFTER, flag(regs.IRQ_BUS_ERROR)),
        ResponseProbe("CNT_BUS_ERR", "data error", 10, regs.CNT_BUS_ERR, WORD, BUS_ERROR_DELAY, AFTER,
                      count_after),
        ResponseProbe("RECORD_DONE", "record done", 8, regs.IRQ_STATUS, regs.IRQ_RECORD_DONE, RECORDS_DELAY,
                      AFTER, flag(regs.IRQ_RECORD_DONE)),
        ResponseProbe("RING_ERR_SLOT", "header error", 13, regs.RING_ERR_SLOT, WORD, ERR_SLOT_DELAY, AFTER,
                      lambda response: 1 << 31 | response["slot"]),
        ResponseProbe("RING_PRODUCER", "record done", None, regs.RING_PRODUCER, 0xFFFF, PRODUCER_DELAY, BEFORE,
                      lambda response: response["slot"]),
        ResponseProbe("RING_PRODUCER", "record done", None, regs.RING_PRODUCER, 0xFFFF, PRODUCER_DELAY, AFTER,
                      lambda response: response["slot"] + 1),
        ResponseProbe("CNT_RECORDS", "record done", None, regs.CNT_RECORDS, WORD, RECORDS_DELAY, BEFORE,
                      lambda response: response["slot"]),
        ResponseProbe("CNT_RECORDS", "record done", None, regs.CNT_RECORDS, WORD, RECORDS_DELAY, AFTER,
                      lambda response: response["slot"] + 1),
    ]


@cocotb.test()
async def write_response_event_timing(dut):
    """Four transmits of W = 256 in no-overlap mode, 16 records in slots 0 to 15,
    with one write response at most every eight cycles. A response in cycle t
    changes RING_ERR_SLOT (header SLVERR) and RING_PRODUCER (header response of
    the record at the producer index) in t + 3, CNT_BUS_ERR and BUS_ERROR (any
    SLVERR) in t + 4, and CNT_RECORDS and RECORD_DONE (IRQ_MOD_COUNT 1) in
    t + 5. Data bursts of slots 0, 2, 8 and 10 and headers of slots 5 and 13
    get SLVERR. Each source meets one read performed in the cycle of the change
    and one in the next cycle, at different responses, with RECORD_DONE and
    BUS_ERROR cleared before each of their reads. Records bit-exact apart from
    the failed writes."""
    bank = make_bank(64, 256, tx_per_frame=4, pitch=64)
    records = sector_records(4, fnumber=8)
    tb, run = await start(dut, bank, records)
    ring = run.ring
    reads = TimedReads(tb)

    def pace():
        cycle = 0
        while True:
            yield cycle % RESPONSE_GAP != 0
            cycle += 1

    tb.memory.write_if.b_channel.set_pause_generator(pace())
    faults = {ring.slot_address(slot) + regs.HEADER_BYTES + 256 * burst for slot, burst in DATA_FAULTS.items()}
    header_faults = [ring.slot_address(slot) for slot in HEADER_FAULTS]
    tb.memory.write_fault = lambda address: address in faults or \
        any(base <= address < base + regs.HEADER_BYTES for base in header_faults)
    watch = WriteResponses(tb, ring, reads, response_probes())

    for t in range(4):
        if t == 2:
            await tb.write(regs.IRQ_STATUS, regs.IRQ_RECORD_DONE | regs.IRQ_BUS_ERROR)
        record = records[t]
        cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(record.tx_index, t == 0, record, lanes_for(run, bank, record, 50 + t), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await watch.wait_published(4 * (t + 1), run.wait_budget(window))

    left = [f"{probe.name} {SIDE_NAMES[probe.side]}" for probe in watch.probes]
    tb.check(not left, f"no response placed the reads {left}")
    tb.check(len(reads.done) == 12, f"{len(reads.done)} of 12 timed reads answered")
    tb.check(len(watch.responses) == len(tb.memory.write_bursts),
             f"{len(watch.responses)} responses seen for {len(tb.memory.write_bursts)} bursts")
    missed = sorted(faults - set(tb.memory.faulted_writes))
    tb.check(not missed, f"no burst met the injected errors at {[hex(a) for a in missed]}")
    tb.memory.write_if.b_channel.clear_pause_generator()
    tb.memory.write_if.b_channel.pause = False

    for window in run.windows:
        for expected in window.records:
            if expected.slot in DATA_FAULTS:
                expected.status |= model.BUS_ERROR
                got = ring.read_slot(expected.slot)
                tb.check(got.status == expected.status, f"slot {expected.slot} status 0x{got.status:x}, "
                                                        f"model 0x{expected.status:x}")
        window.records = [r for r in window.records if r.slot not in DATA_FAULTS and r.slot not in HEADER_FAULTS]
    errors = await tb.read(regs.CNT_BUS_ERR)
    tb.check(errors == len(DATA_FAULTS) + len(HEADER_FAULTS), f"CNT_BUS_ERR reads {errors} at the end")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_BUS_ERROR)
    tb.finish()


# ============================================================================
# 4 Bank swap
# ============================================================================

COEFF_ENTRY = 37

# Entry value committed before each swap, 18-bit signed, each unlike the last
COEFF_VALUES = (46021, -74565, 99999, -1, 12345, -131072, 131071)

SWAP_BITS = regs.STATUS_COMMIT_PENDING | regs.STATUS_ACTIVE_BANK
SWAP_PROBES = (
    ("IQ_COEFF", BEFORE),
    ("IQ_COEFF", AFTER),
    ("BANK_GEN", BEFORE),
    ("BANK_GEN", AFTER),
    ("STATUS", BEFORE),
    ("STATUS", AFTER),
)


def swap_bits(pending, active):
    return (regs.STATUS_COMMIT_PENDING if pending else 0) | (regs.STATUS_ACTIVE_BANK if active else 0)


@cocotb.test()
async def bank_swap_timing(dut):
    """Seven frames of one transmit of W = 256, each starting with a commit
    pending. The first frame start loads the banks, and every later one meets
    one read performed in its cycle t (old value) or in t + 1 (new value):
    IQ_COEFF[37], BANK_GEN, and COMMIT_PENDING with ACTIVE_BANK. Before each
    commit the shadow bank gets a new value of the entry, unlike the value in
    the active bank. Reads reach the shadow bank, so the entry reads the value
    just written in t and the old active bank's value in t + 1. Records
    bit-exact."""
    bank = make_bank(64, 256, pitch=64)
    bank.iq_coeff[COEFF_ENTRY] = COEFF_VALUES[0]
    records = sector_records(1, fnumber=8)
    record = records[0]
    tb, run = await start(dut, bank, records)
    reads = TimedReads(tb)

    # The reset value of ACTIVE_BANK is not specified, so the bank read before
    # the first swap is the reference and every swap must invert it.
    status = await tb.read(regs.STATUS)
    active = int(status & regs.STATUS_ACTIVE_BANK != 0)
    tb.check(status & regs.STATUS_COMMIT_PENDING, f"STATUS 0x{status:x}: the first commit is not pending")
    coeff = [0, 0]
    coeff[1 - active] = COEFF_VALUES[0]
    generation = 0

    for step in range(len(SWAP_PROBES) + 1):
        if step:
            await tb.wait_register(regs.STATUS, lambda value: not value & regs.STATUS_SHADOW_LOCKED, 4000,
                                   "STATUS.SHADOW_LOCKED clear")
            loaded = bank.copy()
            loaded.iq_coeff[COEFF_ENTRY] = COEFF_VALUES[step]
            await run.write_shadow(loaded)
            await run.commit()
            coeff[1 - active] = COEFF_VALUES[step]
        entry = await tb.read(regs.iq_coeff_address(COEFF_ENTRY))
        tb.check(entry == coeff[1 - active] & WORD, f"IQ_COEFF[{COEFF_ENTRY}] reads 0x{entry:x} before frame {step}, "
                                                    f"written 0x{coeff[1 - active] & WORD:x}")

        cycle = run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        window = run.transmit(record.tx_index, True, record, lanes_for(run, bank, record, 60 + step), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 8000, f"frame {step}")

        if step:
            name, side = SWAP_PROBES[step - 1]
            latency = READ_LATENCY
            if name == "IQ_COEFF":
                address, mask, latency = regs.iq_coeff_address(COEFF_ENTRY), WORD, COEFF_READ_LATENCY
                expected = (coeff[active] if side else coeff[1 - active]) & WORD
            elif name == "BANK_GEN":
                address, mask = regs.BANK_GEN, 0xFFFF
                expected = generation + side
            else:
                address, mask = regs.STATUS, SWAP_BITS
                expected = swap_bits(False, 1 - active) if side else swap_bits(True, active)
            reads.schedule(read_cycle(cycle, SWAP_DELAY, side, latency), address, mask, expected,
                           f"{name} {SIDE_NAMES[side]}, frame start in {cycle}", latency)
            await reads.drain()
        active = 1 - active
        generation += 1

        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        generation_read = await tb.read(regs.BANK_GEN)
        tb.check(generation_read == generation, f"BANK_GEN {generation_read} after frame {step}, {generation} swaps")
        status = await tb.read(regs.STATUS)
        tb.check(status & SWAP_BITS == swap_bits(False, active),
                 f"STATUS 0x{status:x} after frame {step}, active bank {active} expected")

    tb.check(len(reads.done) == len(SWAP_PROBES), f"{len(reads.done)} of {len(SWAP_PROBES)} timed reads answered")
    tb.check([w.generation for w in run.windows] == list(range(1, len(SWAP_PROBES) + 2)),
             f"model generations {[w.generation for w in run.windows]}")
    await finish_run(tb, run)
    tb.finish()


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_event_timing": ["trigger_event_timing", "stream_event_timing", "write_response_event_timing"],
    "test_swap_timing": ["bank_swap_timing"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD)
