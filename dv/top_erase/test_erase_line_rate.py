"""Input rate and frame latency at RS(255,223), depth 8, with lock losses, the erasure limit and escalations."""

import cocotb
import numpy as np

import erase_stimulus  # noqa: F401  (puts dv/top on the path)
from erase_stimulus import FramePlan, reach
from model import channel
from model.profiles import ProfileFields
from model.top_model import beat_index

from tb import standard_setup, start_bench

# one word in 16 escalates, at list size 1 and cost 256
FIELDS = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256, max_list=1, stop_rule=0, overload=0,
                       erase_en=1, erase_max=30)
ESCALATE_EVERY = 16
ACCEPT_TARGET = 0.98
LATENCY_TARGET = 600
# (first beat, length) of each frame's lock loss: all words at 30, some at 31, all at 31, ...
BURSTS = [(200, 240), (1000, 163), (64, 248), (800, 244), (1500, 80), (16, 201), (None, 0), (400, 240)]


def line_rate_frames(fields, rng):
    """Frames with one lock loss each. The last word of every second frame (one in 16) is out of the hard
    decoder's reach with erasures, the others at most at it."""
    plans = []
    for number, (start, length) in enumerate(BURSTS):
        plan = FramePlan(fields, rng)
        if start is not None:
            plan.erase_burst(start, length)
        for cw in range(fields.depth):
            f = len(plan.erased_symbols(cw))
            escalate = (number * fields.depth + cw) % ESCALATE_EVERY == ESCALATE_EVERY - 1
            if escalate:
                # Strong in-lock symbols, so that a miscorrection at distance 1 is caught by the screen and
                # escalates too. A word at f = n - k - 2 never escalates, so one of its beats loses the flag
                # and keeps its clean LLRs.
                plan.llrs[cw] = channel.clean_llrs(plan.codewords[cw], 31)
                erased = plan.erased_symbols(cw)
                if f == fields.n - fields.k - 2:
                    plan.flagged.discard(beat_index(fields.depth, cw, erased.pop()))
                plan.erase_symbols(cw, erased)
                plan.plant(cw, reach(fields, len(erased)) + 1)
            else:
                plan.plant(cw, int(rng.integers(0, reach(fields, f) + 1)))
        plans.append(plan)
    return plans


async def run_line_rate(dut, fields, label):
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    for number, plan in enumerate(line_rate_frames(fields, rng)):
        plan.send(bench, tag=number, index=0)
    await bench.drain(bound=20000)

    words = bench.model.words
    plan = [i % ESCALATE_EVERY == ESCALATE_EVERY - 1 for i in range(len(words))]
    bench.check([w.escalated for w in words] == plan, "stimulus: model escalations differ from the plan")
    bench.check(all(w.record.list_size == 1 for w in words if w.escalated), "an escalated word is not at list size 1")
    limited = sum(1 for w in words if w.record.erase_limit)
    at_top = sum(1 for w in words if w.record.erased == fields.erase_max)
    bench.check(limited >= 8 and at_top >= 8, f"stimulus: {limited} words over ERASE_MAX, {at_top} at it")

    beats = fields.n * fields.depth
    cycles = bench.monitor.soft_cycles
    span = cycles[-1] - cycles[0] + 1
    fraction = len(cycles) / span
    after_first = cycles[beats:]
    stalled = (after_first[-1] - after_first[0] + 1) - len(after_first)
    latency = []
    for frame in range(len(BURSTS)):
        first = bench.writes.get(frame * fields.depth, [])
        if not first:
            bench.check(False, f"frame {frame}: codeword 0 has no data write")
            continue
        latency.append(first[0].w_cycles[0] - cycles[(frame + 1) * beats - 1])

    dut._log.info("%s accept fraction %.4f (%d beats in %d cycles, target >= %.2f), %d escalations, "
                  "%d words over ERASE_MAX, %d at it", label, fraction, len(cycles), span, ACCEPT_TARGET,
                  sum(plan), limited, at_top)
    dut._log.info("%s cycles without a beat after the first frame: %d (target 0)", label, stalled)
    dut._log.info("%s frame latency cycles %s (worst %d, target <= %d)", label, latency, max(latency, default=-1),
                  LATENCY_TARGET)
    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    bench.check(stalled == 0, f"tready dropped for {stalled} cycles after the first frame")
    bench.check(latency and max(latency) <= LATENCY_TARGET, f"frame latency {latency} over {LATENCY_TARGET}")
    await bench.finish()


@cocotb.test()
async def test_erase_line_rate_255_223_depth8(dut):
    await run_line_rate(dut, FIELDS, "LINE_RATE_ERASE")


@cocotb.test()
async def test_erase_line_rate_255_223_depth8_extrinsic(dut):
    await run_line_rate(dut, FIELDS.with_(ext_en=1, beta=32), "LINE_RATE_ERASE_EXT")
