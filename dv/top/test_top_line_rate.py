"""Input rate and output latency at RS(255,223), depth 8."""

import cocotb

from model.profiles import ProfileFields

from tb import start_bench, standard_setup
from traffic import random_frame

FRAMES = 4
ACCEPT_TARGET = 0.98
LATENCY_TARGET = 600


@cocotb.test()
async def test_line_rate_255_223_depth8(dut):
    fields = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8)
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    for frame in range(FRAMES):
        bench.send_beats(random_frame(bench, 0, fields, tag=frame))
    await bench.drain(bound=3000)

    beats = fields.n * fields.depth
    cycles = bench.monitor.soft_cycles
    span = cycles[-1] - cycles[0] + 1
    fraction = len(cycles) / span
    frame_latency = []
    word_latency = []
    for frame in range(FRAMES):
        last_beat = cycles[(frame + 1) * beats - 1]
        frame_latency.append(bench.data_bursts[frame * fields.depth].w_cycles[0] - last_beat)
        for cw in range(fields.depth):
            word = bench.model.words[frame * fields.depth + cw]
            word_latency.append(bench.data_bursts[word.seq].w_cycles[0] - cycles[word.last_beat])
    for word, record in zip(bench.model.words, bench.records):
        bench.check(record.seq == word.seq, f"record order broken at {word.seq}")

    dut._log.info("LINE_RATE accept fraction %.4f (%d beats in %d cycles, target >= %.2f)",
                  fraction, len(cycles), span, ACCEPT_TARGET)
    dut._log.info("LINE_RATE frame latency cycles %s (max %d, target <= %d)",
                  frame_latency, max(frame_latency), LATENCY_TARGET)
    dut._log.info("LINE_RATE word latency cycles min %d max %d (last symbol to first W beat)",
                  min(word_latency), max(word_latency))
    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    bench.check(max(frame_latency) <= LATENCY_TARGET, f"frame latency {max(frame_latency)} over {LATENCY_TARGET}")
    await bench.finish()
