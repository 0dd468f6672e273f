"""Bursts of escalations: the fallback queue full on stall and bypass profiles, and the bypass route."""

import cocotb
import numpy as np

import tp_stimulus as stim
from tp_bench import (LIST_ONE, LIST_ZERO, QueueWatch, SlotCheck, accept_figures, by_fallback, check_order, counters,
                      hard_write_gaps, log_counters, record_of, route_counts)

from model.hard import PATH_SOFT
from model.test_pattern import ROUTE_BYPASS, ROUTE_LIST_ZERO
from sizes import scaled
from tb import start_bench, standard_setup

STALL = 0
BYPASS = 1
PROFILES = {STALL: LIST_ZERO, BYPASS: LIST_ZERO.with_(overload=1)}
# Every word escalates, so the 16 words of two frames fill the fallback queue
# of four, and the engines with their queue of eight, at the CI size
FULL_FRAMES = scaled(6, 2)
ENGINE_FRAMES = scaled(8, 2)


async def start(dut, profiles):
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, profiles)
    # a word of a bypass profile may meet a full queue
    bench.bypass_by_policy = True
    checker = SlotCheck(bench, lambda word: word.profile.fields.tp_eta)
    bench.queue = QueueWatch(bench)
    return bench, checker


@cocotb.test()
async def test_burst_of_eight(dut):
    """Every word of one depth-8 frame escalates, on a stall profile and then on a bypass profile."""
    bench, checker = await start(dut, PROFILES)
    rng = np.random.default_rng(1501)
    depth = LIST_ZERO.depth
    clean, burst = [False] * depth, [True] * depth

    for index, tag in ((STALL, 0x100), (BYPASS, 0x200)):
        first = len(bench.model.words)
        before = await counters(bench)
        for offset, flags in enumerate((clean, burst, clean)):
            stim.send_words(bench, index, PROFILES[index],
                            stim.plan_words(PROFILES[index], rng, stim.escalating_kinds(flags, 5), 4), tag + offset)
        await bench.drain(bound=20000)
        after = await counters(bench)
        escalated = bench.model.words[first + depth:first + 2 * depth]
        counts = route_counts(bench, escalated)
        delta = {name: after[name] - before[name] for name in after}
        name = "stall" if index == STALL else "bypass"
        log_counters(dut, f"TP_BURST {name} counters:", delta)
        dut._log.info("TP_BURST %s: the eight escalations by outcome %s", name, counts)
        bench.check(counts["fallback"] + counts["turned_away"] == depth,
                    f"profile {index}: burst words by outcome {counts}, expected the fallback or turned away")
        bench.check(delta["TP_TAKEN"] == counts["fallback"] and delta["TP_TURNED_AWAY"] == counts["turned_away"],
                    f"profile {index}: counters {delta} for outcomes {counts}")
        if index == STALL:
            bench.check(counts["turned_away"] == 0, f"stall profile: {counts['turned_away']} burst words turned away")
        for word in escalated:
            record = record_of(bench, word)
            if by_fallback(record):
                bench.check(record.tp_route == ROUTE_LIST_ZERO, f"word {word.seq}: TP_ROUTE {record.tp_route}")

    check_order(bench)
    bench.queue.check()
    dut._log.info("TP_BURST %d extrinsic slots checked against tp_decode, fallback queue %s", len(checker.checked),
                  bench.queue.summary())
    await bench.finish()


