"""Soft path through the whole block: rescue, never a wrong word, line rate, faults.

These tests need a cbt_top with the soft engines and the escalation scheduler
wired in. Expected records and slots come from TopModel(soft_engines=True),
which runs the bit-exact soft pass model, and from galois and reedsolo.
"""

import math
import os
import time
from collections import Counter
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import soft_bench  # noqa: F401  (puts dv/top on the path)
from model import rescue_run
from model.hard import PATH_BYPASS, PATH_HARD, PATH_SOFT, STATUS_OK
from model.profiles import CompiledProfile, ProfileFields
from model.records import FLAG_SCREENED
from model.test_pattern import ROUTE_ENGINE_FAILURE, ROUTE_LIST_ZERO
from model.top_model import frame_beats
from sizes import scaled
from soft_bench import (GALOIS_COMPILE, WATCHDOG, escalated, reference_code, soft_path, start_soft_bench,
                        timed_out, wait_cycles)
from stimulus import faded, miscorrection, planted, reliability_metric
from tb import CONS_IDX, burst_message, standard_setup

# use case 1: RS(40,32) with x^8 + x^4 + x^3 + x^2 + 1 and fcr 1, as doc/soft_pass.rst, Measured rescue
RESCUE_WORDS = int(os.environ.get("CBT_RESCUE_WORDS", "480"))    # 4000 from make rescue-block
# Without CBT_RESCUE_WORDS, CI sends the first 168 of the 480 words, which hold
# the first two hard failures (words 128 and 160)
RESCUE_SENT = RESCUE_WORDS if "CBT_RESCUE_WORDS" in os.environ else scaled(RESCUE_WORDS, 168)
RESCUE_EBN0_DB = rescue_run.EBN0_DB                                # model hard failures about 2%
RESCUE_SEED = rescue_run.SEED
RS40 = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=8, budget=640, max_list=4, stop_rule=0, overload=0)
# CBT_RESCUE_BETA turns the extrinsic output on for the rescue profile at that BETA
RESCUE_BETA = os.environ.get("CBT_RESCUE_BETA", "")
RS255 = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256, max_list=1, stop_rule=0, overload=0)

# Escalation resources of the design (dv/unit/sched): 2 engines, a queue of 8,
# and 16 retention slots, so a burst of escalations fills the queue
ENGINES = 2
QUEUE_DEPTH = 8


def reference(fields):
    return reference_code(fields.poly, fields.fcr, fields.n, fields.k)


def zero_syndromes(rs, gf, word, n):
    return not rs.detect(gf(np.concatenate([np.zeros(255 - n, dtype=np.int64), np.asarray(word, dtype=np.int64)])))


def released_word(word):
    """Full n symbols of the model's released word."""
    return list(word.soft.word) if word.outcome == "soft" else list(word.result.word)


