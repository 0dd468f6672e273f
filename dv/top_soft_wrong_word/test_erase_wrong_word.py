"""X-1: words at ERASE_MAX and one over it with zero to two unflagged wrong symbols, never a wrong word OK."""

import sys
from pathlib import Path

import cocotb
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_soft"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_erase"))

import soft_bench  # noqa: E402,F401  (puts dv/top on the path)
from erase_stimulus import (beyond_guard_engine_word, beyond_guard_fallback_word, guard_limit_word,  # noqa: E402
                            informative_distance, late_lock_frame, released)
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK  # noqa: E402
from model.profiles import ProfileFields  # noqa: E402
from model.test_pattern import ROUTE_LIST_ZERO  # noqa: E402
from model.records import Record  # noqa: E402
from model.top_model import frame_beats  # noqa: E402
from sizes import FULL  # noqa: E402
from soft_bench import start_soft_bench  # noqa: E402
from stimulus import reliability_metric  # noqa: E402
from tb import RING_BASE, SLOT_BASE, burst_message, standard_setup  # noqa: E402

RULE_A = ProfileFields(poly=0x2B, fcr=5, n=40, k=32, depth=4, budget=640, max_list=4, stop_rule=0, overload=0,
                       erase_en=1, erase_max=6)
RULE_B = RULE_A.with_(stop_rule=1)
PROFILES = {2: RULE_A, 3: RULE_B}


