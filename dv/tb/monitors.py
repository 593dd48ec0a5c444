# ============================================================================
# monitors.py  Probes of internal interfaces of the slices
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import model

LINES = 4
TAG_SAMPLE_SHIFT = 1
TAG_SAMPLE_MASK = (1 << 15) - 1
SHAPES = 4
PHASES = 64


class DelayMonitor:
    """Delays that each slice's delay generator hands to its read scheduler.

    The monitor samples the delay interface of every slice (valid, stop,
    tag, channel, integer delay and phase per line, weight) on every clock
    edge, keeps each transfer, and checks the applied delays of issued
    channel-lines against the exact geometry and against the model.
    """

    SIGNALS = ("dly_valid", "dly_stop", "dly_tag", "dly_channel", "dly_int", "dly_phase", "dly_weight")

    def __init__(self, tb, slices, lines=LINES):
        self.tb = tb
        self.slices = slices
        self.lines = lines
        self.transfers = []
        self.phases = set()
        self.shapes = set()
        self._task = cocotb.start_soon(self._run())

    @classmethod
    def attach(cls, tb, lines=LINES):
        """Probe gmb_top's slices for ``lines`` lines, or return None when the path does not exist."""
        try:
            top = tb.dut.u_dut.u_top
            handles = []
            for index in range(tb.channels // 8):
                node = top.g_slice[index].u_slice
                handles.append({name: getattr(node, name) for name in cls.SIGNALS})
                if len(handles[-1]["dly_int"]) < lines:
                    raise IndexError(f"{len(handles[-1]['dly_int'])} delay lines, {lines} wanted")
        except (AttributeError, IndexError, KeyError) as error:
            tb.dut._log.warning("delay interface not found (%s)", error)
            return None
        return cls(tb, handles, lines)

    def stop(self):
        self._task.cancel()

    async def _run(self):
        edge = RisingEdge(self.tb.dut.clk)
        while True:
            await edge
            for index, handles in enumerate(self.slices):
                if not handles["dly_valid"].value.is_resolvable:
                    continue
                if int(handles["dly_valid"].value) != 1 or int(handles["dly_stop"].value) != 0:
                    continue
                tag = int(handles["dly_tag"].value)
                channel = int(handles["dly_channel"].value)
                weight = int(handles["dly_weight"].value)
                delays = tuple(int(handles["dly_int"][line].value) * 64 + int(handles["dly_phase"][line].value)
                               for line in range(self.lines))
                self.transfers.append((8 * index + channel, tag >> TAG_SAMPLE_SHIFT & TAG_SAMPLE_MASK,
                                       weight, delays))

    def check(self, window):
        """Worst |applied - exact| in samples over issued channel-lines, their count,
        and the count of issued delays that differ from the model."""
        bank = window.bank
        exact = model.exact_delays(window.record, bank)
        expected = window.result.delays
        worst = 0.0
        count = 0
        mismatches = 0
        for channel, sample, weight, delays in self.transfers:
            if weight == 0 or sample >= bank.window:
                continue
            applied = np.array(delays)
            error = np.abs(applied / 64.0 - exact[channel, :, sample])
            worst = max(worst, float(error.max()))
            count += self.lines
            mismatches += int(np.count_nonzero(applied != expected[channel, :, sample]))
        return worst, count, mismatches

    def cover_points(self, cover, window):
        """Count C4 and C5 from the delays of one window.

        The window base of an issued channel sample is floor((i_min - 1 + c) / 8).
        A channel's first issued sample fills its window, and a later base one
        word higher advances it. Shapes and phases accumulate over the run, and
        the C5 events count once every shape or phase has been issued.
        """
        bases = {}
        issued = False
        for channel, sample, weight, delays in self.transfers:
            if sample >= window.bank.window:
                continue
            if weight == 0:
                cover["C4 zero-weight channel sample"] += 1
                continue
            issued = True
            base = ((min(delays) >> 6) - 1 + channel % 8) >> 3
            previous = bases.get(channel)
            if previous is None:
                cover["C4 window fill"] += 1
            elif base > previous:
                cover["C4 window advance"] += 1
            bases[channel] = base
            self.phases.update(delay & 63 for delay in delays)
        if issued:
            self.shapes.add(window.record.shape)
        if len(self.shapes) == SHAPES and "C5 every window shape issued" not in cover:
            cover["C5 every window shape issued"] += 1
        if len(self.phases) == PHASES and "C5 every filter phase issued" not in cover:
            cover["C5 every filter phase issued"] += 1
