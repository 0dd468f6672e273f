"""Soft-pass cycle limits at RS(255,223) on profiles with TP_ETA 4, timed at the engines inside the block."""

import cocotb
import numpy as np

import targets_stimulus as stim
from targets_bench import PASS_LIMITS, PassWatch, check_pass_limits
from tp_bench import counters, log_counters

from erase_stimulus import FramePlan, reach
from model import channel
from model import hard as hard_decoder
from model.profiles import ProfileFields
from model.test_pattern import ROUTE_ENGINE_FAILURE
from model.top_model import frame_beats
from sizes import FULL, scaled
from stimulus import faded
from tb import standard_setup, start_bench
from test_top_soft import RS40, run_rescue_with_fallback

# The engine suite's shapes: list size 1 at cost 256 and maximum list size 4 at cost 640, rule A
LIST_ONE = ProfileFields(poly=0x1D, fcr=1, n=255, k=223, depth=1, budget=256, max_list=1, stop_rule=0, overload=0,
                         tp_eta=4)
LIST_FOUR = LIST_ONE.with_(budget=640, max_list=4)
EBN0_DB = 5.5
FAILING_WORDS = scaled(2, 1)
RESCUED_WORDS = scaled(4, 2)
FADED_WORDS = scaled(3, 1)
# (erasures, errors) of each erasure word, past the hard decoder's reach
ERASURE_WORDS = scaled([(20, 7), (28, 3), (24, 5), (26, 4)], [(20, 7), (28, 3)])
HANDOVER_ERASURES = 24


def channel_words(rng, failing, rescued):
    """AWGN words at 5.5 dB with t + 1 or t + 2 symbol errors: ``failing`` that the engine ends without a
    candidate at both list sizes, then ``rescued`` that it decodes at both."""
    t = (LIST_ONE.n - LIST_ONE.k) // 2
    sigma = float(np.sqrt(1.0 / (2.0 * (LIST_ONE.k / LIST_ONE.n) * 10 ** (EBN0_DB / 10))))
    wanted = [False] * failing + [True] * rescued
    words = []
    for _ in range(20000):
        if len(words) == len(wanted):
            return words
        sent = np.asarray(stim.encode(LIST_ONE, [int(v) for v in rng.integers(0, 256, LIST_ONE.k)]))
        llrs = channel.awgn_llrs(sent, sigma, rng)
        if not t + 1 <= int(np.count_nonzero(hard_decoder.hard_decisions(llrs) != sent)) <= t + 2:
            continue
        kinds = [stim.kind_of(fields, llrs) for fields in (LIST_ONE, LIST_FOUR)]
        if None in kinds:
            continue
        rescued_both = all(kind == stim.ENGINE_OK for kind in kinds)
        handed_both = stim.ENGINE_OK not in kinds
        if (rescued_both or handed_both) and rescued_both == wanted[len(words)]:
            words.append(llrs)
    raise RuntimeError("no RS(255,223) channel words of the wanted kinds")


async def run_passes(dut, profiles, words, label):
    """Send every (profile index, LLRs) as a frame of its own, then time each engine word."""
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, profiles)
    watch = PassWatch(bench)
    for tag, (index, llrs) in enumerate(words):
        bench.send_beats(frame_beats([llrs], tag=tag, profile=index))
    await bench.drain(bound=20000)

    starts = watch.finish()
    for word in bench.model.words:
        bench.check(word.escalated, f"stimulus: word {word.seq} does not escalate")
    worst = check_pass_limits(dut, bench, starts, label)
    for max_list in {fields.max_list for fields in profiles.values()}:
        bench.check(max_list in worst, f"no word timed at max list size {max_list}")
    occupancy = [item["end"] for item in starts
                 if "word" in item and item["word"].profile.max_list == 1 and item["end"] is not None]
    dut._log.info("%s engine time per word at list size 1, start to done or hand-over: %s", label, occupancy)
    handed = [item["word"].seq for item in starts if item["handed"] and "word" in item]
    dut._log.info("%s words handed over to the fallback: %s", label, handed)
    values = await counters(bench)
    log_counters(dut, f"{label} counters:", values)
    await bench.finish()
    return starts


