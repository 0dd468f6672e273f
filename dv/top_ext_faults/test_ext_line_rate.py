"""Input rate and frame latency at RS(255,223), depth 8, with the extrinsic output on."""

import cocotb
import numpy as np

from ext_faults_bench import ExtTrace, send_words
from model.profiles import ProfileFields
from stimulus import planted
from tb import standard_setup, start_bench

# one word in 16 escalates, at list size 1 and cost 256
FIELDS = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256, max_list=1, stop_rule=0, overload=0,
                       ext_en=1, beta=32)
FRAMES = 8
ESCALATE_EVERY = 16
ACCEPT_TARGET = 0.98
LATENCY_TARGET = 600


def line_rate_words(fields, rng, escalate):
    """t + 1 weak errors in a word that escalates, 0 to t in the others."""
    t = (fields.n - fields.k) // 2
    return [planted(fields, rng, weak=t + 1 if flag else int(rng.integers(0, t + 1)))[1] for flag in escalate]


@cocotb.test()
async def test_ext_line_rate_255_223_depth8(dut):
    fields = FIELDS
    bench = await start_bench(dut, b_latency=1)
    trace = ExtTrace(bench)
    await standard_setup(bench, {0: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    words = FRAMES * fields.depth
    plan = [i % ESCALATE_EVERY == ESCALATE_EVERY - 1 for i in range(words)]
    send_words(bench, 0, fields, line_rate_words(fields, rng, plan))
    await bench.drain(bound=20000)

    escalated = [w for w in bench.model.words if w.escalated]
    bench.check([w.escalated for w in bench.model.words] == plan, "model escalations differ from the plan")
    bench.check(all(w.record.list_size == 1 for w in escalated), "an escalated word is not at list size 1")
    beats = fields.n * fields.depth
    cycles = bench.monitor.soft_cycles
    span = cycles[-1] - cycles[0] + 1
    fraction = len(cycles) / span
    after_first = cycles[beats:]
    stalled = (after_first[-1] - after_first[0] + 1) - len(after_first)
    latency = []
    for frame in range(FRAMES):
        first = bench.writes.get(frame * fields.depth, [])
        if not first:
            bench.check(False, f"frame {frame}: codeword 0 has no data write")
            continue
        latency.append(first[0].w_cycles[0] - cycles[(frame + 1) * beats - 1])

    dut._log.info("LINE_RATE_EXT accept fraction %.4f (%d beats in %d cycles, target >= %.2f), %d escalations",
                  fraction, len(cycles), span, ACCEPT_TARGET, len(escalated))
    dut._log.info("LINE_RATE_EXT cycles without a beat after the first frame: %d (target 0)", stalled)
    dut._log.info("LINE_RATE_EXT frame latency cycles %s (worst %d, target <= %d)", latency,
                  max(latency, default=-1), LATENCY_TARGET)
    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    bench.check(stalled == 0, f"tready dropped for {stalled} cycles after the first frame")
    bench.check(latency and max(latency) <= LATENCY_TARGET, f"frame latency {latency} over {LATENCY_TARGET}")
    trace.finish()
    await bench.finish()
