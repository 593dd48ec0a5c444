# ============================================================================
# test_top_record_fields.py  Record fields validated at full width
# ============================================================================

import struct

import cocotb

import model
from tb import regs, top_build
from tb.env import Testbench
from tb.scenario import FRAME_TABLE_BASE, TopRun
from test_top import finish_run, lanes_for, make_bank, sector_records

BUILD = "gmb_bf64"
TX_PER_FRAME = 8
WINDOW = 512


async def high_index_bit(dut, raw_index, large=False):
    """Transmit 0 with a frame start, then the trigger of transmit 1, whose record
    holds ``raw_index`` in bytes 0 and 1. Rule V1 takes the whole field, so the
    record is rejected: window 1 writes no line, CNT_REC_REJECT is 1 and
    RECORD_ERROR is raised. Window 0 is bit-exact."""
    channels = 128 if large else 64
    bank = make_bank(channels, WINDOW, tx_per_frame=TX_PER_FRAME, pitch=128)
    records = sector_records(TX_PER_FRAME)
    tb = Testbench(dut, large=large, seed=31)
    await tb.start()
    run = TopRun(tb)
    await run.configure(bank, records)
    address = FRAME_TABLE_BASE + regs.RECORD_BYTES
    tb.memory.load(address, struct.pack("<H", raw_index))
    await run.enable()

    # The model decodes the bytes that the design reads
    raw = tb.memory.peek(address, regs.RECORD_BYTES)
    decoded = model.Record.from_bytes(raw)
    failed = model.validate(decoded, bank, 1)
    assert failed == ["V1"], f"model rules failed {failed}, wanted V1"

    for t in range(2):
        cycle = None if t == 0 else run.trigger_cycle(tb.timeline.stream_cycle() + 64)
        record = records[t] if t == 0 else raw
        window = run.transmit(t, t == 0, record, lanes_for(run, bank, records[t], 500 + t), cycle=cycle)
        tb.timeline.set_watchdog(run.wait_budget(window) + 4000, f"transmit {t}")
        await run.wait_recorded(window)
        await run.wait_published(run.wait_budget(window))
        await tb.cycles(1000)

    rejected = run.windows[1]
    tb.check(rejected.skip == "reject" and rejected.failed_rules == ["V1"] and not rejected.records,
             f"model: window 1 skip {rejected.skip}, rules {rejected.failed_rules}")
    producer = await tb.read(regs.RING_PRODUCER) & 0xFFFF
    rejects = await tb.read(regs.CNT_REC_REJECT)
    dut._log.info("tx_index bytes 0x%04x: RING_PRODUCER %d (model %d), CNT_REC_REJECT %d (model %d)",
                  raw_index, producer, run.expected_producer, rejects, run.block.counters["rec_reject"])
    tb.check(producer == run.expected_producer == 4, f"RING_PRODUCER {producer}, model {run.expected_producer}")
    await finish_run(tb, run, irq_expected=regs.IRQ_RECORD_DONE | regs.IRQ_RECORD_ERROR)
    tb.finish()


@cocotb.test()
async def tx_index_other_transmit(dut):
    """Bytes 0 and 1 of record 1 hold 0x0002, rejected by rule V1."""
    await high_index_bit(dut, 0x0002)


@cocotb.test()
async def tx_index_bit_12(dut):
    """Bytes 0 and 1 of record 1 hold 0x1001, rejected by rule V1."""
    await high_index_bit(dut, 0x1001)


@cocotb.test()
async def tx_index_bit_15(dut):
    """Bytes 0 and 1 of record 1 hold 0x8001, rejected by rule V1."""
    await high_index_bit(dut, 0x8001)


@cocotb.test()
async def tx_index_bit_12_large(dut):
    """tx_index_bit_12 on 128 channels."""
    await high_index_bit(dut, 0x1001, large=True)


# ============================================================================
# Runner
# ============================================================================

PLAN = {
    "test_tx_index_width": ["tx_index_other_transmit", "tx_index_bit_12", "tx_index_bit_15"],
    "test_tx_index_width_large": ["tx_index_bit_12_large"],
}

top_build.add_plan_tests(globals(), PLAN, BUILD, builds={"test_tx_index_width_large": "gmb_bf128"})
