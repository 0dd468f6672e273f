"""Flush smoke test at the top level, register side only."""

import cocotb
from cocotb.triggers import RisingEdge

from model.profiles import ProfileFields

from tb import CTRL, CTRL_IN_EN, IRQ_STATUS, PROD_IDX, STATUS, STATUS_INPUT_IDLE, start_bench, standard_setup

FIELDS = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4)
CTRL_FLUSH = 1 << 4
STATUS_FLUSH_ACTIVE = 1 << 0
IRQ_FLUSH_DONE = 1 << 6
WORDS_ABORTED = 0x0B4
FLUSH_WORDS = 0x0C8


@cocotb.test()
async def test_flush_nothing_in_flight(dut):
    """A flush with nothing in flight ends within 64 cycles, sets FLUSH_DONE, aborts nothing and
    leaves the input enabled; a second flush behaves the same."""
    bench = await start_bench(dut)
    await standard_setup(bench, {3: FIELDS})
    for attempt in range(2):
        await bench.write(CTRL, CTRL_IN_EN | CTRL_FLUSH)
        start = bench.cycle
        while True:
            status = await bench.read(STATUS)
            ctrl = await bench.read(CTRL)
            if not ctrl & CTRL_FLUSH:
                break
            bench.check(bench.cycle - start < 64, f"flush {attempt} still running after 64 cycles")
        bench.check(not status & STATUS_FLUSH_ACTIVE, "FLUSH_ACTIVE still set after CTRL.FLUSH dropped")
        irq = await bench.read(IRQ_STATUS)
        bench.check(irq & IRQ_FLUSH_DONE, f"flush {attempt}: FLUSH_DONE not set ({irq:#x})")
        await bench.write(IRQ_STATUS, IRQ_FLUSH_DONE)
        bench.check((await bench.read(STATUS)) & STATUS_INPUT_IDLE, "input not idle after the flush")
        bench.check((await bench.read(CTRL)) & CTRL_IN_EN, "IN_EN lost by the flush")
        bench.check(await bench.read(WORDS_ABORTED) == 0, "words aborted with nothing in flight")
        bench.check(await bench.read(FLUSH_WORDS) == 0, "FLUSH_WORDS counted with nothing in flight")
        bench.check(await bench.read(PROD_IDX) == 0, "PROD_IDX moved")
    for _ in range(20):
        await RisingEdge(dut.clk)
