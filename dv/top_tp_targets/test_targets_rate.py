"""Line-rate targets of the earlier releases on profiles with TP_ETA 4, with engine failures handed over."""

import cocotb
import numpy as np

import targets_stimulus as stim
from targets_bench import ACCEPT_TARGET, check_kinds, check_line_rate
from tp_bench import SlotCheck, counters, log_counters

from combine_bench import copy_beats, planted_copy, random_codewords
from erase_stimulus import FramePlan, reach
from model.profiles import ProfileFields
from model.top_model import beat_index, frame_beats
from sizes import scaled
from stimulus import planted
from tb import standard_setup, start_bench
from test_erase_line_rate import BURSTS
from traffic import random_frame

RS255 = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8)
# one word in 16 escalates, at list size 1 and cost 256
SOFT = RS255.with_(budget=256, max_list=1, stop_rule=0, overload=0, tp_eta=4)
ERASE = SOFT.with_(erase_en=1, erase_max=30)
ESCALATE_EVERY = 16

PLAIN_FRAMES = scaled(16, 4)
# copies per tag, each tag followed by a single copy whose last word is handed over
COPY_COUNTS = scaled((2, 3, 4, 2, 3, 4), (2, 3))
SOFT_FRAMES = scaled(32, 8)
ERASE_ROUNDS = scaled(3, 1)


def escalation_plan(frames, depth):
    return [i % ESCALATE_EVERY == ESCALATE_EVERY - 1 for i in range(frames * depth)]


def soft_words(fields, rng, kinds):
    """0 to t weak errors in a word for the hard path, the planned kind in an escalating one."""
    t = (fields.n - fields.k) // 2
    return [planted(fields, rng, weak=int(rng.integers(0, t + 1)))[1] if kind is None
            else stim.escalating_word(fields, rng, kind) for kind in kinds]


