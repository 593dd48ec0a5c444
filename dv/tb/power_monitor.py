# ============================================================================
# power_monitor.py  Gate enables, gated RAM accesses and outputs per slice
# ============================================================================

from collections import Counter, defaultdict

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import ReadOnly, RisingEdge

from tb import regs

KINDS = ("record", "compute")
RAM_PROBE = "u_tb_ram_probe"
GATED_CLOCK = "o_gclk"
CYCLES_PER_PERIOD = regs.CYCLES_PER_PERIOD
WRITE_SLOT = 8
TAG_LAST_MASK = 1
TAG_SAMPLE_SHIFT = 1
TAG_SAMPLE_MASK = (1 << 15) - 1

# Slice accumulator to cascade node, as gmb_slice presents it
HANDOVER_PORTS = {
    "valid": "o_acc_valid",
    "stop": "i_acc_stop",
    "tag": "o_acc_tag",
    "partial": "o_acc_partial",
}


def runs_text(runs):
    if len(runs) <= 3:
        return str(runs)
    return f"{len(runs)} runs {runs[0]}, {runs[1]} .. {runs[-1]}"


def join_runs(spans):
    """Spans merged where one ends in the cycle before the next begins."""
    joined = []
    for start, end in sorted(spans):
        if joined and start <= joined[-1][1] + 1:
            joined[-1] = (joined[-1][0], max(end, joined[-1][1]))
        else:
            joined.append((start, end))
    return joined


def clip_runs(runs, first, last):
    """Runs cut to cycles first to last, an open run taken as still on at last."""
    result = []
    for start, end in runs:
        end = last if end is None else min(end, last)
        start = max(start, first)
        if start <= end:
            result.append((start, end))
    return result


def first_difference(measured, expected):
    """First cycle where two sorted run lists disagree, with the state of each."""
    edges = sorted({cycle for start, end in measured + expected for cycle in (start, end + 1)})

    def state(runs, cycle):
        return any(start <= cycle <= end for start, end in runs)

    for cycle in edges:
        if state(measured, cycle) != state(expected, cycle):
            return cycle, state(measured, cycle), state(expected, cycle)
    return None


def _value(handle):
    value = handle.value
    return int(value) if value.is_resolvable else None


class SliceProbe:
    """Gate enables, RAM probes and handover port of one slice."""

    def __init__(self, index, node):
        self.index = index
        self.path = node._path
        gates = {"record": node.u_record_gate, "compute": node.u_compute_gate}
        self.enable = {kind: gate.i_en for kind, gate in gates.items()}
        self.clock = {kind: gate._get(GATED_CLOCK) for kind, gate in gates.items()}
        self.rams = []
        self.handover = {}
        self._search(node)
        self.rams.sort(key=lambda item: item[0])

    def _search(self, scope):
        """RAM probes anywhere in the slice, and the first scope that carries
        every handover port: the slice itself or its accumulator."""
        names = set(scope._keys())
        if not self.handover and set(HANDOVER_PORTS.values()) <= names:
            self.handover = {role: scope[name] for role, name in HANDOVER_PORTS.items()}
            self.handover_path = scope._path
        for key, child in scope._items():
            if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                continue
            if key == RAM_PROBE:
                self.rams.append((scope._path, child.i_en))
            else:
                self._search(child)

        # The four-state simulator leaves bound instances out of the listing
        # of a scope, so the probe is also looked up by its name.
        if RAM_PROBE not in names and isinstance(scope, HierarchyObject):
            probe = scope._get(RAM_PROBE)
            if probe is not None:
                self.rams.append((scope._path, probe.i_en))


