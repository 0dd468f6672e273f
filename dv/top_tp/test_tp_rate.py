"""Line rate with the fallback on: list size 0, random placement, and the one-in-16 soft target."""

import cocotb
import numpy as np

import tp_stimulus as stim
from tp_bench import (ACCEPT_TARGET, LATENCY_TARGET, LIST_ONE, LIST_ZERO, SlotCheck, accept_figures, counters,
                      frame_latencies, log_counters, record_of, route_counts)

from model.hard import PATH_SOFT, STATUS_OK
from model.test_pattern import ROUTE_LIST_ZERO
from sizes import scaled
from tb import start_bench, standard_setup

RATE_FRAMES = scaled(48, 12)
RANDOM_FRAMES = scaled(16, 4)
SOFT_FRAMES = scaled(32, 8)
PLACEMENT_SEED = 20261


async def run_plan(dut, fields, flags, seed, rescued_share=3):
    """Send one word per flag (escalating where set) on profile 0 and wait for every record."""
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    checker = SlotCheck(bench, lambda word: fields.tp_eta)
    rng = np.random.default_rng(seed)
    kinds = stim.escalating_kinds(flags, rescued_share)
    stim.send_words(bench, 0, fields, stim.plan_words(fields, rng, kinds, fields.tp_eta))
    await bench.drain(bound=20000)
    return bench, kinds, checker


def rate_report(dut, bench, label, fields):
    words = bench.model.words
    fraction, gaps, later_gaps = accept_figures(bench, skip_beats=fields.n * fields.depth)
    latency = frame_latencies(bench, words, fields.depth)
    dut._log.info("%s accept fraction %.4f (%d beats, %d cycles without a beat, %d after the first frame, "
                  "target >= %.2f)", label, fraction, len(bench.monitor.soft_cycles), gaps, later_gaps,
                  ACCEPT_TARGET)
    dut._log.info("%s frame latency cycles max %d min %d (target <= %d): %s", label, max(latency), min(latency),
                  LATENCY_TARGET, latency)
    return fraction, gaps, latency


@cocotb.test()
async def test_list_zero_line_rate(dut):
    fields = LIST_ZERO
    words = RATE_FRAMES * fields.depth
    # words 3 and 7 of every frame, so one escalation every 1,020 input cycles
    flags = [i % 4 == 3 for i in range(words)]
    bench, kinds, checker = await run_plan(dut, fields, flags, seed=1401)

    for word, kind in zip(bench.model.words, kinds):
        record = record_of(bench, word)
        if kind == stim.CLEAN:
            bench.check(record.tp_route == 0, f"word {word.seq}: hard-final word has TP_ROUTE {record.tp_route}")
            continue
        bench.check(word.outcome == "test-pattern", f"model: escalated word {word.seq} has outcome {word.outcome}")
        bench.check(record.tp_route == ROUTE_LIST_ZERO and record.path == PATH_SOFT,
                    f"word {word.seq} ({kind}): TP_ROUTE {record.tp_route} path {record.path}, expected a "
                    f"test-pattern pass")
        if kind == stim.RESCUED:
            bench.check(record.status == STATUS_OK, f"word {word.seq}: rescuable word completed {record}")

    fraction, gaps, latency = rate_report(dut, bench, "TP_RATE list size 0", fields)
    values = await counters(bench)
    log_counters(dut, "TP_RATE list size 0 counters:", values)
    cycles = bench.monitor.soft_cycles
    record_delay = [bench.record_cycles[w.seq] - cycles[w.last_beat] for w, flag in zip(bench.model.words, flags) if flag]
    dut._log.info("TP_RATE list size 0: %d escalations of %d words, %d extrinsic slots checked against tp_decode, "
                  "escalated words' last beat to record %d to %d cycles", sum(flags), words, len(checker.checked),
                  min(record_delay), max(record_delay))
    bench.check(values["TP_OK"] == kinds.count(stim.RESCUED),
                f"TP_OK {values['TP_OK']}, {kinds.count(stim.RESCUED)} rescuable words sent")
    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    bench.check(gaps == 0, f"tready dropped for {gaps} cycles between the first beat and the last")
    bench.check(max(latency) <= LATENCY_TARGET, f"frame latency {max(latency)} over {LATENCY_TARGET}")
    await bench.finish()


@cocotb.test()
async def test_list_zero_random_placement(dut):
    fields = LIST_ZERO
    words = RANDOM_FRAMES * fields.depth
    placement = np.random.default_rng(PLACEMENT_SEED)
    flags = [bool(placement.random() < 0.25) for _ in range(words)]
    bench, kinds, _ = await run_plan(dut, fields, flags, seed=1402)

    # a figure only: correctness and order are the bench's checks
    rate_report(dut, bench, "TP_RANDOM", fields)
    counts = route_counts(bench, bench.model.words)
    dut._log.info("TP_RANDOM %d escalations of %d words (seed %d), per frame %s, outcomes %s", sum(flags), words,
                  PLACEMENT_SEED, [sum(flags[i:i + fields.depth]) for i in range(0, words, fields.depth)], counts)
    await bench.finish()


@cocotb.test()
async def test_soft_line_rate_with_fallback(dut):
    fields = LIST_ONE
    words = SOFT_FRAMES * fields.depth
    # one word in every 16 escalates, at list size 1 and cost 256
    flags = [i % 16 == 15 for i in range(words)]
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    rng = np.random.default_rng(1403)
    t = (fields.n - fields.k) // 2
    llrs = [stim.clean_word(fields, rng, t + 1) if flag else stim.make_word(fields, rng, stim.CLEAN, 4)
            for flag in flags]
    stim.send_words(bench, 0, fields, llrs)
    await bench.drain(bound=20000)

    bench.check([w.escalated for w in bench.model.words] == flags, "model escalations differ from the plan")
    fraction, gaps, latency = rate_report(dut, bench, "TP_SOFT_RATE", fields)
    counts = route_counts(bench, [w for w, flag in zip(bench.model.words, flags) if flag])
    dut._log.info("TP_SOFT_RATE escalated words by outcome %s", counts)
    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    bench.check(gaps == 0, f"tready dropped for {gaps} cycles between the first beat and the last")
    bench.check(max(latency) <= LATENCY_TARGET, f"frame latency {max(latency)} over {LATENCY_TARGET}")
    await bench.finish()
