"""Profile compile time and encoder throughput on profiles with TP_ETA set."""

import cocotb
from cocotb.triggers import RisingEdge

import targets_stimulus  # noqa: F401  (puts dv/top on the path)

from codes import encode
from model.profiles import STATE_VALID, ProfileFields
from model.top_model import IRQ_COMPILE_DONE
from tb import IRQ_ENABLE, IRQ_STATUS, PROFILE_COMMIT, pcode, perase, psoft, ptp, random_message
from test_top_encoder import collect, encoder_bench

COMPILE_TARGET = 300
COMPILE_BOUND = 1000
# n - k from 2 to 32, each with a TP_ETA of 1 to 4 and, where it fits rule 9, ERASE_MAX close to n
COMPILE_SHAPES = {
    0: ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256, max_list=1, tp_eta=4),
    3: ProfileFields(poly=0x2B, fcr=1, n=24, k=20, depth=1, budget=100, max_list=0, tp_eta=1),
    7: ProfileFields(poly=0xC3, fcr=99, n=64, k=32, depth=2, max_list=4, budget=640, tp_eta=2, erase_en=1,
                     erase_max=30),
    12: ProfileFields(poly=0x1D, fcr=255, n=3, k=1, depth=8, tp_eta=3),
    15: ProfileFields(poly=0x4D, fcr=9, n=35, k=3, depth=4, tp_eta=3, erase_en=1, erase_max=30),
}


@cocotb.test()
async def test_compile_time_tp_eta(dut):
    """Commit to the COMPILE_DONE interrupt, which comes after the compile has ended, so the count is an upper
    bound of the compile time."""
    bench = await encoder_bench(dut, {})
    await bench.write(IRQ_ENABLE, IRQ_COMPILE_DONE)
    took = {}
    for index, fields in COMPILE_SHAPES.items():
        await bench.write(pcode(index), fields.pcode)
        await bench.write(psoft(index), fields.psoft)
        if fields.perase:
            await bench.write(perase(index), fields.perase)
        await bench.write(ptp(index), fields.ptp)
        bench.model.table.write(index, fields)
        await bench.write(PROFILE_COMMIT, index)
        edges = 0
        while not int(dut.irq.value):
            await RisingEdge(dut.clk)
            edges += 1
            if edges > COMPILE_BOUND:
                break
        took[index] = edges - 1
        value = await bench.wait_compile(index)
        bench.check(value == STATE_VALID, f"profile {index}: PSTATE {value:#x}")
        bench.check(edges <= COMPILE_BOUND, f"profile {index}: no COMPILE_DONE interrupt in {COMPILE_BOUND} cycles")
        await bench.write(IRQ_STATUS, IRQ_COMPILE_DONE)
        bench.model.irq_status &= ~IRQ_COMPILE_DONE
        for _ in range(4):
            await RisingEdge(dut.clk)
        bench.check(not int(dut.irq.value), f"profile {index}: irq still high after the clear")
    for index, cycles in took.items():
        fields = COMPILE_SHAPES[index]
        dut._log.info("TP_COMPILE profile %d RS(%d,%d) TP_ETA %d: commit to COMPILE_DONE interrupt %d cycles "
                      "(target <= %d)", index, fields.n, fields.k, fields.tp_eta, cycles, COMPILE_TARGET)
        bench.check(cycles <= COMPILE_TARGET, f"profile {index}: {cycles} cycles from commit to COMPILE_DONE")
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish()


@cocotb.test()
async def test_encoder_throughput_tp_eta(dut):
    """One byte per cycle without a gap between codewords, on RS(255,223) and RS(40,24) profiles with TP_ETA."""
    shapes = {0: COMPILE_SHAPES[0], 5: ProfileFields(poly=0x2B, fcr=3, n=40, k=24, depth=1, tp_eta=4)}
    bench = await encoder_bench(dut, shapes)
    rng = bench.rng
    for index, fields in shapes.items():
        bench.monitor.enc_out.clear()
        expected = []
        for _ in range(4):
            message = random_message(rng, fields.k)
            bench.send_message(index, message)
            expected.append(encode(fields, message))
        got = await collect(bench, 4)
        bench.check(got == expected, f"profile {index}: codewords differ")
        cycles = [cycle for _, _, cycle in bench.monitor.enc_out]
        gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:]) if later - earlier != 1]
        dut._log.info("TP_ENCODER profile %d RS(%d,%d) TP_ETA %d: %d bytes in %d cycles, gaps %s", index, fields.n,
                      fields.k, fields.tp_eta, len(cycles), cycles[-1] - cycles[0] + 1, gaps)
        bench.check(len(cycles) == 4 * fields.n and not gaps, f"profile {index}: output gaps {gaps}")
    await bench.finish()