class PowerMonitor:
    """Samples every slice's gate enables in every cycle after the clock edge.

    A cycle is numbered as the testbench timeline counts it, so that stream
    cycle ``tau`` is cycle ``origin + tau``. Enabled cycles are kept as runs
    per slice and clock. The monitor flags, as they happen, a bank access by a
    slice whose clock for that access is off (slot 8 is the write slot of the
    recording clock, slots 0 to 7 are read slots of the compute clock), a
    change of the slice's handover outputs over an edge at which its compute
    clock was off, a handover valid while the compute clock is off, and, from
    the second cycle of a reset, a gate enable that is not low or a gated
    clock that did not pulse. The gated clock is sampled just after the core
    clock's rising edge, where it is high only if that edge passed the gate.
    """

    def __init__(self, tb, probes):
        self.tb = tb
        self.probes = probes
        self.slices = len(probes)
        self.runs = {kind: [[] for _ in probes] for kind in KINDS}
        self.open = {kind: [None] * self.slices for kind in KINDS}
        self.ram_events = [[] for _ in probes]
        self.handovers = [[] for _ in probes]
        self.violations = defaultdict(list)
        self._previous_compute = [None] * self.slices
        self._previous_outputs = [None] * self.slices
        self._reset_cycles = 0
        self._task = cocotb.start_soon(self._run())

    @classmethod
    def attach(cls, tb):
        """Probe every slice of gmb_top, or fail the run when a path is missing."""
        probes = []
        try:
            top = tb.dut.u_dut.u_top
            for index in range(tb.channels // 8):
                probes.append(SliceProbe(index, top.g_slice[index].u_slice))
        except (AttributeError, IndexError, KeyError) as error:
            tb.check(False, f"slice clock gates not found ({error})")
            return None
        for probe in probes:
            if len(probe.handover) != len(HANDOVER_PORTS):
                missing = sorted(set(HANDOVER_PORTS) - set(probe.handover))
                tb.check(False, f"{probe.path}: handover port {missing} not found")
            if not probe.rams:
                tb.check(False, f"{probe.path}: no RAM probe found")
            for kind, clock in probe.clock.items():
                if clock is None:
                    tb.check(False, f"{probe.path}: {kind} gate has no {GATED_CLOCK}")
        tb.dut._log.info("power monitor: %d slices, %d RAMs in slice 0 (%s), handover at %s", len(probes),
                         len(probes[0].rams), ", ".join(path for path, _ in probes[0].rams),
                         getattr(probes[0], "handover_path", None))
        return cls(tb, probes)

    def stop(self):
        self._task.cancel()

    # ========================================================================
    # Sampling
    # ========================================================================

    async def _run(self):
        clock = RisingEdge(self.tb.dut.clk)
        settle = ReadOnly()
        while True:
            await clock
            await settle
            self._sample(self.tb.timeline.cycle)

    def _violation(self, kind, message):
        self.violations[kind].append(message)

    def _slot(self, cycle):
        origin = self.tb.timeline.origin
        if origin is None:
            return None
        return (cycle - origin - regs.TICK_LEAD) % regs.CYCLES_PER_PERIOD

    def _sample(self, cycle):
        if _value(self.tb.dut.rst_n) != 1:
            self._in_reset(cycle)
            return
        self._reset_cycles = 0
        slot = self._slot(cycle)
        for probe in self.probes:
            k = probe.index
            enables = {}
            for kind in KINDS:
                value = _value(probe.enable[kind])
                if value is None:
                    self._violation("unknown enable", f"slice {k} {kind} enable unknown in cycle {cycle}")
                    value = 1
                enables[kind] = value
                self._track(kind, k, value, cycle)

            # Bank accesses
            for path, enable in probe.rams:
                if _value(enable) != 1:
                    continue
                access = None if slot is None else ("write" if slot == WRITE_SLOT else "read")
                self.ram_events[k].append((cycle, access))
                owner = {"write": "record", "read": "compute"}.get(access)
                if owner is None:
                    if not enables["record"] and not enables["compute"]:
                        self._violation("gated RAM access", f"slice {k} {path} enabled with both clocks off "
                                                            f"in cycle {cycle}")
                elif not enables[owner]:
                    self._violation("gated RAM access", f"slice {k} {path} {access} in slot {slot} with the "
                                                        f"{owner} clock off in cycle {cycle}")

            # Handover port
            if len(probe.handover) == len(HANDOVER_PORTS):
                self._sample_handover(probe, enables["compute"], cycle)

    def _sample_handover(self, probe, compute, cycle):
        k = probe.index
        handles = probe.handover
        valid = _value(handles["valid"])
        previous = self._previous_compute[k]
        if compute == 0 or previous == 0:
            outputs = tuple(_value(handles[role]) for role in ("valid", "tag", "partial"))
            if previous == 0 and self._previous_outputs[k] is not None and outputs != self._previous_outputs[k]:
                self._violation("gated output toggle",
                                f"slice {k} handover outputs changed in cycle {cycle} over an edge with "
                                f"the compute clock off")
            self._previous_outputs[k] = outputs
        else:
            self._previous_outputs[k] = None
        if compute == 0 and valid != 0:
            self._violation("valid while gated", f"slice {k} handover valid {valid} with the compute clock "
                                                 f"off in cycle {cycle}")
        if compute == 1 and valid == 1 and _value(handles["stop"]) == 0:
            tag = _value(handles["tag"])
            if tag is not None and tag & TAG_LAST_MASK:
                self.handovers[k].append((cycle, tag >> TAG_SAMPLE_SHIFT & TAG_SAMPLE_MASK))
        self._previous_compute[k] = compute

    def _track(self, kind, k, value, cycle):
        start = self.open[kind][k]
        if value and start is None:
            self.open[kind][k] = cycle
        elif not value and start is not None:
            self.runs[kind][k].append((start, cycle - 1))
            self.open[kind][k] = None

    def _in_reset(self, cycle):
        # Runs end where reset starts, and reset cycles are not counted
        for kind in KINDS:
            for k in range(self.slices):
                if self.open[kind][k] is not None:
                    self.runs[kind][k].append((self.open[kind][k], cycle - 1))
                    self.open[kind][k] = None
        self._previous_compute = [None] * self.slices
        self._previous_outputs = [None] * self.slices
        self._reset_cycles += 1
        if self._reset_cycles < 2:
            return
        forced = True
        for probe in self.probes:
            for kind in KINDS:
                if _value(probe.enable[kind]) != 0:
                    self._violation("enable high in reset", f"slice {probe.index} {kind} enable not low in "
                                                            f"reset, cycle {cycle}")
                clock = probe.clock[kind]
                if clock is not None and _value(clock) != 1:
                    forced = False
                    self._violation("gated clock stopped in reset", f"slice {probe.index} {kind} clock "
                                                                    f"edge missing in reset, cycle {cycle}")
        if forced:
            self.tb.cover["C18 gated clocks running in reset"] += 1

    # ========================================================================
    # Queries
    # ========================================================================

    def all_runs(self, kind, k):
        runs = list(self.runs[kind][k])
        if self.open[kind][k] is not None:
            runs.append((self.open[kind][k], None))
        return runs

    def runs_from(self, kind, k, first, last):
        """Runs that start in cycles first to last, an open run ending in None."""
        return [run for run in self.all_runs(kind, k) if first <= run[0] <= last]

    def enabled_cycles(self, kind, k, first, last):
        total = 0
        for start, end in self.all_runs(kind, k):
            end = self.tb.timeline.cycle if end is None else end
            low, high = max(start, first), min(end, last)
            if high >= low:
                total += high - low + 1
        return total

    def ram_accesses(self, k, first, last):
        """Reads and writes of slice k's RAMs in cycles first to last."""
        counts = Counter(access for cycle, access in self.ram_events[k] if first <= cycle <= last)
        return counts["read"], counts["write"], counts[None]

    def fractions(self, first, last):
        """Share of slice-cycles with each clock on, over cycles first to last."""
        span = self.slices * (last - first + 1)
        return {kind: sum(self.enabled_cycles(kind, k, first, last) for k in range(self.slices)) / span
                for kind in KINDS}

    # ========================================================================
    # Checks
    # ========================================================================

    def check_window(self, window, power, accept, tick0, next_accept, deadline):
        """Compute-clock runs and bank accesses of one window against the model's schedule.

        accept is the cycle of the accepted trigger, tick0 that of the tick of
        period 0, next_accept the cycle of the next accepted trigger (or the end
        of the run), deadline a cycle by which the window's compute clocks must
        have stopped. Runs are given to the window in which they start.
        """
        tb = self.tb
        last = next_accept - 1
        where = f"tx {window.tx_index}"
        for k, expected in enumerate(power.slices):
            compute = self.runs_from("compute", k, accept, last)
            if not expected.awake:
                tb.check(not compute,
                         f"{where} slice {k}: compute clock runs {runs_text(compute)}, model never wakes")
            elif tb.check(len(compute) == 1,
                          f"{where} slice {k}: compute clock runs {runs_text(compute)}, model one run "
                          f"from cycle {tick0 + expected.compute_first}"):
                start, end = compute[0]
                tb.check(start == tick0 + expected.compute_first,
                         f"{where} slice {k}: compute clock from cycle {start}, model "
                         f"{tick0 + expected.compute_first} (wake sample {expected.wake})")
                if tb.check(end is not None and end <= deadline,
                            f"{where} slice {k}: compute clock still on at cycle {deadline}"):
                    tb.check(end >= tick0 + expected.compute_last_min,
                             f"{where} slice {k}: compute clock stops in cycle {end}, before the last "
                             f"channel sample in cycle {tick0 + expected.compute_last_min}")
                    handover = [cycle for cycle, sample in self.handovers[k]
                                if start <= cycle <= end and sample == power.length - 1]
                    tb.check(handover and handover[-1] == end,
                             f"{where} slice {k}: compute clock stops in cycle {end}, handover of sample "
                             f"{power.length - 1} in {handover[-3:]}")

            reads, writes, unknown = self.ram_accesses(k, accept, last)
            tb.check((reads, writes, unknown) == (expected.reads, expected.writes, 0),
                     f"{where} slice {k}: {reads} bank reads and {writes} writes ({unknown} outside a "
                     f"period), model {expected.reads} and {expected.writes}")

    def check_recording(self, spans, first, last):
        """Recording-clock runs of every slice that start in cycles first to last
        against that slice's spans in ``spans[k]``, which join where one ends
        as the next begins."""
        for k in range(self.slices):
            joined = join_runs(spans[k])
            runs = self.runs_from("record", k, first, last)
            self.tb.check(runs == joined, f"slice {k}: recording clock runs {runs_text(runs)}, "
                                          f"model {runs_text(joined)}")

    def compare_enable(self, kind, k, spans, first, last, where=""):
        """The enable of one gate in every cycle from first to last against the
        model's spans. Reports the first cycle that differs and both run lists."""
        expected = clip_runs(join_runs(spans), first, last)
        measured = clip_runs(self.all_runs(kind, k), first, last)
        difference = first_difference(measured, expected)
        if difference is None:
            return True
        cycle, design, wanted = difference
        state = {True: "on", False: "off"}
        return self.tb.check(False, f"{where}slice {k}: {kind} clock {state[design]} in cycle {cycle}, model "
                                    f"{state[wanted]}; design runs {runs_text(measured)}, model "
                                    f"{runs_text(expected)}")

    def write_periods(self, k, tick0, first, last):
        """Periods, counted from the tick at tick0, of slice k's bank writes in
        cycles first to last, and the writes that fell outside slot 8."""
        periods = []
        stray = []
        for cycle, access in self.ram_events[k]:
            if not first <= cycle <= last or access != "write":
                continue
            period, slot = divmod(cycle - tick0, CYCLES_PER_PERIOD)
            if slot == WRITE_SLOT:
                periods.append(period)
            else:
                stray.append(cycle)
        return periods, stray

    def check_write_periods(self, k, expected, tick0, first, last, where=""):
        """Bank writes of slice k, period by period, against the model's."""
        periods, stray = self.write_periods(k, tick0, first, last)
        self.tb.check(not stray, f"{where}slice {k}: bank writes outside slot 8 in cycles {stray[:4]}")
        if periods == list(expected):
            return True
        extra = sorted(set(periods) - set(expected))
        missing = sorted(set(expected) - set(periods))
        return self.tb.check(False, f"{where}slice {k}: {len(periods)} bank writes, model {len(expected)}; "
                                    f"writes in periods {extra[:3]}{'..' if len(extra) > 3 else ''} "
                                    f"({len(extra)}) that the model leaves out, none in {missing[:3]}"
                                    f"{'..' if len(missing) > 3 else ''} ({len(missing)})")

    async def check_fault_status(self, run, windows=None):
        """CNT_WIN_FAULT, STICKY_ERR[0] and the WINDOW_FAULT and MISSING_SAMPLE
        status of every line record against the model."""
        tb = self.tb
        windows = run.windows if windows is None else windows
        faults = await tb.read(regs.CNT_WIN_FAULT)
        tb.check(faults == run.block.counters["win_fault"],
                 f"CNT_WIN_FAULT {faults}, model {run.block.counters['win_fault']}")
        sticky = await tb.read(regs.STICKY_ERR)
        want = regs.STICKY_WINDOW_FAULT if run.block.counters["win_fault"] else 0
        tb.check(sticky & regs.STICKY_WINDOW_FAULT == want, f"STICKY_ERR 0x{sticky:x}, model window fault {want}")
        for window in windows:
            for expected in window.records:
                got = run.ring.read_slot(expected.slot)
                for flag, name in ((regs.ST_WINDOW_FAULT, "WINDOW_FAULT"), (regs.ST_MISSING_SAMPLE, "MISSING_SAMPLE")):
                    tb.check(got.status & flag == expected.status & flag,
                             f"tx {expected.tx_index} line {expected.line}: {name} "
                             f"{int(bool(got.status & flag))}, model {int(bool(expected.status & flag))}")

    def finish(self):
        """Report every invariant broken during the run, first instance of each."""
        for kind, messages in sorted(self.violations.items()):
            self.tb.check(False, f"{len(messages)} x {kind}, first: {messages[0]}")
        self.violations.clear()
