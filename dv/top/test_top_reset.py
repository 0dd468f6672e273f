"""Reset under traffic and accesses in the first cycle after reset."""

import cocotb
from cocotb.triggers import RisingEdge

from model.profiles import ProfileFields

from codes import encode
from tb import CTRL, CTRL_ENC_EN, CTRL_IN_EN, ID, random_message, start_bench, standard_setup
from traffic import random_frame

FIELDS = ProfileFields(poly=0x2B, fcr=1, n=48, k=36, depth=4)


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