@cocotb.test()
async def test_soft_pass_cycles_rs255(dut):
    """The engine suite's pass limits with the extrinsic output on (BETA 64) and TP_ETA 4, each word at list
    size 1 and at maximum list size 4. A failing word is handed over to the fallback after its passes. Faded
    words at list size 1 (review case R-2) follow."""
    profiles = {0: LIST_ONE.with_(ext_en=1, beta=64), 1: LIST_FOUR.with_(ext_en=1, beta=64)}
    rng = np.random.default_rng(2311)
    words = []
    for llrs in channel_words(rng, FAILING_WORDS, RESCUED_WORDS):
        words += [(0, llrs), (1, llrs)]
    words += [(0, faded(LIST_ONE, rng, errors=20)[1]) for _ in range(FADED_WORDS)]
    starts = await run_passes(dut, profiles, words, "TP_PASS")
    handed = sum(1 for item in starts if item["handed"])
    assert handed == 2 * FAILING_WORDS, f"{handed} words handed over, {2 * FAILING_WORDS} planned"


@cocotb.test()
async def test_soft_pass_cycles_rs255_erasures(dut):
    """Words with 20 to 30 erased positions (lock-loss flags, ERASE_MAX 30) and errors past the hard decoder's
    reach, at list size 1 and maximum list size 4, with TP_ETA 4."""
    profiles = {index: fields.with_(erase_en=1, erase_max=30) for index, fields in ((0, LIST_ONE), (1, LIST_FOUR))}
    rng = np.random.default_rng(2312)
    bench_words = []
    for erasures, errors in ERASURE_WORDS:
        plan = FramePlan(profiles[0], rng)
        plan.erase_symbols(0, [int(s) for s in rng.choice(LIST_ONE.n, erasures, replace=False)])
        plan.plant(0, errors)
        bench_words.append(plan)
    # one the engine ends without a candidate at list size 1, handed over to the fallback
    plan = FramePlan(profiles[0], rng)
    plan.erase_symbols(0, [int(s) for s in rng.choice(LIST_ONE.n, HANDOVER_ERASURES, replace=False)])
    stim.plant_kind(plan, 0, stim.HANDOVER_OK, reach(LIST_ONE, HANDOVER_ERASURES), rng)
    bench_words.append(plan)
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, profiles)
    watch = PassWatch(bench)
    for number, plan in enumerate(bench_words):
        plan.send(bench, tag=2 * number, index=0)
        plan.send(bench, tag=2 * number + 1, index=1)
    await bench.drain(bound=20000)

    starts = watch.finish()
    for word in bench.model.words:
        bench.check(word.escalated and word.record.erased >= 20,
                    f"stimulus: word {word.seq} escalated {word.escalated} with {word.record.erased} erasures")
    worst = check_pass_limits(dut, bench, starts, "TP_PASS_ERASE")
    bench.check(set(worst) == set(PASS_LIMITS), f"words timed only at max list sizes {sorted(worst)}")
    handed = [item["word"].seq for item in starts if item["handed"] and "word" in item]
    dut._log.info("TP_PASS_ERASE words handed over to the fallback: %s", handed)
    bench.check(2 * len(ERASURE_WORDS) in handed, f"the word planned for a hand-over at list size 1 was not handed "
                f"over ({handed})")
    values = await counters(bench)
    log_counters(dut, "TP_PASS_ERASE counters:", values)
    await bench.finish()


# At the CI size use case 1 sends 168 words, whose two hard failures the engines rescue, so the run would
# reach neither the fallback nor the target's share. It runs at the full size alone.
@cocotb.test(skip=not FULL)
async def test_rescue_rs40_32_extrinsic_tp(dut):
    """Use case 1 with the extrinsic output on at BETA 64 and TP_ETA 4, maximum list size 4: one third of the
    hard failures rescued, every record, data slot and extrinsic slot against the model."""
    await run_rescue_with_fallback(dut, RS40.with_(tp_eta=4, ext_en=1, beta=64), {ROUTE_ENGINE_FAILURE},
                                   third_required=True)