async def queue_full(dut, index, frames, seed):
    bench, checker = await start(dut, {index: PROFILES[index]})
    rng = np.random.default_rng(seed)
    fields = PROFILES[index]
    flags = [True] * (frames * fields.depth)
    kinds = stim.escalating_kinds(flags)
    stim.send_words(bench, index, fields, stim.plan_words(fields, rng, kinds, fields.tp_eta), tag=0x300)
    await bench.drain(bound=20000)
    values = await counters(bench)
    counts = route_counts(bench, bench.model.words)
    fraction, gaps, _ = accept_figures(bench)
    spacing = hard_write_gaps(bench, bench.model.words)
    name = "stall" if index == STALL else "bypass"
    log_counters(dut, f"TP_FULL {name} counters:", values)
    dut._log.info("TP_FULL %s: %d escalations by outcome %s, accept fraction %.4f, %d cycles without a beat, "
                  "hard writes %d to %d cycles apart", name, len(flags), counts, fraction, gaps, min(spacing),
                  max(spacing))
    dut._log.info("TP_FULL %s: fallback queue %s", name, bench.queue.summary())
    check_order(bench)
    bench.queue.check()
    bench.check(values["TP_TAKEN"] == counts["fallback"] and values["TP_TURNED_AWAY"] == counts["turned_away"],
                f"counters {values} for outcomes {counts}")
    bench.check(bench.queue.full_cycles > 0, "the fallback queue was never full")
    bench.check(values["WORDS_ESCALATED"] == 0, f"WORDS_ESCALATED {values['WORDS_ESCALATED']} on list size 0")
    bench.check(counts["fallback"] + counts["turned_away"] == len(flags), f"outcomes {counts}")
    for word in bench.model.words:
        record = record_of(bench, word)
        if by_fallback(record):
            bench.check(record.tp_route == ROUTE_LIST_ZERO, f"word {word.seq}: TP_ROUTE {record.tp_route}")
    return bench, values, counts, spacing


@cocotb.test()
async def test_queue_full_bypass(dut):
    bench, values, counts, _ = await queue_full(dut, BYPASS, FULL_FRAMES, 1502)
    bench.check(counts["turned_away"] > 0, "no word was turned away")
    await bench.finish()


@cocotb.test()
async def test_queue_full_stall(dut):
    bench, values, counts, spacing = await queue_full(dut, STALL, FULL_FRAMES, 1503)
    bench.check(counts["turned_away"] == 0 and values["TP_TURNED_AWAY"] == 0,
                f"stall profile: {counts['turned_away']} words turned away, TP_TURNED_AWAY {values['TP_TURNED_AWAY']}")
    # The correction stream sends a word every n cycles unless it waits. The frame banks absorb the wait of
    # a few frames, so it shows in the hard writes, not yet at the input.
    n = PROFILES[STALL].n
    bench.check(max(spacing) > n + n // 2,
                f"hard writes at most {max(spacing)} cycles apart, so the correction stream never waited")
    await bench.finish()


@cocotb.test()
async def test_bypass_route(dut):
    """MAX_LIST 1 with OVERLOAD bypass: words that meet a full engine queue go to the fallback while it has room."""
    fields = LIST_ONE.with_(overload=1, ext_en=1, beta=16)
    bench, checker = await start(dut, {0: fields})
    rng = np.random.default_rng(1504)
    flags = [True] * (ENGINE_FRAMES * fields.depth)
    kinds = stim.escalating_kinds(flags)
    stim.send_words(bench, 0, fields, stim.plan_words(fields, rng, kinds, fields.tp_eta), tag=0x400)
    await bench.drain(bound=20000)

    values = await counters(bench)
    counts = route_counts(bench, bench.model.words)
    fraction, gaps, _ = accept_figures(bench)
    log_counters(dut, "TP_BYPASS counters:", values)
    dut._log.info("TP_BYPASS fallback queue %s", bench.queue.summary())
    bench.queue.check()
    decoded = counts["engine"] + counts["fallback"]
    dut._log.info("TP_BYPASS %d escalations by outcome %s: %.3f taken by an engine or the fallback; input accept "
                  "fraction %.4f, %d cycles without a beat", len(flags), counts, decoded / len(flags), fraction, gaps)
    check_order(bench)
    for word in bench.model.words:
        record = record_of(bench, word)
        if by_fallback(record):
            bench.check(record.tp_route == ROUTE_BYPASS and record.list_size == 0 and record.passes == 0,
                        f"word {word.seq}: fallback record {record}, expected route 1 with LIST and PASSES 0")
        elif record.path == PATH_SOFT:
            bench.check(record.tp_route == 0, f"word {word.seq}: engine record with TP_ROUTE {record.tp_route}")
    bench.check(values["TP_TAKEN"] == counts["fallback"] and values["TP_TURNED_AWAY"] == counts["turned_away"],
                f"counters {values} for outcomes {counts}")
    bench.check(values["WORDS_ESCALATED"] == counts["engine"],
                f"WORDS_ESCALATED {values['WORDS_ESCALATED']}, {counts['engine']} engine records")
    bench.check(counts["fallback"] > 0, "no word took the bypass route, so the engine queue was never full")
    await bench.finish()
