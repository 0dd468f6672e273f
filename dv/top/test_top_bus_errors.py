"""SLVERR on data and record writes."""

import cocotb
from cocotb.triggers import RisingEdge

from model.profiles import ProfileFields

from tb import DMA_ERR_SEQ, IRQ_STATUS, PROD_IDX, STATUS, STATUS_DMA_HALTED, start_bench, standard_setup
from traffic import random_frame

FIELDS = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4)


@cocotb.test()
async def test_data_write_slverr(dut):
    bench = await start_bench(dut, stall=0.05)
    await standard_setup(bench, {3: FIELDS})
    for seq in (2, 5, 13):
        bench.inject_slverr("data", seq)
        bench.fixups[seq] = bench.model.mark_bus_error
    for frame in range(4):
        bench.send_beats(random_frame(bench, 3, FIELDS, tag=frame))
    await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_record_write_slverr(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {3: FIELDS})
    bench.inject_slverr("record", 3)
    for frame in range(3):
        bench.send_beats(random_frame(bench, 3, FIELDS, tag=frame))
    await bench.wait_for(lambda: len(bench.record_bursts) >= 4 and bench.record_bursts[3].b_cycle >= 0,
                         "the failing record")
    for _ in range(2000):
        await RisingEdge(dut.clk)
    bench.check(len(bench.record_bursts) == 4, f"{len(bench.record_bursts)} records written, output did not halt")
    produced = await bench.read(PROD_IDX)
    bench.check(produced == 3, f"PROD_IDX {produced}, expected 3")
    error_seq = await bench.read(DMA_ERR_SEQ)
    bench.check(error_seq == 3, f"DMA_ERR_SEQ {error_seq}, expected 3")
    status = await bench.read(STATUS)
    bench.check(status & STATUS_DMA_HALTED, f"STATUS {status:#x} without DMA_HALTED")
    irq = await bench.read(IRQ_STATUS)
    bench.check(irq == bench.model.irq_status, f"IRQ_STATUS {irq:#x}, expected {bench.model.irq_status:#x}")
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} checks failed, first: {bench.errors[0]}")