def send_frames(bench, fields, llrs):
    depth = fields.depth
    for start in range(0, len(llrs), depth):
        bench.send_beats(frame_beats(llrs[start:start + depth], tag=start // depth, profile=0))


async def run_soft_rate(dut, fields, label, seed):
    frames = SOFT_FRAMES
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    checker = SlotCheck(bench, lambda word: fields.tp_eta) if fields.ext_en else None
    rng = np.random.default_rng(seed)
    kinds = stim.plan_kinds(escalation_plan(frames, fields.depth))
    send_frames(bench, fields, soft_words(fields, rng, kinds))
    await bench.drain(bound=20000)

    check_kinds(dut, bench, kinds, label)
    check_line_rate(dut, bench, fields, frames, label)
    values = await counters(bench)
    log_counters(dut, f"{label} counters:", values)
    if checker is not None:
        dut._log.info("%s %d fallback extrinsic slots checked against tp_decode", label, len(checker.checked))
        released = sum(1 for kind in kinds if kind == stim.HANDOVER_OK)
        bench.check(len(checker.checked) == released,
                    f"{len(checker.checked)} fallback slots checked, {released} words planned for a fallback OK")
    await bench.finish()


@cocotb.test()
async def test_line_rate_255_223_depth8_tp(dut):
    """The release 1.0 line-rate shape with TP_ETA 4 (MAX_LIST 0, so a hard failure would take route 2)."""
    fields = RS255.with_(tp_eta=4)
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    for frame in range(PLAIN_FRAMES):
        bench.send_beats(random_frame(bench, 0, fields, tag=frame))
    await bench.drain(bound=3000)

    bench.check(not any(word.escalated for word in bench.model.words), "stimulus: a word escalates")
    check_line_rate(dut, bench, fields, PLAIN_FRAMES, "TP_LINE_RATE")
    # The correction stream's own rate is measured in its unit suite. Here a frame latency that moves by a
    # cycle gives single gaps of 256, so the spacing is a figure only.
    starts = [bench.writes[word.seq][0].w_cycles[0] for word in bench.model.words if bench.writes.get(word.seq)]
    gaps = [later - earlier for earlier, later in zip(starts, starts[1:])]
    dut._log.info("TP_LINE_RATE first W beats of consecutive words %d to %d cycles apart, mean %.2f (reported only)",
                  min(gaps), max(gaps), (starts[-1] - starts[0]) / (len(starts) - 1))
    await bench.finish()


@cocotb.test()
async def test_soft_line_rate_handover(dut):
    """One word in 16 escalating at list size 1 and cost 256, of which some the engine ends without a candidate
    and hands over to the fallback (route 3)."""
    await run_soft_rate(dut, SOFT, "TP_SOFT_HANDOVER", seed=2301)


@cocotb.test()
async def test_ext_line_rate_handover(dut):
    """The extrinsic line-rate shape (EXT_EN, BETA 32) with TP_ETA 4 and words handed over."""
    await run_soft_rate(dut, SOFT.with_(ext_en=1, beta=32), "TP_EXT_HANDOVER", seed=2302)


def erase_frames(fields, rng, rounds):
    """The lock-loss frames of the erasure line-rate test, repeated ``rounds`` times, with every 16th word
    escalating and ending as planned. A hand-over that the fallback cannot decode needs room for a second
    error beside the erasures, so it is planned only below 28 erasures."""
    plans, kinds, count = [], [], 0
    cycle = (stim.HANDOVER_OK, stim.ENGINE_OK, stim.HANDOVER_FAILED)
    for number, (start, length) in enumerate(BURSTS * rounds):
        plan = FramePlan(fields, rng)
        if start is not None:
            plan.erase_burst(start, length)
        for cw in range(fields.depth):
            f = len(plan.erased_symbols(cw))
            if (number * fields.depth + cw) % ESCALATE_EVERY == ESCALATE_EVERY - 1:
                # Under the erasure guard an engine or the fallback can release a word that the hard path
                # cannot only while f <= n - k - 5, so beats of a planned escalation lose their flag until then.
                while f > fields.n - fields.k - 5:
                    plan.flagged.discard(beat_index(fields.depth, cw, plan.erased_symbols(cw)[-1]))
                    f -= 1
                kind = cycle[count % len(cycle)]
                if kind == stim.HANDOVER_FAILED and f >= 28:
                    kind = stim.HANDOVER_OK
                count += 1
                stim.plant_kind(plan, cw, kind, reach(fields, f), rng)
                kinds.append(kind)
            else:
                plan.plant(cw, int(rng.integers(0, reach(fields, f) + 1)))
                kinds.append(None)
        plans.append(plan)
    return plans, kinds


async def run_erase_rate(dut, fields, label, seed):
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    checker = SlotCheck(bench, lambda word: fields.tp_eta) if fields.ext_en else None
    rng = np.random.default_rng(seed)
    plans, kinds = erase_frames(fields, rng, ERASE_ROUNDS)
    for number, plan in enumerate(plans):
        plan.send(bench, tag=number, index=0)
    await bench.drain(bound=20000)

    words = bench.model.words
    limited = sum(1 for w in words if w.record.erase_limit)
    at_top = sum(1 for w in words if w.record.erased == fields.erase_max)
    bench.check(limited >= 8 and at_top >= 8, f"stimulus: {limited} words over ERASE_MAX, {at_top} at it")
    dut._log.info("%s %d words over ERASE_MAX, %d at it", label, limited, at_top)
    check_kinds(dut, bench, kinds, label)
    check_line_rate(dut, bench, fields, len(plans), label)
    values = await counters(bench)
    log_counters(dut, f"{label} counters:", values)
    if checker is not None:
        dut._log.info("%s %d fallback extrinsic slots checked against tp_decode", label, len(checker.checked))
        released = sum(1 for kind in kinds if kind == stim.HANDOVER_OK)
        bench.check(len(checker.checked) == released,
                    f"{len(checker.checked)} fallback slots checked, {released} words planned for a fallback OK")
    await bench.finish()


@cocotb.test()
async def test_erase_line_rate_handover(dut):
    """The erasure line-rate shape (ERASE_MAX 30, lock-loss bursts) with TP_ETA 4 and words handed over."""
    await run_erase_rate(dut, ERASE, "TP_ERASE_HANDOVER", seed=2303)


@cocotb.test()
async def test_erase_line_rate_handover_extrinsic(dut):
    await run_erase_rate(dut, ERASE.with_(ext_en=1, beta=32), "TP_ERASE_EXT_HANDOVER", seed=2304)


@cocotb.test()
async def test_copies_line_rate_tp(dut):
    """Two to four copies per tag with a single copy after each, as in the combining store's rate cases, through
    the whole block on the one-in-16 profile with TP_ETA 4. The last word of every single copy is handed over
    to the fallback."""
    fields = SOFT
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    rng = np.random.default_rng(2305)
    t = (fields.n - fields.k) // 2
    kinds, tag, handovers = [], 0, (stim.HANDOVER_OK, stim.HANDOVER_FAILED)
    for number, count in enumerate(COPY_COUNTS):
        codewords = random_codewords(bench.rng, fields)
        for copy in range(count):
            bench.send_beats(copy_beats(planted_copy(bench.rng, fields, codewords), tag, copy, copy == count - 1, 0))
        kinds += [None] * fields.depth
        tag += 1
        single = [None] * (fields.depth - 1) + [handovers[number % len(handovers)]]
        llrs = [planted(fields, rng, weak=int(rng.integers(0, t + 1)))[1] if kind is None
                else stim.escalating_word(fields, rng, kind) for kind in single]
        bench.send_beats(frame_beats(llrs, tag=tag, profile=0))
        kinds += single
        tag += 1
    await bench.drain(bound=20000)

    bench.check(len(bench.model.words) == len(kinds), f"{len(bench.model.words)} words for {len(kinds)} planned")
    check_kinds(dut, bench, kinds, "TP_COPIES")
    cycles = bench.monitor.soft_cycles
    span = cycles[-1] - cycles[0] + 1
    fraction = len(cycles) / span
    dut._log.info("TP_COPIES accept fraction %.4f (%d beats in %d cycles, %d frames, target >= %.2f)", fraction,
                  len(cycles), span, sum(COPY_COUNTS) + len(COPY_COUNTS), ACCEPT_TARGET)
    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    values = await counters(bench)
    log_counters(dut, "TP_COPIES counters:", values)
    await bench.finish()
