"""Extrinsic slots of words released by the fallback, over every count of codewords found."""

import cocotb
import numpy as np

import tp_stimulus as stim
from tp_bench import LIST_ZERO, SlotCheck, check_order, record_of

from model.hard import STATUS_OK
from model.profiles import ProfileFields
from tb import start_bench, standard_setup

# RS(40,38) corrects one symbol, so four test positions often reach several codewords
RS40 = ProfileFields(poly=0x1D, fcr=1, n=40, k=38, depth=4, budget=256, max_list=0, ext_en=1, tp_eta=4, beta=20)
PROFILES = {0: RS40, 1: RS40.with_(tp_eta=2, beta=127), 2: LIST_ZERO}
SIGMA = 0.9
TRIES = 600


def key(result):
    """Codewords found (five and more together) and whether one of them came from several patterns."""
    return min(result.found, 5), any(len(c.patterns) > 1 for c in result.codewords)


def pick(fields, rng, wanted, per_key):
    """AWGN words that fail on the hard path, at most ``per_key`` of each key in ``wanted``."""
    seen, out = {}, []
    for _ in range(TRIES):
        llrs = stim.awgn_word(fields, rng, SIGMA)
        if stim.hard_outcome(fields, llrs).status == STATUS_OK:
            continue
        found = key(stim.fallback_outcome(fields, llrs, fields.tp_eta))
        if found in wanted and seen.get(found, 0) < per_key:
            seen[found] = seen.get(found, 0) + 1
            out.append(llrs)
    missing = [k for k in wanted if k not in seen]
    return out, missing


def with_clean(fields, rng, escalating):
    """The escalating words, a hard-final word after every second one, padded to whole frames."""
    out = []
    for i, llrs in enumerate(escalating):
        out.append(llrs)
        if i % 2:
            out.append(stim.make_word(fields, rng, stim.CLEAN, fields.tp_eta))
    while len(out) % fields.depth:
        out.append(stim.make_word(fields, rng, stim.CLEAN, fields.tp_eta))
    return out


@cocotb.test()
async def test_fallback_extrinsic(dut):
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, PROFILES)
    checker = SlotCheck(bench, lambda word: word.profile.fields.tp_eta)
    rng = np.random.default_rng(1601)

    wanted = [(found, multi) for found in range(6) for multi in (False, True) if found or not multi]
    words, missing = pick(RS40, rng, wanted, 1)
    bench.check(not missing, f"no RS(40,38) word found for keys {missing}")
    stim.send_words(bench, 0, RS40, with_clean(RS40, rng, words), tag=0x500)

    words, missing = pick(PROFILES[1], rng, [(0, False), (1, False), (2, False)], 2)
    bench.check(not missing, f"no RS(40,38) eta 2 word found for keys {missing}")
    stim.send_words(bench, 1, PROFILES[1], with_clean(PROFILES[1], rng, words), tag=0x600)

    kinds = [stim.RESCUED, stim.CLEAN, stim.RESCUED, stim.CLEAN, stim.HOPELESS, stim.CLEAN, stim.CLEAN, stim.RESCUED]
    stim.send_words(bench, 2, LIST_ZERO, stim.plan_words(LIST_ZERO, rng, kinds, LIST_ZERO.tp_eta), tag=0x700)
    await bench.drain(bound=20000)

    check_order(bench)
    fallback_ok = [w for w in bench.model.words
                   if record_of(bench, w).tp_route and record_of(bench, w).status == STATUS_OK]
    found = sorted((found, patterns) for _, found, patterns in checker.checked)
    dut._log.info("TP_EXT %d fallback words released OK, %d slots checked against tp_decode, "
                  "(codewords found, most patterns behind one) %s", len(fallback_ok), len(checker.checked), found)
    bench.check(len(checker.checked) == len(fallback_ok),
                f"{len(checker.checked)} slots checked for {len(fallback_ok)} fallback words released OK")
    bench.check(any(f < 5 for f, _ in found), "no word with fewer than five codewords found was checked")
    bench.check(any(f >= 5 for f, _ in found), "no word with five or more codewords found was checked")
    bench.check(any(f == 1 and p > 1 for f, p in found),
                "no word whose one codeword came from several patterns was checked")
    await bench.finish()
