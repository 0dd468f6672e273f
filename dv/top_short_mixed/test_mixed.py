"""Frames of short and long codes back to back, with AXI backpressure and with AXI always ready."""

import cocotb

from mixed_bench import mixed_bench, run_traffic
from mixed_stimulus import PROFILES, accept_figures, longest_wait
from sizes import scaled

# runs of short frames with one long frame between two runs
SHORT_RUNS = scaled(16, 4)
RUN_LENGTH = 6
BEYOND_SHARE = 0.2


@cocotb.test()
async def test_mixed_backpressure(dut):
    bench = await mixed_bench(dut, PROFILES, stall=0.2, b_latency=2)
    await run_traffic(bench, "MIXED backpressure", PROFILES, 4101, SHORT_RUNS, RUN_LENGTH, BEYOND_SHARE)


@cocotb.test()
async def test_mixed_always_ready(dut):
    """The input figures are reported only: the short-code targets are asserted in top_line_rate."""
    label = "MIXED always ready"

    def report(bench, frames, start):
        for name, (fraction, beats, span) in accept_figures(bench, frames, start).items():
            dut._log.info("%s accept fraction, %s: %.4f (%d beats in %d cycles)", label, name, fraction, beats,
                          span)
        number, wait = longest_wait(bench, frames, start)
        fields, previous = frames[number].fields, frames[number - 1].fields
        escalated = sum(1 for word in bench.model.words if word.escalated)
        dut._log.info("%s longest wait at a SOF: %d cycles, frame %d RS(%d,%d) depth %d after RS(%d,%d) depth %d; "
                      "%d words escalated in the run", label, wait, number, fields.n, fields.k, fields.depth,
                      previous.n, previous.k, previous.depth, escalated)

    bench = await mixed_bench(dut, PROFILES, stall=0.0, b_latency=1)
    await run_traffic(bench, label, PROFILES, 4102, SHORT_RUNS, RUN_LENGTH, BEYOND_SHARE, report=report)