def send_words(bench, index, fields, llrs, tag=0):
    depth = fields.depth
    for start in range(0, len(llrs), depth):
        bench.send_beats(frame_beats(llrs[start:start + depth], tag=(tag + start // depth) & 0xFFFF, profile=index))


def stalled_cycles(bench, start_beat=0):
    """Cycles without an accepted beat between the accepted beats from ``start_beat`` on."""
    cycles = bench.monitor.soft_cycles[start_beat:]
    return (cycles[-1] - cycles[0] + 1) - len(cycles) if cycles else 0


async def configure(bench, profiles, ring_log2=6, screen=None, watchdog=None):
    """Output, WATCHDOG and profiles after a reset, without a second consumer."""
    await bench.setup_output(ring_log2, screen)
    if watchdog is not None:
        await bench.write(WATCHDOG, watchdog)
    for index, fields in profiles.items():
        await bench.program_profile(index, fields)
    await bench.enable(soft=True)


async def run_rescue(dut, fields, third_required):
    if RESCUE_BETA:
        fields = fields.with_(ext_en=1, beta=int(RESCUE_BETA, 0))
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {1: fields})
    words = math.ceil(RESCUE_WORDS / fields.depth) * fields.depth
    # galois encoder, BPSK over AWGN, 6-bit LLRs at 0.5 nat per LSB (soft_pass.rst, LLR scale)
    _, _, codewords, llrs = rescue_run.make_words(words, RESCUE_EBN0_DB, RESCUE_SEED, compile=GALOIS_COMPILE)
    words = math.ceil(RESCUE_SENT / fields.depth) * fields.depth
    send_words(bench, 1, fields, list(llrs[:words]))
    await bench.drain(bound=20000)

    failures = escalated(bench)
    rescued = [w for w in failures if w.record.status == STATUS_OK
               and released_word(w) == [int(v) for v in codewords[w.seq]]]
    wrong = [w for w in failures if w.record.status == STATUS_OK and w not in rescued]
    share = len(rescued) / len(failures) if failures else 0.0
    dut._log.info("RESCUE max list %d: %d words, hard failures %d (%.2f%%), rescued %d (%.1f%%), "
                  "released wrong %d, list sizes %s", fields.max_list, words, len(failures),
                  100.0 * len(failures) / words, len(rescued), 100.0 * share, len(wrong),
                  sorted({w.record.list_size for w in failures}))
    if fields.ext_en:
        dut._log.info("RESCUE extrinsic at BETA %d: %d records with EXT_VALID, %d extrinsic slots checked",
                      fields.beta, sum(1 for record in bench.records if record.ext_valid), bench.ext_checked)
    seen = [w for w in failures if getattr(w, "seen", None) is not None]
    bench.check(len(seen) == len(failures), "an escalated word has no record")
    bench.check(all(w.seen.path == w.record.path and w.seen.list_size == w.record.list_size for w in seen),
                "status, path or list size of an escalated word differs from the model")
    bench.check(failures, "no hard failure in the run")
    if third_required:
        bench.check(3 * len(rescued) >= len(failures), f"rescued {len(rescued)} of {len(failures)}, target a third")
    if words >= 2000:
        bench.check(0.01 <= len(failures) / words <= 0.04, "hard failure rate is not about 2%")
    await bench.finish()


@cocotb.test()
async def test_rescue_rs40_32(dut):
    await run_rescue(dut, RS40, third_required=True)


@cocotb.test()
async def test_rescue_rs40_32_list_size_1(dut):
    """Use case 1 at list size 1: every word equal to the model, the fraction reported.
    The one-third target applies to the full engine, so it is not asserted here."""
    await run_rescue(dut, RS40.with_(max_list=1), third_required=False)


def release_class(record):
    """Where a record says its word was decided: hard, bypass, engine, or fallback route N."""
    if record.tp_route:
        return f"fallback route {record.tp_route}"
    return {PATH_HARD: "hard", PATH_SOFT: "engine", PATH_BYPASS: "bypass"}.get(record.path, "none")


async def run_rescue_with_fallback(dut, fields, routes, third_required):
    """Use case 1 on a profile with TP_ETA set, every record and slot against the model.

    Rescued and wrong words are counted from the bus alone: a record with
    STATUS OK whose last data write is, or is not, the message sent.
    """
    if RESCUE_BETA:
        fields = fields.with_(ext_en=1, beta=int(RESCUE_BETA, 0))
    started = time.monotonic()
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {1: fields})
    _, _, codewords, llrs = rescue_run.make_words(math.ceil(RESCUE_WORDS / fields.depth) * fields.depth,
                                                  RESCUE_EBN0_DB, RESCUE_SEED, compile=GALOIS_COMPILE)
    words = math.ceil(RESCUE_SENT / fields.depth) * fields.depth
    send_words(bench, 1, fields, list(llrs[:words]))
    await bench.drain(bound=20000)

    # from the bus
    released, rescued, wrong = Counter(), Counter(), Counter()
    for seq, record in enumerate(bench.records[:words]):
        if record.status != STATUS_OK:
            continue
        writes = bench.writes.get(seq, [])
        slot = burst_message(writes[-1], fields.k) if writes else None
        where = release_class(record)
        released[where] += 1
        if slot != [int(v) for v in codewords[seq][:fields.k]]:
            wrong[where] += 1
    failures = escalated(bench)
    taken = Counter()
    for w in failures:
        record = bench.records[w.seq] if w.seq < len(bench.records) else None
        if record is None:
            continue
        where = release_class(record)
        if record.status == STATUS_OK:
            slot = burst_message(bench.writes[w.seq][-1], fields.k) if bench.writes.get(w.seq) else None
            if slot == [int(v) for v in codewords[w.seq][:fields.k]]:
                rescued[where] += 1
        if record.tp_route:
            taken[w.tp.outcome] += 1
    total = sum(rescued.values())
    share = total / len(failures) if failures else 0.0
    dut._log.info("RESCUE_TP max list %d, TP_ETA %d: %d words, hard failures %d (%.2f%%), rescued %d (%.1f%%) "
                  "by %s, released wrong %d (%s), fallback outcomes %s, TP_FOUND %s, %.0f s",
                  fields.max_list, fields.tp_eta, words, len(failures), 100.0 * len(failures) / words, total,
                  100.0 * share, dict(sorted(rescued.items())), sum(wrong.values()), dict(sorted(released.items())),
                  dict(sorted(taken.items())),
                  dict(sorted(Counter(w.record.tp_found for w in failures if w.record.tp_route).items())),
                  time.monotonic() - started)
    if fields.ext_en:
        dut._log.info("RESCUE_TP extrinsic at BETA %d: %d records with EXT_VALID, %d extrinsic slots checked",
                      fields.beta, sum(1 for record in bench.records if record.ext_valid), bench.ext_checked)

    seen = [w for w in failures if getattr(w, "seen", None) is not None]
    bench.check(len(seen) == len(failures), "an escalated word has no record")
    bench.check(all(w.seen.path == w.record.path and w.seen.list_size == w.record.list_size
                    and w.seen.tp_route == w.record.tp_route for w in seen),
                "path, list size or route of an escalated word differs from the model")
    bench.check(all(w.seen.tp_route in routes or (w.seen.path == PATH_SOFT and w.seen.status == STATUS_OK)
                    for w in seen), f"an escalated word ended outside the fallback routes {sorted(routes)} "
                "without an engine's OK")
    bench.check(not wrong, f"released wrong: {dict(wrong)}")
    bench.check(failures, "no hard failure in the run")
    if third_required:
        bench.check(3 * total >= len(failures), f"rescued {total} of {len(failures)}, target a third")
    if words >= 2000:
        bench.check(0.01 <= len(failures) / words <= 0.04, "hard failure rate is not about 2%")
    await bench.finish()


@cocotb.test()
async def test_rescue_rs40_32_fallback_only(dut):
    """Use case 1 at list size 0 with TP_ETA 4, so every escalation goes to the fallback. Figure only,
    since the one-third target belongs to the engines."""
    await run_rescue_with_fallback(dut, RS40.with_(max_list=0, tp_eta=4), {ROUTE_LIST_ZERO}, third_required=False)


@cocotb.test()
async def test_rescue_rs40_32_engines_then_fallback(dut):
    """Use case 1 at maximum list size 4 with TP_ETA 4: a word that the engines end without a candidate
    goes to the fallback."""
    await run_rescue_with_fallback(dut, RS40.with_(tp_eta=4), {ROUTE_ENGINE_FAILURE}, third_required=True)


@cocotb.test()
async def test_rescue_rs40_32_lock_loss(dut):
    """Use case 1 with lock-loss bursts on an ERASE_EN profile, every record and slot against the model.

    The figure is the count of words that the hard path decodes with the flags
    and that the model's hard decoder fails on without them (the same LLRs on a
    profile without ERASE_EN). No target is asserted on it or on the rescue.
    """
    fields = RS40.with_(erase_en=1, erase_max=rescue_run.ERASE_MAX)
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {1: fields})
    bench.check(bench.model.screen_threshold == rescue_run.SCREEN_THR, "SCREEN_THR differs from the figure's")
    _, _, codewords, sent, flagged, erased = rescue_run.make_lock_loss_words(RESCUE_WORDS, RESCUE_EBN0_DB,
                                                                             RESCUE_SEED, compile=GALOIS_COMPILE)
    depth = fields.depth
    frames = math.ceil(RESCUE_SENT / depth)
    codewords, sent, erased = (array[:frames * depth] for array in (codewords, sent, erased))
    flagged = flagged[:frames]
    for frame, beats in enumerate(flagged):
        bench.send_beats(frame_beats(list(sent[frame * depth:(frame + 1) * depth]), tag=frame & 0xFFFF, profile=1,
                                     erase=beats))
    await bench.drain(bound=20000)

    words = len(codewords)
    _, correct_without = rescue_run.hard_outcomes(CompiledProfile(RS40), codewords, sent)
    seen = [w for w in bench.model.words if getattr(w, "seen", None) is not None]
    bench.check(len(seen) == words, f"{len(seen)} records for {words} words")
    correct_with = np.zeros(words, dtype=bool)
    for w in seen:
        correct_with[w.seq] = (w.seen.status == STATUS_OK and w.seen.path == PATH_HARD
                               and released_word(w) == [int(v) for v in codewords[w.seq]])
    gained = int((correct_with & ~correct_without).sum())
    lost = int((correct_without & ~correct_with).sum())
    over = sum(1 for w in seen if w.seen.erase_limit)
    within = sum(1 for w in seen if w.seen.erased and not w.seen.erase_limit)
    failures = escalated(bench)
    rescued = [w for w in failures if w.record.status == STATUS_OK
               and released_word(w) == [int(v) for v in codewords[w.seq]]]
    wrong = [w for w in failures if w.record.status == STATUS_OK and w not in rescued]
    dut._log.info("RESCUE_LOCK_LOSS %d words, %d of %d frames with a lock loss, %d words erased within ERASE_MAX "
                  "%d and %d over it", words, sum(1 for beats in flagged if beats), len(flagged), within,
                  rescue_run.ERASE_MAX, over)
    dut._log.info("RESCUE_LOCK_LOSS hard path correct on %d words with the flags, %d without; decoded with the "
                  "flags and not without %d, without the flags and not with %d", int(correct_with.sum()),
                  int(correct_without.sum()), gained, lost)
    dut._log.info("RESCUE_LOCK_LOSS escalated %d, rescued %d, released wrong %d", len(failures), len(rescued),
                  len(wrong))
    bench.check(all(w.seen.erased == int(erased[w.seq].sum()) for w in seen), "ERASED differs from the flagged beats")
    bench.check(within > 0 and over > 0, "the bursts put no word within ERASE_MAX or none over it")
    bench.check(all(getattr(w, "seen", None) is not None and w.seen.path == w.record.path
                    and w.seen.list_size == w.record.list_size for w in failures),
                "status, path or list size of an escalated word differs from the model")
    await bench.finish()


