# ============================================================================
# scenario.py  Configuration, transmits and ring checks against the model
# ============================================================================

import numpy as np

import model
from tb import regs
from tb.ring import Ring

FRAME_TABLE_BASE = 0x0040_0000
RING_BASE = 0x0100_0000
DEFAULT_BUDGET = 40000


def sector_scatterers(sine, window, count=3, seed=1):
    """Point scatterers around one direction, spread over the window depth."""
    rng = np.random.default_rng(seed)
    result = []
    for index in range(count):
        depth = window * (0.25 + 0.6 * (index + rng.random() * 0.5) / count)
        result.append(model.Scatterer(range=depth, sine=sine / 32768 + rng.uniform(-0.03, 0.03),
                                      amplitude=1.0 + rng.random()))
    return result


def with_iq(bank, decimation, phase_inc, coefficients, enable=True):
    """Copy of a bank with IQ demodulation set: code c of D = 2^c, P and up to 64 taps."""
    result = bank.copy()
    taps = np.zeros(regs.IQ_TAPS, dtype=np.int64)
    taps[:len(coefficients)] = coefficients
    result.iq_enable = enable
    result.decimation = decimation
    result.phase_inc = phase_inc
    result.iq_coeff = taps
    return result


def record_bytes(bank):
    """Header and data of one line record of the bank, in bytes.

    RF records keep the 24-bit size whatever the format, as the RF tests
    always sized their slots.
    """
    if bank.iq_enable:
        outputs = bank.window >> (bank.decimation & regs.IQ_DECIMATION_MASK)
        return regs.HEADER_BYTES + (4 if bank.format16 else 6) * outputs
    return regs.HEADER_BYTES + 3 * bank.window


def slot_shift_for(bank):
    return max(regs.SLOT_SHIFT_MIN, (record_bytes(bank) - 1).bit_length())


