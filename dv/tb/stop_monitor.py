# ============================================================================
# stop_monitor.py  Longest stop runs on the cascade interfaces
# ============================================================================

import cocotb
from cocotb.handle import ArrayObject
from cocotb.triggers import Edge, RisingEdge


def read_bits(handle, count):
    """Bits 0 to count - 1 of a packed vector or an unpacked array, None when unknown."""
    if isinstance(handle, ArrayObject):
        bits = []
        for index in range(count):
            value = handle[index].value
            bits.append(int(value) if value.is_resolvable else None)
        return bits
    value = handle.value
    if not value.is_resolvable:
        return [None] * count
    word = int(value)
    return [word >> index & 1 for index in range(count)]


def signal_width(handle):
    if isinstance(handle, ArrayObject):
        return len(handle)
    return len(handle.value)


class StopRuns:
    """Longest run of held transfers per index of one valid/stop interface.

    A cycle counts when stop and valid are both high at the clock edge, so
    a stop over an empty stage is not counted. Every stopped cycle is also
    counted raw, valid or not.
    """

    KEPT_RUNS = 4

    def __init__(self, name, count):
        self.name = name
        self.count = count
        self.longest = [0] * count
        self.current = [0] * count
        self.held = [0] * count
        self.raw = [0] * count
        self.first = [None] * count
        self.kept = [[] for _ in range(count)]

    def sample(self, cycle, first, stops, valids):
        for offset, (stop, valid) in enumerate(zip(stops, valids)):
            index = first + offset
            if stop:
                self.raw[index] += 1
            if stop and valid:
                if self.current[index] == 0 and len(self.kept[index]) < self.KEPT_RUNS:
                    self.kept[index].append([cycle, 0])
                self.current[index] += 1
                self.held[index] += 1
                if self.first[index] is None:
                    self.first[index] = cycle
                if self.kept[index] and self.kept[index][-1][0] == cycle - self.current[index] + 1:
                    self.kept[index][-1][1] = self.current[index]
                self.longest[index] = max(self.longest[index], self.current[index])
            else:
                self.current[index] = 0


class StopMonitor:
    """Stop runs of the cascade chain, the slice handovers, the line engine
    inputs and the delay interfaces.

    Each probe wakes only when its stop signal changes, and then samples its
    stop and valid at every clock edge until the stop is low again, so a run
    without any stop costs no per-cycle work.
    """

    def __init__(self, tb, interfaces):
        self.tb = tb
        self.runs = {}
        self._tasks = []
        for name, probes in interfaces.items():
            count = sum(width for _, _, width in probes)
            self.runs[name] = StopRuns(name, count)
            first = 0
            for stop, valid, width in self._split(probes):
                self._tasks.append(cocotb.start_soon(self._watch(self.runs[name], first, stop, valid, width)))
                first += width

    @staticmethod
    def _split(probes):
        """One probe per element of an unpacked array, whose elements each have an edge."""
        for stop, valid, width in probes:
            if isinstance(stop, ArrayObject):
                for index in range(width):
                    yield stop[index], valid[index], 1
            else:
                yield stop, valid, width

    @classmethod
    def attach(cls, tb):
        """Probe gmb_top. A missing path fails the run, since nothing would be measured."""
        slices = tb.channels // 8
        try:
            top = tb.dut.u_dut.u_top
            parts = [top.g_slice[k].u_slice for k in range(slices)]
            interfaces = {
                "chain": [(top.chain_stop, top.chain_valid, signal_width(top.chain_stop))],
                "handover": [(top.handover_stop, top.handover_valid, slices)],
                "engine": [(part.eng_stop, part.eng_valid, 1) for part in parts],
                "delay": [(part.dly_stop, part.dly_valid, 1) for part in parts],
            }
        except (AttributeError, IndexError, KeyError) as error:
            tb.check(False, f"cascade stop signals not found ({error}), stop not measured")
            return None
        tb.dut._log.info("stop monitor: %d chain stop bits, %d slices", interfaces["chain"][0][2], slices)
        return cls(tb, interfaces)

    def stop(self):
        for task in self._tasks:
            task.cancel()

    async def _watch(self, runs, first, stop, valid, width):
        clock = RisingEdge(self.tb.dut.clk)
        change = Edge(stop)
        while True:
            # A stop rises with the edge that starts its first stopped cycle
            while True:
                stops = read_bits(stop, width)
                runs.sample(self.tb.timeline.cycle, first, stops, read_bits(valid, width))
                if not any(stops):
                    break
                await clock
            await change

    def report(self, label, limits):
        """Log the longest held run per index and check it against its bound.

        limits[name] is one bound for every index, a list, or None for an
        interface that is measured only.
        """
        log = self.tb.dut._log
        for name, runs in self.runs.items():
            held = [cycle for cycle in runs.first if cycle is not None]
            log.info("%s: longest %s stop per index %s, held cycles %s, stop cycles %s, first held in cycle %s",
                     label, name, runs.longest, runs.held, runs.raw, min(held) if held else None)
            bound = limits.get(name)
            if bound is None:
                continue
            for index, longest in enumerate(runs.longest):
                limit = bound[index] if isinstance(bound, (list, tuple)) else bound
                self.tb.check(longest <= limit,
                              f"{label}: {name} stop {index} held {longest} cycles, bound {limit}")