@cocotb.test()
async def test_never_pass_wrong_word(dut):
    fields = ProfileFields(poly=0x2B, fcr=5, n=40, k=32, depth=4, budget=640, max_list=4, stop_rule=0)
    bench = await start_soft_bench(dut, soft_pause=0.1, stall=0.05)
    await standard_setup(bench, {2: fields})
    rs, gf = reference(fields)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2
    # Every error count goes in once instead of at random: each split of t + 1
    # to 2t errors with one or two on reliable positions, and each weak count twice
    splits = [(total, reliable) for total in range(t + 1, 2 * t + 1) for reliable in (1, 2)]
    weak_counts = list(range(t + 1, 2 * t + 1)) * 2
    sent, others, kinds, llrs = [], [], [], []
    for i in range(3 * len(splits)):
        kind = ("reliable", "miscorrection", "weak")[i % 3]
        other = None
        if kind == "reliable":
            total, reliable = splits[i // 3]
            codeword, llr = planted(fields, rng, weak=total - reliable, reliable=reliable)
        elif kind == "miscorrection":
            codeword, other, llr = miscorrection(fields, rng)
        else:
            codeword, llr = planted(fields, rng, weak=weak_counts[i // 3])
        sent.append(codeword)
        others.append(other)
        kinds.append(kind)
        llrs.append(llr)
    send_words(bench, 2, fields, llrs, tag=0x200)
    await bench.drain(bound=20000)

    ok = wrong = 0
    for word, codeword, other, kind, llr in zip(bench.model.words, sent, others, kinds, llrs):
        record = word.record
        if record.status == STATUS_OK:
            ok += 1
            released = released_word(word)
            bench.check(zero_syndromes(rs, gf, released, fields.n), f"word {word.seq}: released word is no codeword")
            bench.check(list(word.slot) == released[:fields.k], f"word {word.seq}: slot is not the released message")
            if soft_path(word):
                # the model's maximum-reliability candidate over every pass
                metrics = [reliability_metric(llr, c) for entry in word.soft.trace for c in entry.candidates]
                bench.check(reliability_metric(llr, released) == min(metrics),
                            f"word {word.seq}: released word is not the most reliable candidate")
            # no decoder can call a word wrong that is more reliable than the one sent
            bench.check(reliability_metric(llr, released) <= reliability_metric(llr, codeword),
                        f"word {word.seq}: released a word less reliable than the one sent")
            wrong += released != list(codeword)
        if kind == "miscorrection":
            bench.check(bool(record.flags & FLAG_SCREENED) and word.escalated and soft_path(word),
                        f"word {word.seq}: planted miscorrection not escalated by the screen ({record})")
            bench.check(word.writes[0] == other[:fields.k], f"word {word.seq}: hard write is not the miscorrection")
            bench.check(record.status != STATUS_OK or released_word(word) != other,
                        f"word {word.seq}: miscorrection released")
    dut._log.info("NEVER_WRONG %d words, %d OK, %d OK and not the word sent, %d escalated",
                  len(bench.model.words), ok, wrong, len(escalated(bench)))
    bench.check(len(escalated(bench)) >= 16, "too few escalations")
    await bench.finish()


def line_rate_words(fields, rng, escalate):
    """LLRs of one word per flag: t + 1 weak errors when it escalates, 0 to t otherwise."""
    t = (fields.n - fields.k) // 2
    out = []
    for flag in escalate:
        errors = t + 1 if flag else int(rng.integers(0, t + 1))
        out.append(planted(fields, rng, weak=errors)[1])
    return out


@cocotb.test()
async def test_line_rate_with_escalations(dut):
    fields = RS255
    bench = await start_soft_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    frames = 8
    words = frames * fields.depth

    # one word in every 16 escalates, at list size 1 and cost 256
    plan = [i % 16 == 15 for i in range(words)]
    send_words(bench, 0, fields, line_rate_words(fields, rng, plan))
    await bench.drain(bound=20000)
    bench.check([w.escalated for w in bench.model.words] == plan, "model escalations differ from the plan")
    bench.check(all(w.record.list_size == 1 for w in escalated(bench)), "an escalated word is not at list size 1")
    after_first = stalled_cycles(bench, fields.n * fields.depth)
    dut._log.info("LINE_RATE_ESC fixed placement: %d beats, %d cycles without a beat after the first frame",
                  len(bench.monitor.soft_cycles), after_first)
    bench.check(after_first == 0, f"tready dropped for {after_first} cycles after the first frame")

    # random placement, reported as a figure
    start = len(bench.monitor.soft_cycles)
    plan = [bool(rng.random() < 1 / 16) for _ in range(words)]
    # The first 2 of its 8 frames in CI. Nothing is asserted on this part.
    plan = plan[:scaled(words, 2 * fields.depth)]
    send_words(bench, 0, fields, line_rate_words(fields, rng, plan), tag=frames)
    await bench.drain(bound=20000)
    cycles = bench.monitor.soft_cycles[start:]
    span = cycles[-1] - cycles[0] + 1
    dut._log.info("LINE_RATE_ESC random placement: %d escalating words of %d, accept fraction %.4f "
                  "(%d beats in %d cycles)", sum(plan), len(plan), len(cycles) / span, len(cycles), span)
    await bench.finish()


@cocotb.test()
async def test_faded_word_pass_time(dut):
    # The per-pass cycle count is internal; the engine's unit suite (dv/unit/engine)
    # measures it. Here WATCHDOG is 4,000, so a pass over 4,000 cycles would show
    # as a timeout flag, which the model does not expect.
    fields = RS255.with_(depth=1)
    bench = await start_soft_bench(dut)
    await bench.write(WATCHDOG, 4000)
    await standard_setup(bench, {4: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    llrs = [faded(fields, rng, errors=20)[1] for _ in range(3)]
    send_words(bench, 4, fields, llrs, tag=0x400)
    await bench.drain(bound=20000)
    for word in bench.model.words:
        bench.check(word.escalated and soft_path(word) and not timed_out(word), f"model: word {word.seq} {word.record}")
        if word.soft is not None:
            entry = word.soft.trace[0]
            bench.check(word.soft.passes == 1 and entry.constraints <= 33,
                        f"model: word {word.seq} takes {word.soft.passes} passes, K = {entry.constraints}")
        issued = bench.record_cycles.get(word.seq)
        bench.check(issued is not None, f"word {word.seq}: no record")
        if issued is not None:
            dut._log.info("FADED word %d: last beat to record %d cycles", word.seq,
                          issued - bench.monitor.soft_cycles[word.last_beat])
    await bench.finish()


# DR-1 window: 64 ring entries, released 16 records at a time once every record
# of the window is answered
RING_LOG2 = 6
RELEASE_STEP = 16


@dataclass
class Closure:
    cons: int
    closed: int
    input_waiting: bool
    stalled: int = 0
    release: int = 0


def answered_records(bench):
    return sum(1 for burst in bench.record_bursts if burst.b_cycle >= 0)


def window_depth(bench):
    """Most records and most data slots issued ahead of CONS_IDX at their AW handshake."""
    records = max((seq + 1 - burst.cons_at_issue for seq, burst in enumerate(bench.record_bursts)), default=0)
    data = max((burst.seq + 1 - burst.cons_at_issue for burst in bench.data_bursts), default=0)
    return records, data


async def stalled_input(bench, cycles):
    """Cycles out of the next ``cycles`` with tvalid high and tready low on the soft input."""
    dut = bench.dut
    stalled = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        if int(dut.s_axis_soft_tvalid.value) and not int(dut.s_axis_soft_tready.value):
            stalled += 1
    return stalled


async def slow_consumer(bench, words, hold):
    """Hold CONS_IDX until every record of the window is answered, keep the full window
    closed for ``hold`` cycles, then release RELEASE_STEP records."""
    size = 1 << RING_LOG2
    closures = []
    cons = 0
    while cons < words:
        target = min(cons + size, words)
        await bench.wait_for(lambda: answered_records(bench) >= target, f"records {cons} to {target - 1}",
                             bound=20000)
        outstanding = len(bench.record_bursts) - bench.cons_idx
        bench.check(outstanding <= size, f"{outstanding} records ahead of CONS_IDX")
        if target < words:
            closure = Closure(cons, bench.cycle, input_waiting=not bench.soft.empty() or bench.soft.active)
            closure.stalled = await stalled_input(bench, hold)
            closure.release = bench.cycle
            closures.append(closure)
            cons += RELEASE_STEP
        else:
            cons = words
        await bench.write(CONS_IDX, cons)
    return closures


def held_words(bench, closure):
    """Escalated words past the closed window whose last beat the input took before the release."""
    cycles = bench.monitor.soft_cycles
    return [w for w in bench.model.words[closure.cons + (1 << RING_LOG2):]
            if w.escalated and 0 <= w.last_beat < len(cycles) and cycles[w.last_beat] < closure.release]


def in_flight(bench, closure):
    """Escalated words of the closed window whose engine write was issued after the hard write
    of the window's last word, when no further word could enter."""
    size = 1 << RING_LOG2
    last = bench.writes.get(closure.cons + size - 1, [])
    if not last:
        return []
    return [w for w in bench.model.words[closure.cons:closure.cons + size]
            if w.escalated and len(bench.writes.get(w.seq, [])) == 2
            and bench.writes[w.seq][1].aw_cycle > last[0].aw_cycle]


@cocotb.test()
async def test_slow_consumer_screened_escalations(dut):
    # DR-1 under a closed 64-entry window. Every fourth word is a planted
    # miscorrection, so its hard write and the engine's write differ and only hard
    # then soft leaves the soft result in the slot. The consumer holds CONS_IDX
    # until all 64 records of the window are answered, keeps it there, then
    # releases 16. Words past the window do not enter decoding, so the escalated
    # ones whose data the input already took wait with both writes until the
    # release. Escalations in the window are still in flight when its last word
    # enters.
    fields = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=8, budget=300, max_list=2, stop_rule=0)
    size = 1 << RING_LOG2
    bench = await start_soft_bench(dut, stall=0.1)
    await standard_setup(bench, {1: fields}, ring_log2=RING_LOG2, consumer=False)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2
    # The window's 64 words, eight small frames of the frame buffer and the
    # hard path's words must all be taken before the input backs up, so CI
    # sends 160 words with 40 screened and make regress 224 with 56
    words = scaled(224, 160)
    llrs, others = [], []
    for i in range(words):
        if i % 4 == 3:
            _, other, llr = miscorrection(fields, rng)
        else:
            other, llr = None, planted(fields, rng, weak=int(rng.integers(0, t + 1)))[1]
        llrs.append(llr)
        others.append(other)
    send_words(bench, 1, fields, llrs, tag=0x300)

    # An engine takes about 1,250 cycles from hard write to soft write here, so a
    # word that entered past the window would have both writes waiting by the release
    hold = 2500
    closures = await slow_consumer(bench, words, hold)
    await bench.drain(bound=20000)

    screened = [w for w in escalated(bench) if w.record.flags & FLAG_SCREENED]
    record_depth, data_depth = window_depth(bench)
    held = {c.cons: held_words(bench, c) for c in closures}
    flight = {c.cons: in_flight(bench, c) for c in closures}
    stalled = sum(c.stalled for c in closures)
    dut._log.info("SLOW_CONSUMER %d words, %d screened escalations, %d closures of %d cycles, at most %d records "
                  "and %d data slots ahead of CONS_IDX, input held for %d closed cycles, %d escalated words held "
                  "past the window, %d in flight when it closed", words, len(screened), len(closures), hold,
                  record_depth, data_depth, stalled, sum(map(len, held.values())), sum(map(len, flight.values())))
    for c in closures:
        dut._log.info("SLOW_CONSUMER CONS_IDX %d closed at cycle %d: input held %d cycles, held %s, in flight %s",
                      c.cons, c.closed, c.stalled, [w.seq for w in held[c.cons]], [w.seq for w in flight[c.cons]])

    bench.check(len(screened) >= 20, f"only {len(screened)} screened escalations")
    bench.check(stalled > 0, "the window never backed up the input")
    bench.check(record_depth == size and data_depth == size,
                f"at most {record_depth} records and {data_depth} data slots ahead of CONS_IDX, "
                "the window never closed")
    for word in screened:
        bench.check(len(bench.writes.get(word.seq, [])) == 2, f"word {word.seq}: not written twice")
    for c in closures:
        # every word of the window is answered, so only the window holds the input
        bench.check(c.stalled > 0 or not c.input_waiting, f"CONS_IDX {c.cons}: input never held by the closed window")
        bench.check(held[c.cons], f"CONS_IDX {c.cons}: no escalated word held past the closed window")
        bench.check(flight[c.cons], f"CONS_IDX {c.cons}: no escalation in flight when the window closed")
        bench.check(any(w.record.status == STATUS_OK and soft_path(w) for w in held[c.cons]),
                    f"CONS_IDX {c.cons}: no held word released OK on the soft path")
        for word in held[c.cons]:
            writes = bench.writes.get(word.seq, [])
            if len(writes) != 2:
                continue
            bench.check(writes[0].aw_cycle >= c.release,
                        f"word {word.seq}: hard write at cycle {writes[0].aw_cycle}, the window opened at {c.release}")
            contents = [burst_message(b, fields.k) for b in writes]
            if others[word.seq] is not None:
                bench.check(contents[0] == others[word.seq][:fields.k] and contents[1] == list(word.slot)
                            and contents[0] != contents[1],
                            f"word {word.seq}: writes {[bytes(m).hex() for m in contents]}, expected the "
                            f"miscorrection then {bytes(word.slot).hex()}")
    await bench.finish()


@cocotb.test()
async def test_soft_engine_faults(dut):
    bench = await start_soft_bench(dut)
    bench.consumer = cocotb.start_soon(bench.run_consumer())
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    t40 = 4
    t255 = 16

    # watchdog expiry: a WATCHDOG of 8 cycles ends every pass
    await configure(bench, {5: RS40}, watchdog=8)
    bench.model.on_escalate = lambda word: "timeout"
    plan = [i % 2 == 0 for i in range(16)]
    send_words(bench, 5, RS40, [planted(RS40, rng, weak=t40 + 2 if flag else t40)[1] for flag in plan])
    await bench.drain(bound=20000)
    bench.check([w.escalated for w in bench.model.words] == plan, "model escalations differ from the plan")
    bench.check(bench.timed_out == [w.seq for w in escalated(bench)], "not every escalation timed out")
    dut._log.info("FAULTS watchdog: %d timeouts", len(bench.timed_out))
    await bench.finish()
    bench.errors = []

    # overload with the bypass policy: 32 escalations back to back fill the queue
    await bench.reset()
    bench.model.on_escalate = None
    bypass = RS255.with_(budget=640, max_list=4, overload=1)
    await configure(bench, {6: bypass})
    # CI sends the first 16 of the 32, drawn in full so that the later phases see the same words
    llrs = [planted(bypass, rng, weak=t255 + 1 + int(rng.integers(0, 4)))[1] for _ in range(32)][:scaled(32, 16)]
    bench.bypass_admissible = set(range(len(llrs)))
    send_words(bench, 6, bypass, llrs, tag=0x600)
    await bench.drain(bound=40000)
    dut._log.info("FAULTS bypass: %d of %d escalations bypassed", len(bench.bypassed), len(escalated(bench)))
    bench.check(len(escalated(bench)) == len(llrs), "model: not every word escalates")
    bench.check(len(bench.bypassed) >= 1, f"no bypass with {ENGINES} engines and a queue of {QUEUE_DEPTH}")
    await bench.finish()
    bench.errors = []

    # overload with the stall policy: no bypass, every soft result as the model, the input backs up
    await bench.reset()
    stall = bypass.with_(overload=0)
    await configure(bench, {7: stall})
    # The queue, both engines, the correction stream, eight hard slots and two
    # frames in the frame buffer hold about 35 words, so 48 back the input up.
    # CI sends the first 40, five frames, drawn in full for the reset phase.
    llrs = [planted(stall, rng, weak=t255 + 1 + int(rng.integers(0, 4)))[1] for _ in range(48)][:scaled(48, 40)]
    start = len(bench.monitor.soft_cycles)
    send_words(bench, 7, stall, llrs, tag=0x700)
    await bench.drain(bound=40000)
    held = stalled_cycles(bench, start)
    dut._log.info("FAULTS stall: input held for %d cycles", held)
    bench.check(all(soft_path(w) for w in escalated(bench)), "an escalation left the soft path")
    bench.check(held > 0, "the stall policy never held the input")
    await bench.finish()
    bench.errors = []

    # reset while both engines are busy, then clean traffic
    await bench.reset()
    await configure(bench, {7: stall})
    llrs = [planted(stall, rng, weak=t255 + 2)[1] for _ in range(8)]
    send_words(bench, 7, stall, llrs, tag=0x710)
    # both engines hold a word once the hard writes of two escalations are answered
    # and the first record is not out
    await bench.wait_for(lambda: sum(1 for b in bench.data_bursts if b.b_cycle >= 0) >= 3, "three hard writes",
                         bound=20000)
    await wait_cycles(bench, 100)
    busy = len(bench.records) == 0
    dut._log.info("FAULTS reset with %d data writes and %d records out", len(bench.data_bursts), len(bench.records))
    bench.check(busy, "a record came out before the reset, the engines may not both be busy")
    await bench.reset()
    await configure(bench, {7: stall, 5: RS40})
    plan = [i % 4 == 3 for i in range(16)]
    send_words(bench, 5, RS40, [planted(RS40, rng, weak=t40 + 2 if flag else t40)[1] for flag in plan], tag=0x720)
    send_words(bench, 7, stall, [planted(stall, rng, weak=int(rng.integers(0, t255 + 1)))[1] for _ in range(8)],
               tag=0x730)
    await bench.drain(bound=20000)
    bench.check(len(bench.model.words) == 24 and len(escalated(bench)) == 4, "model: traffic after reset")
    await bench.finish()