class TopRun:
    """One run of the top against the block model.

    The run keeps the model of both register banks, so that only changed
    shadow registers are written, and the model of the ring that the
    block fills.
    """

    def __init__(self, tb):
        self.tb = tb
        self.build = model.BF128 if tb.large else model.BF64
        self.shadow = model.reset_bank(self.build)
        self.active = model.reset_bank(self.build)
        self.block = model.BlockModel(self.build, bank=self.active)
        self.ring = None
        self.windows = []
        self.frame_start_held = False
        self.commit_pending = False
        self.consumer = 0
        self.iq_used = False

    # ========================================================================
    # Configuration
    # ========================================================================

    async def write_shadow(self, bank):
        """Write the shadow-bank registers that differ from what it holds."""
        old = dict(model.bank_register_writes(self.shadow))
        for address, value in model.bank_register_writes(bank):
            if old.get(address) != value:
                await self.tb.write(address, value)
        self.shadow = bank.copy()
        self.iq_used |= bool(bank.iq_enable)

    async def commit(self):
        await self.tb.write(regs.COMMIT, 1)
        self.block.commit(self.shadow)
        self.commit_pending = True

    async def setup_ring(self, slots, slot_shift, base=RING_BASE):
        geometry = model.Ring(base=base, slots=slots, slot_shift=slot_shift)
        for address, value in geometry.register_writes():
            await self.tb.write(address, value)
        self.block.ring = geometry
        self.ring = Ring(self.tb.memory, base, slots, slot_shift)
        self.ring.clear()
        self.consumer = 0

    def load_frame_table(self, records, base=FRAME_TABLE_BASE):
        self.tb.memory.load(base, model.frame_table_bytes(records))

    async def setup_interrupts(self, enable=regs.IRQ_ALL, count=1, holdoff=0):
        await self.tb.write(regs.IRQ_ENABLE, enable)
        await self.tb.write(regs.IRQ_MOD_COUNT, count)
        await self.tb.write(regs.IRQ_MOD_HOLDOFF, holdoff)

    async def configure(self, bank, records, ring_slots=32, slot_shift=None):
        """Shadow bank, commit, frame table, ring and interrupts, before ENABLE."""
        if slot_shift is None:
            slot_shift = slot_shift_for(bank)
        self.load_frame_table(records, bank.frame_table)
        await self.write_shadow(bank)
        await self.commit()
        await self.setup_ring(ring_slots, slot_shift)
        await self.setup_interrupts()

    async def enable(self, restart_streams=True):
        """Set ENABLE with the streams idle, then start them so the tick aligns.

        Streams that already run are kept when restart_streams is False,
        which places the tick right only when every stream has phase 0.
        """
        timeline = self.tb.timeline
        if restart_streams or timeline.origin is None:
            timeline.stop_streams()
            await self.tb.cycles(12)
            await self.tb.write(regs.CTRL, regs.CTRL_ENABLE)
            await self.tb.cycles(4)
            timeline.start_streams()
        else:
            await self.tb.write(regs.CTRL, regs.CTRL_ENABLE)
        await self.tb.wait_register(regs.STATUS, lambda value: value & regs.STATUS_TICK_LOCKED,
                                    400, "STATUS.TICK_LOCKED")

    # ========================================================================
    # Stimulus
    # ========================================================================

    def window_lanes(self, bank, scatterers, margin=0, noise=2.0, seed=1, upper_bits=None, source=None):
        """AFE lanes of one window from point scatterers, (streams, W + 272 + margin, 16).

        ``source`` is the virtual source (x_v, z_v) in u of a diverging transmit.
        """
        elements = model.element_rf(scatterers, bank, count=bank.window + model.READ_LAG + margin,
                                    noise=noise, seed=seed, source=source)
        return model.afe_lanes(elements, bank, upper_bits=upper_bits)

    def trigger_cycle(self, earliest=None, margin=2):
        timeline = self.tb.timeline
        if earliest is None:
            earliest = timeline.stream_cycle() + 24
        return timeline.next_trigger_cycle(earliest, margin)

    def transmit(self, tx_index, frame_start, record, lanes, cycle=None, missing=(), extra=(),
                 fetch="ok"):
        """Schedule one accepted trigger and its window and run the model on it.

        missing and extra list (stream, sample) pairs of the window.
        """
        timeline = self.tb.timeline
        if cycle is None:
            cycle = self.trigger_cycle()
        first = timeline.first_sample_beat(cycle)
        timeline.add_window(first, lanes)
        timeline.schedule_trigger(cycle, tx_index, frame_start)
        for stream, sample in missing:
            timeline.drop_beat(stream, first + sample)
        for stream, sample in extra:
            timeline.add_extra_beat(stream, first + sample)

        applied_start = frame_start or self.frame_start_held
        self.frame_start_held = False
        if applied_start and self.commit_pending:
            self.shadow, self.active = self.active, self.shadow
            self.commit_pending = False

        bank = self.block.pending if (applied_start and self.block.pending is not None) else self.block.active
        recorded = bank.window + model.READ_LAG
        missing_map = None
        if missing:
            missing_map = np.zeros((self.build.streams, recorded), dtype=bool)
            for stream, sample in missing:
                if sample < recorded:
                    missing_map[stream, sample] = True
        window = self.block.transmit(tx_index, frame_start=applied_start, record=record,
                                     lanes=np.asarray(lanes)[:, :recorded], missing=missing_map,
                                     fetch=fetch)
        window.trigger_cycle = cycle
        window.first_beat = first
        window.lanes = lanes
        self.windows.append(window)

        cover = self.tb.cover
        if applied_start and not frame_start:
            cover["C11 held frame start applied"] += 1
        if window.skip == "reject":
            for rule in window.failed_rules:
                cover[f"C12 record rejected by {rule}"] += 1
        elif window.skip is not None:
            cover[f"C12 record {window.skip}"] += 1
        if window.unplaced:
            cover["C6 no free ring slot"] += 1
        return window

    def overrun_trigger(self, cycle, tx_index, frame_start):
        """A trigger while a window records: counted, ignored, its frame start held."""
        self.tb.timeline.schedule_trigger(cycle, tx_index, frame_start)
        self.block.counters["trig_overrun"] += 1
        self.tb.cover["C11 trigger overrun"] += 1
        if frame_start:
            self.frame_start_held = True

    def ignored_trigger(self, cycle, tx_index, frame_start):
        """A trigger while ENABLE is clear: not counted, no flag held, nothing modelled."""
        self.tb.timeline.schedule_trigger(cycle, tx_index, frame_start)

    def window_end_cycle(self, window):
        """Stream cycle of the tick of period W + 272, from which a trigger is accepted."""
        timeline = self.tb.timeline
        return timeline.tick_cycle(window.first_beat + window.bank.window + model.READ_LAG)

    # ========================================================================
    # Completion
    # ========================================================================

    @property
    def expected_producer(self):
        return self.block.ring.producer

    async def wait_published(self, budget=DEFAULT_BUDGET, producer=None):
        """Wait until RING_PRODUCER reaches the model's producer index."""
        target = self.expected_producer if producer is None else producer
        value = await self.tb.wait_register(
            regs.RING_PRODUCER, lambda value: value & 0xFFFF == target, budget,
            f"RING_PRODUCER {target}")
        return value is not None

    async def wait_recorded(self, window):
        """Sleep until the window has stopped recording, before which no line ends."""
        timeline = self.tb.timeline
        remaining = self.window_end_cycle(window) - timeline.stream_cycle()
        if remaining > 0:
            await self.tb.cycles(remaining)

    async def release(self, upto=None):
        """Host consumer catches up with the producer."""
        upto = self.expected_producer if upto is None else upto
        await self.tb.write(regs.RING_CONSUMER, upto)
        self.block.ring.consumer = upto
        self.consumer = upto

    def wait_budget(self, window):
        return 9 * (window.bank.window + model.READ_LAG) + 6000

    # ========================================================================
    # Checks
    # ========================================================================

    def check_records(self, windows=None, compare_data=True):
        """Every expected line record, header and samples, bit-exact."""
        tb = self.tb
        windows = self.windows if windows is None else windows
        checked = 0
        for window in windows:
            for expected in window.records:
                got = self.ring.read_slot(expected.slot)
                where = f"tx {expected.tx_index} line {expected.line} slot {expected.slot}"
                if not tb.check(self.ring.header_written(expected.slot), f"{where}: header never written"):
                    continue
                self.tb.cover["C14 16-bit format" if got.short_format else "C14 24-bit format"] += 1
                if got.status & regs.ST_DROPPED:
                    self.tb.cover["C6 line FIFO region overflow"] += 1
                header = model.header_fields(expected)
                fields = {
                    "frame": (got.frame, header["frame"]),
                    "tx_index": (got.tx_index, expected.tx_index),
                    "line": (got.line, expected.line),
                    "mode": (got.mode, header["mode"]),
                    "direction": (got.direction, header["direction"]),
                    "angle": (got.angle, expected.angle),
                    "status": (got.status, expected.status),
                    "samples": (got.samples, expected.samples),
                    "length": (got.length, expected.length),
                    "slot": (got.slot_field, expected.slot),
                    "iq": (got.iq_field, int(expected.iq) | (expected.decim & 3) << regs.HEADER_DECIM_SHIFT),
                    "contrib and lines": ((got.reserved_11, got.reserved_28), (header["contrib"], header["lines"])),
                }
                for name, (value, want) in fields.items():
                    tb.check(value == want, f"{where}: header {name} {value}, model {want}")
                if compare_data and expected.samples:
                    want = expected.sample_words()
                    data = got.data
                    if not tb.check(data.shape == want.shape,
                                    f"{where}: {data.shape[0]} samples read, model {want.shape[0]}"):
                        continue
                    wrong = np.nonzero(data != want)[0]
                    if wrong.size:
                        first = int(wrong[0])
                        if expected.iq:
                            part = "IQ"[first % 2]
                            tb.check(False, f"{where}: {wrong.size} values differ, first {part} of m={first // 2} "
                                            f"design {int(data[first])} model {int(want[first])}")
                        else:
                            tb.check(False, f"{where}: {wrong.size} samples differ, first n={first} "
                                            f"design {int(data[first])} model {int(want[first])}")
                    tb.check(got.tail_zero, f"{where}: bytes past the last sample are not zero")
                checked += 1
        return checked

    async def check_counters(self, extra=None):
        """Counters that the model predicts, read from the block."""
        tb = self.tb
        counters = self.block.counters
        expected = {
            regs.CNT_TRANSMITS: counters["transmits"],
            regs.CNT_RECORDS: counters["records"],
            regs.CNT_LINE_DROP: counters["line_drop"],
            regs.CNT_WIN_FAULT: counters["win_fault"],
            regs.CNT_REC_REJECT: counters["rec_reject"],
            regs.CNT_REC_LATE: counters["rec_late"],
            regs.CNT_REC_BUS_ERR: counters["rec_bus_err"],
            regs.CNT_TRIG_OVERRUN: counters["trig_overrun"],
        }
        for stream in range(self.build.streams):
            expected[regs.missing_address(stream)] = counters[f"missing{stream}"]
        if any(window.bank.line_mode for window in self.windows):
            expected[model.config.REG_CNT_LOST_COMP] = counters["lost_comp"]
        if extra:
            expected.update(extra)
        names = {value: name for name, value in vars(regs).items()
                 if name.startswith("CNT_") and isinstance(value, int)}
        for address, want in expected.items():
            value = await tb.read(address)
            name = names.get(address, f"0x{address:04x}")
            tb.check(value == want, f"{name} reads {value}, model {want}")
        issued = await tb.read_issued()
        tb.check(issued == counters["issued"], f"ISSUED reads {issued}, model {counters['issued']}")
        if self.iq_used:
            await self.check_iq_counters()
        return issued

    async def read_iq_ops(self):
        low = await self.tb.read(regs.IQ_OPS_LO)
        high = await self.tb.read(regs.IQ_OPS_HI)
        return high << 32 | low

    async def check_iq_counters(self):
        """IQ_OPS and CNT_IQ_SAT against the model's counts, returned as read."""
        tb = self.tb
        counters = self.block.counters
        operations = await self.read_iq_ops()
        tb.check(operations == counters["iq_ops"], f"IQ_OPS reads {operations}, model {counters['iq_ops']}")
        saturations = await tb.read(regs.CNT_IQ_SAT)
        tb.check(saturations == counters["iq_sat"], f"CNT_IQ_SAT reads {saturations}, model {counters['iq_sat']}")
        tb.dut._log.info("IQ_OPS %d, CNT_IQ_SAT %d (model %d and %d)", operations, saturations,
                         counters["iq_ops"], counters["iq_sat"])
        return operations, saturations

    def error_to_signal(self, window):
        """Error-to-signal of the block's lines against the double model, in dB."""
        bank = window.bank
        recorded = bank.window + model.READ_LAG
        x = model.corrected_samples(np.asarray(window.lanes)[:, :recorded], bank)
        reference = model.double_lines(x, window.record, bank)
        gains = np.stack([model.depth_table(table, np.arange(bank.window)) for table in bank.gains(reference.shape[0])])
        reference = reference * gains / 16384.0
        got = []
        for expected in window.records:
            got.append(self.ring.read_slot(expected.slot).data)
        lines = np.stack(got)
        return model.error_to_signal_db(lines, reference[[r.line for r in window.records]])

    def iq_error_to_signal(self, window):
        """Error-to-signal of a no-overlap window's IQ records against the double chain, in dB.

        The reference is the double-precision line demodulated with exact phase
        and the same taps. A 16-bit record is scaled back by 256 first. A record
        that is not IQ or lacks outputs gives an infinite ratio.
        """
        bank = window.bank
        recorded = bank.window + model.READ_LAG
        x = model.corrected_samples(np.asarray(window.lanes)[:, :recorded], bank)
        reference = model.double_lines(x, window.record, bank)
        gains = np.stack([model.depth_table(table, np.arange(bank.window)) for table in bank.gains(reference.shape[0])])
        reference = reference * gains / 16384.0
        error = 0.0
        energy = 0.0
        for expected in window.records:
            got = self.ring.read_slot(expected.slot)
            exact = model.double_demodulate(reference[expected.line], bank.iq_coeff, expected.decim,
                                            bank.phase_inc)
            if not got.iq or got.i.shape != exact.shape or got.q.shape != exact.shape:
                return float("inf")
            scale = 256.0 if got.short_format else 1.0
            fixed = scale * (got.i.astype(np.float64) + 1j * got.q.astype(np.float64))
            error += float(np.sum(np.abs(fixed - exact) ** 2))
            energy += float(np.sum(np.abs(exact) ** 2))
        return 10 * np.log10(error / energy) if energy else float("inf")

    def model_delay_error(self, window):
        """Largest |applied - exact| delay of the model's issued channel-lines, in samples."""
        result = window.result
        errors = model.delay_errors(result.delays, window.record, window.bank, result.weights)
        return float(np.nanmax(np.abs(errors)))
