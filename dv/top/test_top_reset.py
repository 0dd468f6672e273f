"""Reset under traffic and accesses in the first cycle after reset."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import channel
from model.profiles import ProfileFields
from model.top_model import STATISTICS, frame_beats

from codes import encode
from tb import (CTRL, CTRL_ENC_EN, CTRL_IN_EN, DMA_ERR_SEQ, ID, IRQ_STATUS, PROD_IDX, STATUS, STATUS_DMA_HALTED,
                STATUS_INPUT_IDLE, random_message, start_bench, standard_setup)
from traffic import random_frame

FIELDS = ProfileFields(poly=0x2B, fcr=1, n=48, k=36, depth=4)
# every word escalates, so both engines and the escalation queue fill
ESCALATING = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=8, budget=640, max_list=4, stop_rule=0, overload=0)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await start_bench(dut, soft_pause=0.1, sink_pause=0.2, stall=0.1)
    await standard_setup(bench, {1: FIELDS}, enc=True)
    rng = bench.rng
    for round_number in range(3):
        for tag in range(4):
            bench.send_beats(random_frame(bench, 1, FIELDS, tag=tag))
            bench.send_message(1, random_message(rng, FIELDS.k))
        await bench.wait_for(lambda: len(bench.records) >= 3 + round_number, "records under way")
        for _ in range(rng.randrange(50, 300)):
            await RisingEdge(dut.clk)
        dut._log.info("reset %d after %d records, %d words entered", round_number, len(bench.records),
                      len(bench.model.words))
        bench.consumer.kill()
        await bench.reset(mid_cycle=True)
        bench.monitor.enc_out.clear()
        await standard_setup(bench, {1: FIELDS}, enc=True)

    messages = [random_message(rng, FIELDS.k) for _ in range(4)]
    for tag, message in enumerate(messages):
        bench.send_beats(random_frame(bench, 1, FIELDS, tag=0x100 + tag))
        bench.send_message(1, message)
    await bench.drain()
    await bench.wait_for(lambda: sum(1 for b in bench.monitor.enc_out if b[1]) >= 4, "codewords")
    words = []
    current = []
    for data, last, _ in bench.monitor.enc_out:
        current.append(data)
        if last:
            words.append(current)
            current = []
    bench.check(words == [encode(FIELDS, m) for m in messages], "codewords after the reset are wrong")
    bench.check([r.seq for r in bench.records] == list(range(len(bench.model.words))), "records out of order")
    await bench.finish()


@cocotb.test()
async def test_first_cycle_access_every_port(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {1: FIELDS}, enc=True)
    rng = bench.rng
    message = random_message(rng, FIELDS.k)

    # beats offered on both inputs and an APB access from the first cycle after release
    def offer():
        bench.send_beats(random_frame(bench, 1, FIELDS, tag=0x99))
        bench.send_message(1, message)
    await bench.reset(before_release=offer)
    rdata, error, waits = await bench.apb(ID, setup_now=True)
    bench.check(rdata == 0x43520100 and not error, f"ID read in the first cycle gave {rdata:#x}, {waits} wait states")
    for _ in range(20):
        await RisingEdge(dut.clk)
        bench.check(not int(dut.s_axis_soft_tready.value) and not int(dut.s_axis_enc_tready.value),
                    "an input is ready before its enable")
    bench.check(not bench.monitor.soft_cycles and not bench.monitor.enc_in, "beats taken before the enable")

    await bench.setup_output()
    await bench.program_profile(1, FIELDS)
    bench.consumer = cocotb.start_soon(bench.run_consumer())
    await bench.write(CTRL, CTRL_IN_EN | CTRL_ENC_EN)
    await bench.drain()
    await bench.wait_for(lambda: any(b[1] for b in bench.monitor.enc_out), "the codeword")
    got = [data for data, _, _ in bench.monitor.enc_out]
    bench.check(got == encode(FIELDS, message), "codeword wrong after a first-cycle offer")
    await bench.finish()


def escalating_frame(bench, fields, tag):
    rng = bench.rng
    generator = np.random.default_rng(rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2
    llrs = []
    for _ in range(fields.depth):
        codeword = encode(fields, random_message(rng, fields.k))
        positions = generator.choice(fields.n, t + 1, replace=False)
        llrs.append(channel.plant_errors(channel.clean_llrs(codeword, 20), codeword, positions, generator,
                                         magnitude=2))
    return frame_beats(llrs, tag=tag, profile=2)


async def reset_with_first_cycle_access(bench):
    """Reset with a frame and a message offered from the first cycle and an APB read set up in it,
    then the block as after any reset: inputs held until enabled, registers at their reset values."""
    dut = bench.dut
    bench.consumer.kill()
    message = random_message(bench.rng, FIELDS.k)

    def offer():
        bench.send_beats(random_frame(bench, 1, FIELDS, tag=0x99))
        bench.send_message(1, message)
    await bench.reset(mid_cycle=True, before_release=offer)
    rdata, error, waits = await bench.apb(ID, setup_now=True)
    bench.check(rdata == 0x43520100 and not error, f"ID read in the first cycle gave {rdata:#x}, {waits} wait states")
    for _ in range(20):
        await RisingEdge(dut.clk)
        bench.check(not int(dut.s_axis_soft_tready.value) and not int(dut.s_axis_enc_tready.value),
                    "an input is ready before its enable")
    bench.check(not bench.monitor.soft_cycles or bench.monitor.soft_cycles[-1] < bench.release_cycle,
                "beats taken before the enable")
    for address, expected in ((PROD_IDX, 0), (DMA_ERR_SEQ, 0), (STATUS, STATUS_INPUT_IDLE), (IRQ_STATUS, 0),
                              (STATISTICS["WORDS_ENTERED"], 0), (STATISTICS["WORDS_ESCALATED"], 0)):
        value = await bench.read(address)
        bench.check(value == expected, f"register {address:#05x} reads {value:#x} after the reset, expected {expected:#x}")

    await bench.setup_output()
    await bench.program_profile(1, FIELDS)
    bench.consumer = cocotb.start_soon(bench.run_consumer())
    enc_before = len(bench.monitor.enc_out)
    await bench.write(CTRL, CTRL_IN_EN | CTRL_ENC_EN)
    await bench.drain()
    await bench.wait_for(lambda: any(b[1] for b in bench.monitor.enc_out[enc_before:]), "the codeword")
    got = [data for data, _, _ in bench.monitor.enc_out[enc_before:]]
    bench.check(got == encode(FIELDS, message), "codeword wrong after a first-cycle offer")
    await bench.finish()


@cocotb.test()
async def test_reset_engines_busy(dut):
    bench = await start_bench(dut, stall=0.05)
    await standard_setup(bench, {2: ESCALATING}, enc=True)
    for tag in range(4):
        bench.send_beats(escalating_frame(bench, ESCALATING, tag))
        bench.send_message(2, random_message(bench.rng, ESCALATING.k))

    # both engines hold a word and at least four escalated words wait behind them. Every word
    # escalates and records come in order, so a handed word without a record is still in its engine
    start = bench.cycle
    while True:
        handed = await bench.read(STATISTICS["WORDS_ESCALATED"])
        entered = await bench.read(STATISTICS["WORDS_ENTERED"])
        waiting = [w.seq for w in bench.model.words[len(bench.records):entered] if w.escalated]
        running = handed - len(bench.records)
        if running >= 2 and len(waiting) - running >= 4:
            break
        if bench.cycle - start > 20000:
            bench.check(False, "the engines and the queue never filled")
            break
    dut._log.info("RESET_BUSY at cycle %d: %d entered, %d handed, %d records, escalated without a record %s",
                  bench.cycle, entered, handed, len(bench.records), waiting)
    await reset_with_first_cycle_access(bench)


@cocotb.test()
async def test_reset_halted_output(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {1: FIELDS}, enc=True)
    bench.inject_slverr("record", 3)
    for tag in range(3):
        bench.send_beats(random_frame(bench, 1, FIELDS, tag=tag))
    await bench.wait_for(lambda: len(bench.record_bursts) > 3 and bench.record_bursts[3].b_cycle >= 0,
                         "the failing record")
    for _ in range(300):
        await RisingEdge(dut.clk)
    status = await bench.read(STATUS)
    bench.check(status & STATUS_DMA_HALTED, f"STATUS {status:#x} without DMA_HALTED before the reset")
    await reset_with_first_cycle_access(bench)
