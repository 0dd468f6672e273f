"""One symbol per cycle on short and small codes: single copies back to back on the hard path."""

import math

import cocotb

from rate_stimulus import ACCEPT_TARGET, input_figures, ring_use
from model.hard import STATUS_OK
from model.profiles import ProfileFields
from sizes import scaled
from tb import standard_setup, start_bench
from traffic import random_frame

INPUT_CYCLES = scaled(8000, 2000)
# RS(40,8) at depth 8 held 100% for 14 frames and then fell, so the CI size runs past that
MEASURED_FRAMES = scaled(48, 24)
# the two frame buffer banks take the first two frames without a stall
WARMUP_FRAMES = 2
CONSUMER_PERIOD = 4

# (n, k, depth)
CODES = [
    (16, 8, 8), (16, 8, 1), (16, 14, 8), (32, 16, 1), (32, 30, 8), (33, 1, 4), (40, 8, 8), (48, 16, 8),
    (64, 32, 8), (128, 96, 8), (3, 1, 1), (3, 1, 8), (4, 2, 1), (8, 4, 2), (255, 223, 1),
    # n = 9 to 16, which take hard slots
    (9, 1, 1), (9, 1, 8), (9, 3, 1), (9, 3, 8), (10, 2, 1), (10, 2, 8), (11, 1, 1), (11, 1, 8),
    (12, 4, 1), (12, 4, 8), (13, 1, 1), (13, 1, 8), (15, 1, 1), (15, 1, 8), (16, 2, 1), (16, 2, 8),
]


async def run_code(dut, n, k, depth):
    fields = ProfileFields(poly=0x1D, fcr=1, n=n, k=k, depth=depth, budget=256)
    label = f"SHORT_RATE RS({n},{k}) depth {depth}"
    bench = await start_bench(dut, b_latency=1)
    # records come as often as every third cycle, so CONS_IDX follows closely
    await standard_setup(bench, {0: fields}, consumer=False)
    bench.consumer = cocotb.start_soon(bench.run_consumer(period=CONSUMER_PERIOD))
    frame = n * depth
    frames = WARMUP_FRAMES + max(MEASURED_FRAMES, math.ceil(INPUT_CYCLES / frame))
    for number in range(frames):
        bench.send_beats(random_frame(bench, 0, fields, tag=number & 0xFFFF))
    await bench.drain(bound=5000)

    fraction, beats, span, stalled = input_figures(bench, 0)
    steady, steady_beats, steady_span, _ = input_figures(bench, 0, WARMUP_FRAMES * frame)
    words = bench.model.words
    failed = [word.seq for word in words
              if word.seq >= len(bench.records) or bench.records[word.seq].status != STATUS_OK]
    dut._log.info("%s accept fraction %.4f after the first %d frames (%d beats in %d cycles, target >= %.2f)",
                  label, steady, WARMUP_FRAMES, steady_beats, steady_span, ACCEPT_TARGET)
    dut._log.info("%s accept fraction %.4f over all %d frames (%d beats in %d cycles, target >= %.2f)", label,
                  fraction, frames, beats, span, ACCEPT_TARGET)
    dut._log.info("%s cycles without a beat: %d, ring entries in use at most %d of %d (reported only)", label,
                  stalled, ring_use(bench), 1 << bench.ring_log2)
    by_quarter = quarters(bench, WARMUP_FRAMES * frame)
    dut._log.info("%s accept fraction by quarter of the frames after the first %d: %s", label, WARMUP_FRAMES,
                  " ".join(f"{value:.4f}" for value in by_quarter))
    bench.check(len(words) == frames * depth, f"{len(words)} words for {frames} frames")
    bench.check(not any(word.escalated for word in words), "stimulus: a word escalates")
    # a ring near full would hold the output back for the bench's sake, not the block's
    bench.check(ring_use(bench) <= (1 << bench.ring_log2) // 2, f"stimulus: ring {ring_use(bench)} entries in use")
    bench.check(not failed, f"stimulus: words {failed[:8]} not completed OK")
    # the last quarter too, because a rate that falls as the run goes on still averages above the target
    last = by_quarter[-1] if by_quarter else steady
    bench.check(min(steady, fraction, last) >= ACCEPT_TARGET,
                f"accept fraction {steady:.4f} after the first {WARMUP_FRAMES} frames, {fraction:.4f} over all and "
                f"{last:.4f} in the last quarter, target {ACCEPT_TARGET}")
    await bench.finish()


def quarters(bench, start_beat):
    """Accept fraction over each quarter of the beats from ``start_beat``, to show whether the rate drifts."""
    cycles = bench.monitor.soft_cycles[start_beat:]
    size = len(cycles) // 4
    if size < 2:
        return []
    parts = [cycles[index * size:(index + 1) * size] for index in range(4)]
    return [len(part) / (part[-1] - part[0] + 1) for part in parts]


def code_test(n, k, depth):
    async def run(dut):
        await run_code(dut, n, k, depth)
    run.__name__ = f"test_short_rs{n}_{k}_depth{depth}"
    run.__qualname__ = run.__name__
    return cocotb.test()(run)


for _code in CODES:
    globals()[f"test_short_rs{_code[0]}_{_code[1]}_depth{_code[2]}"] = code_test(*_code)
del _code
