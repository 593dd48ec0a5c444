# ============================================================================
# clock_monitor.py  Edge counts of the multi-line gated clocks
# ============================================================================

import re
from collections import Counter

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import RisingEdge

GATED_CLOCK = "o_gclk"

# Gates of the slices, by instance name and the indices that must exist
SLICE_GATES = {
    "group": ("u_group_gate", (1, 2, 3)),
    "engine": ("u_engine_gate", (2, 3)),
}

# Released gate of every slice, whose edges show that the count works
REFERENCE_GATE = "u_compute_gate"

# Lane 1 of the back end, by the net that clocks it
LANE_NETS = {
    "iq lane 1": ("u_iq_demod_lane1", "lane_clk"),
    "iq lane 1 mixer": ("u_iq_demod_lane1", "iq_clk"),
    "dma lane 1": (None, "lane1_clk"),
    "corrector wide": (None, "wide_clk"),
}


def _scopes(scope, depth, skip=()):
    """Every scope below ``scope`` down to ``depth`` levels, but those named in ``skip``."""
    if depth == 0:
        return
    for key, child in scope._items():
        if isinstance(child, (HierarchyObject, HierarchyArrayObject)) and key not in skip:
            yield child
            yield from _scopes(child, depth - 1)


def _index(path, name):
    """Index of a gate instance, written name[i] or [i].name in the path."""
    match = re.search(rf"{name}\[(\d+)\]$", path) or re.search(rf"\[(\d+)\]\.{name}$", path)
    return int(match.group(1)) if match else None


class GatedClockMonitor:
    """Counts the rising edges of each gated clock from the moment it is attached.

    An edge while reset is asserted is not counted, because every gate is
    open in reset.
    """

    def __init__(self, tb, nets, references=None):
        self.tb = tb
        self.nets = nets
        self.references = references or {}
        self.counts = Counter()
        every = {**nets, **self.references}
        self._tasks = [cocotb.start_soon(self._count(name, handle)) for name, handle in every.items()]

    @classmethod
    def attach(cls, tb, depth=6):
        """Find the gated clocks of the line groups, root engines and lane 1.

        A net that is not found fails the test, because its edges cannot be
        counted.
        """
        nets = {}
        references = {}
        try:
            top = tb.dut.u_dut.u_top
        except AttributeError as error:
            tb.check(False, f"top not found ({error})")
            return cls(tb, nets)

        for index in range(tb.channels // 8):
            node = top.g_slice[index].u_slice
            found = {kind: {} for kind in SLICE_GATES}
            try:
                references[f"slice {index} compute"] = node._get(REFERENCE_GATE)._get(GATED_CLOCK)
            except AttributeError:
                tb.check(False, f"slice {index}: {REFERENCE_GATE} with {GATED_CLOCK} not found")
            for scope in _scopes(node, depth):
                for kind, (name, _) in SLICE_GATES.items():
                    position = _index(scope._path, name)
                    if position is not None and GATED_CLOCK in scope._keys():
                        found[kind][position] = scope._get(GATED_CLOCK)
            for kind, (name, wanted) in SLICE_GATES.items():
                for position in wanted:
                    handle = found[kind].get(position)
                    if tb.check(handle is not None, f"slice {index}: {name}[{position}] with {GATED_CLOCK} not found"):
                        nets[f"slice {index} {kind} {position}"] = handle

        others = list(_scopes(top, 3, skip=("g_slice",)))
        for label, (instance, net) in LANE_NETS.items():
            handle = None
            for scope in others:
                if instance is not None and scope._path.split(".")[-1] != instance:
                    continue
                if net in scope._keys():
                    handle = scope._get(net)
                    break
            if tb.check(handle is not None, f"{label}: net {net} not found"):
                nets[label] = handle
        return cls(tb, nets, references)

    async def _count(self, name, handle):
        reset = self.tb.dut.rst_n
        while True:
            await RisingEdge(handle)
            if reset.value.is_resolvable and int(reset.value) == 1:
                self.counts[name] += 1

    def snapshot(self):
        return {name: self.counts[name] for name in [*self.nets, *self.references]}

    def since(self, snapshot, references=False):
        """Edges of every net since ``snapshot``, or of the reference gates."""
        names = self.references if references else self.nets
        return {name: self.counts[name] - snapshot.get(name, 0) for name in names}

    def stop(self):
        for task in self._tasks:
            task.cancel()