async def run_wrong_words(dut, cases, repeats, chosen=None):
    """Every repeat is drawn, and only those in ``chosen`` are sent when it is given."""
    bench = await start_soft_bench(dut, soft_pause=0.1, stall=0.05)
    await standard_setup(bench, PROFILES)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    sent = []
    for number in range(repeats):
        for f, wrong in cases:
            index = 2 + number % 2
            fields = PROFILES[index]
            plan, _ = late_lock_frame(fields, rng, f, wrong, (20, 31)[number // 2 % 2])
            if chosen is not None and number not in chosen:
                continue
            plan.send(bench, tag=len(sent), index=index)
            sent += [(f, wrong, c, llrs) for c, llrs in zip(plan.codewords, plan.llrs)]
    await bench.drain(bound=40000)

    wrong_ok = []
    for word, (f, wrong, codeword, llrs) in zip(bench.model.words, sent):
        record = word.record
        bench.check(record.erased == f, f"stimulus: word {word.seq} erased {record.erased}, planned {f}")
        if word.profile.erase_en and f > word.profile.erase_max:
            bench.check((record.status, record.path, record.erase_limit) == (STATUS_FAILED, PATH_HARD, 1)
                        and not word.escalated, f"model: word {word.seq} over the limit: {record}")
        if f == word.profile.nk - 2 and record.status != STATUS_OK:
            bench.check((record.path, record.erase_limit) == (PATH_HARD, 0) and not word.escalated,
                        f"model: word {word.seq} at f = n - k - 2 left the hard path: {record}")
        if record.status == STATUS_OK and released(word) != list(codeword):
            wrong_ok.append(word.seq)
            # no decoder can call a word wrong that is more reliable than the one sent
            bench.check(reliability_metric(word.llrs, released(word)) <= reliability_metric(word.llrs, codeword),
                        f"word {word.seq}: released a word less reliable than the one sent")
    summary = {}
    for word, (f, wrong, _, _) in zip(bench.model.words, sent):
        key = (f, wrong, word.record.status, word.record.path)
        summary[key] = summary.get(key, 0) + 1
    dut._log.info("ERASE_WRONG_WORD (f, wrong, status, path): count %s; wrong words released OK %s",
                  sorted(summary.items()), wrong_ok)
    bench.check(not wrong_ok, f"wrong words released OK: {wrong_ok}")
    await bench.finish()


@cocotb.test()
async def test_erase_wrong_word_within_limit(dut):
    """f = ERASE_MAX with zero and one unflagged wrong symbol, f = ERASE_MAX + 1 with zero to two. At
    ERASE_MAX = n - k - 2 the erasure guard leaves the one wrong symbol uncorrected (FAILED, path hard)."""
    top = RULE_A.erase_max
    await run_wrong_words(dut, [(top, 0), (top, 1), (top + 1, 0), (top + 1, 1), (top + 1, 2)], 4)


@cocotb.test()
async def test_erase_wrong_word_two_unflagged(dut):
    """f = ERASE_MAX with two unflagged wrong symbols: the informative positions have distance 3, so a
    codeword at distance 1 from the received word is often there (known issue when one is released)."""
    # CI sends repeats 0 (rule A, magnitude 20) and 7 (rule B, magnitude 31) of
    # the 12, which hold the two words that make regress sees released wrong
    await run_wrong_words(dut, [(RULE_A.erase_max, 2)], 12, chosen=None if FULL else (0, 7))


# Erasure guard

# RS(40,32) on the hard path alone, SCREEN_THR at its reset value
LIMIT = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, max_list=0, tp_eta=0, erase_en=1, erase_max=6)
ENGINE = LIMIT.with_(budget=640, max_list=4)
FALLBACK = LIMIT.with_(tp_eta=4)


def bus_outcomes(bench):
    """(record, final data slot content) of every word, as the bus wrote them."""
    out = []
    for seq, record in enumerate(bench.records):
        bursts = bench.writes.get(seq, [])
        out.append((record, burst_message(bursts[-1], bench.model.words[seq].k) if bursts else None))
    return out


async def send_guard_words(bench, index, words):
    """One depth-1 frame per word, all queued at once so the source sends them back to back, ERASE on
    the erased positions."""
    for tag, (sent, llrs, erased) in enumerate(words):
        bench.note_sent(tag, [sent])
        bench.send_beats(frame_beats([llrs], tag=tag, profile=index, erase=erased))
    await bench.drain(bound=40000)


@cocotb.test()
async def test_erase_guard_reported_word(dut):
    """Six words at f = n - k - 2 one weak symbol from c2 = c1 + x: none is released OK, and none
    escalates."""
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {0: LIMIT})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    words = [guard_limit_word(LIMIT, rng) for _ in range(6)]
    for c1, c2, llrs, erased in words:
        stored = np.array(llrs)
        stored[erased] = 0
        hard = [int(v) for v in (stored < 0).astype(np.int64) @ (1 << np.arange(8))]
        bench.check(informative_distance(c2, hard, erased) == 1 and informative_distance(c1, hard, erased) == 2,
                    "stimulus: the word is not one symbol from c2 and two from c1")
    # each word's data slot and record as they leave the bus, ahead of the bench's own checks, which
    # stop the test after 20 errors
    def watch(burst):
        offset = burst.address - SLOT_BASE
        if 0 <= offset < 256 * len(words) and offset % 256 == 0:
            c1, c2, _, _ = words[offset // 256]
            message = burst_message(burst, LIMIT.k)
            which = "c1" if message == c1[:LIMIT.k] else "c2" if message == c2[:LIMIT.k] else "neither c1 nor c2"
            dut._log.info("ERASE_GUARD_REPORTED word %d: data slot holds %s's message", offset // 256, which)
        elif 0 <= burst.address - RING_BASE < 16 * len(words):
            record = Record.unpack(burst.beats[0][0])
            dut._log.info("ERASE_GUARD_REPORTED word %d: STATUS %d PATH %d ERASED %d CORRECTED %d ERASE_LIMIT %d",
                          record.seq, record.status, record.path, record.erased, record.corrected,
                          record.erase_limit)
    bench.monitor.on_burst.insert(0, watch)

    start = bench.cycle
    await send_guard_words(bench, 0, [(c1, llrs, erased) for c1, _, llrs, erased in words])
    cycles = bench.monitor.soft_cycles
    dut._log.info("ERASE_GUARD_REPORTED 240 beats taken over cycles %d to %d (%d stalls)",
                  cycles[0] - start, cycles[-1] - start, cycles[-1] - cycles[0] + 1 - len(cycles))

    for (record, slot), (c1, c2, _, _), word in zip(bus_outcomes(bench), words, bench.model.words):
        bench.check(not (record.status == STATUS_OK and slot != c1[:LIMIT.k]),
                    f"word {word.seq}: released OK with {'c2' if slot == c2[:LIMIT.k] else 'a wrong word'}")
        bench.check(record.status == STATUS_OK or record.erase_limit == 0,
                    f"word {word.seq}: ERASE_LIMIT at f = ERASE_MAX")
        model = word.record
        bench.check((model.status, model.path, model.erased, model.erase_limit) == (STATUS_FAILED, PATH_HARD, 6, 0)
                    and not word.escalated, f"model: word {word.seq} {model}")
    dut._log.info("ERASE_GUARD_REPORTED records %s", [(r.status, r.path, r.erased, r.corrected)
                                                      for r, _ in bus_outcomes(bench)])
    await bench.finish()


@cocotb.test()
async def test_erase_guard_engine_beyond_g(dut):
    """f = 1 and 3 with the sent codeword g + 1 informative symbols from the hard decisions, which an
    engine without the guard releases: the engine drops it."""
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {1: ENGINE})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    words = [beyond_guard_engine_word(ENGINE, rng, f) for f in (1, 3, 1, 3)]
    await send_guard_words(bench, 1, words)
    for (record, slot), (sent, llrs, erased), word in zip(bus_outcomes(bench), words, bench.model.words):
        bench.check(word.escalated and word.soft is not None, f"stimulus: word {word.seq} did not escalate")
        limit = ENGINE.n - ENGINE.k - 2 - len(erased)
        bench.check(word.soft.status != "OK" or informative_distance(word.soft.word, word.hard, erased) <= limit,
                    f"model: word {word.seq} released beyond the erasure guard")
        # the bus shows the message part only
        if record.status == STATUS_OK:
            bench.check(informative_distance(slot, word.hard[:ENGINE.k], erased) <= limit,
                        f"word {word.seq}: released a message beyond the erasure guard")
    dut._log.info("ERASE_GUARD_ENGINE records %s", [(r.status, r.path, r.erased, r.list_size, r.passes)
                                                    for r, _ in bus_outcomes(bench)])
    await bench.finish()


@cocotb.test()
async def test_erase_guard_fallback_beyond_g(dut):
    """f = 1 and 3 on the list-size-0 route, where the pattern that flips the weak bits reaches the sent
    codeword g + 1 informative symbols from h: the fallback drops it and TP_FOUND leaves it out."""
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {2: FALLBACK})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    words = [beyond_guard_fallback_word(FALLBACK, rng, f) for f in (1, 3, 1, 3)]
    await send_guard_words(bench, 2, words)
    for (record, slot), (sent, llrs, erased), word in zip(bus_outcomes(bench), words, bench.model.words):
        bench.check(word.tp_route == ROUTE_LIST_ZERO and word.record.path == PATH_SOFT,
                    f"stimulus: word {word.seq} did not reach the fallback")
        bench.check(not any(c.word == list(sent) for c in word.tp.codewords),
                    f"model: word {word.seq} kept the codeword beyond the guard")
        bench.check(not (record.status == STATUS_OK and slot == sent[:FALLBACK.k]),
                    f"word {word.seq}: released the codeword beyond the erasure guard")
    dut._log.info("ERASE_GUARD_FALLBACK records %s", [(r.status, r.path, r.erased, r.tp_route, r.tp_found)
                                                      for r, _ in bus_outcomes(bench)])
    await bench.finish()
