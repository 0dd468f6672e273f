"""Long bus stalls and a slow consumer."""

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from model.profiles import ProfileFields

from tb import start_bench, standard_setup
from traffic import random_frame


@cocotb.test()
async def test_long_bus_stalls(dut):
    fields = ProfileFields(poly=0x2B, fcr=1, n=64, k=48, depth=8)
    bench = await start_bench(dut, stall=0.05)
    await standard_setup(bench, {2: fields})
    now = bench.cycle
    bench.monitor.w_stall.hold(now + 700, 1000)
    bench.monitor.aw_stall.hold(now + 2300, 1000)
    bench.monitor.b_stall.hold(now + 3900, 1000)
    for kind in ("w_long", "aw_long", "b_long", "random"):
        cover_points.sample_stall(kind)
    for frame in range(10):
        bench.send_beats(random_frame(bench, 2, fields, tag=frame))
    await bench.drain(bound=2000)
    dut._log.info("%d words through three 1000-cycle stalls", len(bench.model.words))
    await bench.finish()


@cocotb.test()
async def test_slow_consumer_ring_window(dut):
    fields = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=8)
    bench = await start_bench(dut, stall=0.1)
    await standard_setup(bench, {1: fields}, ring_log2=6, consumer=False)
    cover_points.sample_stall("ring_window")
    # more words than the window, the frame buffer and the hard path hold together
    frames = 24
    for frame in range(frames):
        bench.send_beats(random_frame(bench, 1, fields, tag=frame))

    # consume in bursts of 8, only every 600 cycles, so the 64-entry window closes
    stalled_input = 0
    words = frames * fields.depth
    while len(bench.model.words) < words or bench.cons_idx < words:
        for _ in range(600):
            await RisingEdge(dut.clk)
            if int(dut.s_axis_soft_tvalid.value) and not int(dut.s_axis_soft_tready.value):
                stalled_input += 1
        answered = sum(1 for b in bench.record_bursts if b.b_cycle >= 0)
        outstanding = len(bench.record_bursts) - bench.cons_idx
        bench.check(outstanding <= 64, f"{outstanding} records ahead of CONS_IDX")
        await bench.write(0x048, min(answered, bench.cons_idx + 8))
        if bench.cycle - bench.monitor.last_progress > 5000:
            break
    dut._log.info("input held for %d cycles by the closed window", stalled_input)
    bench.check(stalled_input > 0, "the window never backed up the input")
    await bench.drain(bound=2000)
    await bench.finish()
