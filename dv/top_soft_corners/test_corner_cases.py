"""Corner cases of the decode paths through the whole block, every record and slot against the model."""

import sys
from pathlib import Path

import cocotb
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_soft"))

import soft_bench  # noqa: E402,F401  (puts dv/top on the path)
from model import channel, pass_probe  # noqa: E402
from model import soft_pass as sp  # noqa: E402
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK  # noqa: E402
from model.profiles import ProfileFields  # noqa: E402
from model.records import FLAG_SCREENED  # noqa: E402
from model.top_model import frame_beats  # noqa: E402
from sizes import scaled  # noqa: E402
from soft_bench import escalated, reference_code, start_soft_bench  # noqa: E402
from stimulus import message, planted  # noqa: E402
from tb import standard_setup  # noqa: E402

from codes import encode  # noqa: E402

# k = 1 with n = 2t + 1
RS3 = ProfileFields(poly=0x63, fcr=200, n=3, k=1, depth=8, budget=20, max_list=4, stop_rule=0)
RS3_WIDE = RS3.with_(depth=4, budget=2047, stop_rule=1)
RS33 = ProfileFields(poly=0x5F, fcr=7, n=33, k=1, depth=2, budget=300, max_list=2, stop_rule=0)
RS7 = ProfileFields(poly=0x4D, fcr=250, n=7, k=1, depth=2, budget=20, max_list=4, stop_rule=0)

PROBE = pass_probe.SEARCH_FIELDS
PROBE_EMPTY_EVERY_PASS = pass_probe.FIRST["no_series_any_pass"]
PROBE_EMPTY_FIRST_PASS = pass_probe.FIRST["no_series_first_pass_rescued"]
PROBE_DEEP_REPEAT = pass_probe.FIRST["repeated_root_below_root_node"]
PROBE_DECIDING_REPEAT = pass_probe.FIRST["repeated_root_decides"]


def is_codeword(fields, word):
    rs, gf = reference_code(fields.poly, fields.fcr, fields.n, fields.k)
    padded = np.concatenate([np.zeros(255 - fields.n, dtype=np.int64), np.asarray(word, dtype=np.int64)])
    return not rs.detect(gf(padded))


def released(word):
    return list(word.soft.word) if word.outcome == "soft" else list(word.result.word)


def send_frames(bench, index, fields, llrs, tag):
    depth = fields.depth
    assert len(llrs) % depth == 0
    for start in range(0, len(llrs), depth):
        bench.send_beats(frame_beats(llrs[start:start + depth], tag=(tag + start // depth) & 0xFFFF, profile=index))


def summary(words):
    def count(test):
        return sum(1 for w in words if test(w))
    return (f"{len(words)} words: hard OK {count(lambda w: not w.escalated and w.record.status == STATUS_OK)}, "
            f"escalated {count(lambda w: w.escalated)}, "
            f"soft OK {count(lambda w: w.escalated and w.record.status == STATUS_OK)}, "
            f"soft FAILED {count(lambda w: w.escalated and w.record.status == STATUS_FAILED)}, "
            f"list sizes {sorted({w.record.list_size for w in words if w.escalated})}")


def equal_magnitude(received, magnitude):
    """LLRs of the received symbols with every |LLR| equal."""
    return channel.clean_llrs(received, magnitude)


def k1_words(fields, rng):
    """16 codewords and their LLRs, with 0 to 2t weak errors of magnitude 1 to 10."""
    t = (fields.n - fields.k) // 2
    counts = [0, t, t + 1, min(t + 2, fields.n), t + 1, t - 1 if t > 1 else 1, t + 1, min(2 * t, fields.n)]
    codewords, llrs = [], []
    for number in range(16):
        # between magnitude 1 and 10 the outcome of a k = 1 pass changes
        codeword, llr = planted(fields, rng, weak=counts[number % len(counts)], weak_magnitude=1 + number % 10)
        codewords.append(codeword)
        llrs.append(llr)
    return codewords, llrs


@cocotb.test()
async def test_k1_hard_and_soft(dut):
    """k = 1 at RS(3,1) and RS(33,1): clean words, t errors on the hard path, more on the soft path.

    RS(3,1) runs at budget 20 under rule A and at budget 2047 under rule B, which
    takes the multiplicity of the one R position to its limit of 63. Rule A's
    threshold at k = 1 is reached in test_k1_rule_a_threshold.
    """
    bench = await start_soft_bench(dut, stall=0.05)
    profiles = {1: RS3, 2: RS3_WIDE, 3: RS33}
    await standard_setup(bench, profiles)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))

    sent = {}
    for index, fields in profiles.items():
        codewords, llrs = k1_words(fields, rng)
        # The first 8 of 16 words in CI, each error count once, and 12 at RS(3,1)
        # with budget 2047, which reaches multiplicity 63 and its first rescue in its third frame
        count = scaled(len(llrs), 12 if index == 2 else 8)
        sent[index] = codewords[:count]
        send_frames(bench, index, fields, llrs[:count], tag=0x100 * index)
    await bench.drain(bound=20000)

    by_profile = {index: [w for w in bench.model.words if w.profile.index == index] for index in profiles}
    for index, fields in profiles.items():
        words = by_profile[index]
        dut._log.info("K1 RS(%d,1) budget %d rule %s: %s", fields.n, fields.budget, "AB"[fields.stop_rule],
                      summary(words))
        bench.check(len(words) == len(sent[index]), f"model: profile {index} has {len(words)} words")
        bench.check(any(w.record.path == PATH_HARD and w.record.status == STATUS_OK and w.record.corrected
                        for w in words), f"model: no hard correction at profile {index}")
        bench.check(any(w.escalated and w.record.status == STATUS_OK for w in words),
                    f"model: no soft rescue at profile {index}")
        for word in words:
            if word.record.status == STATUS_OK:
                bench.check(is_codeword(fields, released(word)), f"word {word.seq}: released word is no codeword")
    bench.check(any(w.escalated and w.record.status == STATUS_FAILED for w in bench.model.words),
                "model: no soft failure at k = 1")
    wide = [w.soft.trace for w in by_profile[2] if w.soft is not None]
    bench.check(any(entry.mult.max() == sp.MAX_MULT for trace in wide for entry in trace),
                "model: no RS(3,1) pass reaches multiplicity 63")
    await bench.finish()


def threshold_word(fields, generator, hard_r_wrong):
    """A codeword whose hard decisions are wrong at every open position by one bit of |LLR| 1.

    Position 0 keeps every bit at |LLR| 31, so it is the one R position. Its
    hard decision is right, or wrong by one bit at 31 when ``hard_r_wrong``.
    """
    codeword = encode(fields, message(generator, fields.k))
    llrs = channel.clean_llrs(codeword, 31)
    bits = generator.integers(0, 8, fields.n)
    if hard_r_wrong:
        llrs[0][bits[0]] = -llrs[0][bits[0]]
    for position in range(1, fields.n):
        llrs[position][bits[position]] = -np.sign(llrs[position][bits[position]])
    return codeword, llrs


@cocotb.test()
async def test_k1_rule_a_threshold(dut):
    """Rule A at k = 1, where tau = 1: pass winners n - tau = 6 and n - tau + 1 = 7 symbols from the hard word.

    RS(7,1) at budget 20, maximum list size 4. Every word is a codeword with
    position 0 fully reliable and every other position wrong by one bit of
    |LLR| 1. The greedy spends the budget on R (multiplicity 3) and on the hard
    decision and the sent symbol of every open position (multiplicity 1 each,
    2 for one hard decision), which gives K = 14 at every L, and the pass at
    L = 1 finds no series. When the hard decision of R is
    right, the pass at L = 2 finds the codeword sent, which agrees with the
    hard word only at R (6 places differ), and rule A stops at list size 2.
    When R's hard decision is wrong too, the pass at L = 2 finds the codeword
    sent at 7 places from the hard word, rule A raises L, and the word runs
    to list size 4 and is released with 7 corrections. Every word escalates,
    which the test checks with the model.
    """
    fields = RS7
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {9: fields})
    generator = np.random.default_rng(bench.rng.randrange(1 << 30))
    tau = sp.agreement_threshold(fields.n, fields.k)
    bench.check(tau == 1, f"model: tau {tau} at k = 1")

    plan = [False, True, True, False, False, True]
    sent, llrs = zip(*(threshold_word(fields, generator, wrong) for wrong in plan))
    send_frames(bench, 9, fields, list(llrs), tag=0x900)
    await bench.drain(bound=20000)

    words = bench.model.words
    dut._log.info("K1_RULE_A %s", summary(words))
    bench.check(len(words) == len(plan), f"model: {len(words)} words for {len(plan)}")
    for word, wrong, codeword in zip(words, plan, sent):
        passes = word.soft.trace if word.soft is not None else []
        distances = [entry.winner_distance for entry in passes]
        bench.check(word.escalated and word.record.status == STATUS_OK and released(word) == list(codeword),
                    f"model: word {word.seq} is {word.record}, passes {distances}")
        if wrong:
            # the winner at n - tau + 1 raises L, so every pass up to the maximum runs
            bench.check(fields.n - tau + 1 in distances[:-1] and word.record.list_size == fields.max_list
                        and word.record.corrected == fields.n,
                        f"model: word {word.seq} with R wrong: winners at {distances}, {word.record}")
        else:
            # the winner at n - tau stops the word below the maximum
            bench.check(distances[-1] == fields.n - tau and len(distances) < fields.max_list
                        and word.record.list_size == len(distances) and word.record.corrected == fields.n - tau,
                        f"model: word {word.seq} with R right: winners at {distances}, {word.record}")
    await bench.finish()


def weak_codeword_words(fields, rng):
    """Three frames, each of three codewords with weak positions and one word with a weak error."""
    llrs = []
    for frame in range(3):
        # a few weak positions
        codeword = encode(fields, message(rng, fields.k))
        word = channel.clean_llrs(codeword, 31)
        for position in rng.choice(fields.n, 8, replace=False):
            word[position] = np.sign(word[position]) * int(rng.integers(1, 3))
        llrs.append(word)

        # every position at |LLR| 1
        llrs.append(channel.clean_llrs(encode(fields, message(rng, fields.k)), 1))

        # positions of reliability 0: a zero LLR on a bit sent as 0 keeps the hard decision
        codeword = encode(fields, message(rng, fields.k))
        word = channel.clean_llrs(codeword, int(rng.integers(1, 32)))
        bits = channel.symbol_bits(codeword)
        for position in rng.choice(fields.n, 12, replace=False):
            zeros = np.nonzero(bits[position] == 0)[0]
            if len(zeros):
                word[position][zeros[:2]] = 0
        llrs.append(word)

        # one weak error, corrected and screened at threshold 0
        llrs.append(planted(fields, rng, weak=1, strong=31, weak_magnitude=frame + 1)[1])
    return llrs


@cocotb.test()
async def test_codeword_with_weak_positions(dut):
    """Received words that are codewords with low-reliability positions complete OK on the hard path.

    SCREEN_THR is 0, so a screen that counted a word without corrections would
    fire on each of them. The last word of each frame carries one weak error
    and shows that the screen is live at this threshold.
    """
    fields = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=4, budget=640, max_list=4, stop_rule=0)
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {5: fields}, screen=0)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))

    llrs = weak_codeword_words(fields, rng)
    send_frames(bench, 5, fields, llrs, tag=0x500)
    await bench.drain(bound=20000)

    dut._log.info("WEAK_CODEWORD %s", summary(bench.model.words))
    for word in bench.model.words:
        record = word.record
        if word.cw < 3:
            bench.check(record.status == STATUS_OK and record.path == PATH_HARD and record.corrected == 0
                        and record.flags == 0 and not word.escalated,
                        f"model: codeword {word.seq} is {record}")
        else:
            bench.check(bool(record.flags & FLAG_SCREENED) and word.escalated and record.path == PATH_SOFT,
                        f"model: one weak error at threshold 0 not screened ({record})")
    weak = [w for w in bench.model.words if w.cw < 3]
    bench.check(min(min(w.reliability) for w in weak) == 0, "model: no position of reliability 0")
    await bench.finish()


def equal_reliability_words(fields, rng):
    """Words with every |LLR| equal: t + 1 and t + 2 errors at five magnitudes, t and t - 1 at 31."""
    t = (fields.n - fields.k) // 2
    llrs = []
    for magnitude in (1, 2, 5, 17, 31):
        for errors in (t + 1, t + 2) + ((t, t - 1) if magnitude == 31 else ()):
            codeword = encode(fields, message(rng, fields.k))
            received = list(codeword)
            for position in rng.choice(fields.n, errors, replace=False):
                received[position] ^= int(rng.integers(1, 256))
            llrs.append(equal_magnitude(received, magnitude))
    while len(llrs) % fields.depth:
        llrs.append(equal_magnitude(encode(fields, message(rng, fields.k)), 3))
    return llrs


@cocotb.test()
async def test_equal_reliabilities(dut):
    """Every |LLR| of a word equal, so the sort keeps stream order and the greedy meets ties everywhere.

    Words carry t + 1 or t + 2 symbol errors and fail the hard decoder, or at
    magnitude 31 carry t errors, which the screen sends to the soft path.
    """
    rule_a = ProfileFields(poly=0x2B, fcr=3, n=24, k=16, depth=4, budget=640, max_list=4, stop_rule=0)
    rule_b = rule_a.with_(budget=300, max_list=3, stop_rule=1)
    profiles = {6: rule_a, 7: rule_b}
    bench = await start_soft_bench(dut, stall=0.05)
    await standard_setup(bench, profiles)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))

    for index, fields in profiles.items():
        send_frames(bench, index, fields, equal_reliability_words(fields, rng), tag=0x600 + 0x10 * index)
    await bench.drain(bound=40000)

    dut._log.info("EQUAL_RELIABILITIES %s", summary(bench.model.words))
    flat = [w for w in bench.model.words if len(set(np.abs(w.llrs).ravel())) == 1]
    ties = [w for w in flat if w.escalated]
    bench.check(len(ties) >= 20, f"model: only {len(ties)} escalated words with equal reliabilities")
    for word in ties:
        order = sp.sort_positions(sp.reliabilities(word.llrs))
        bench.check(list(order) == list(range(word.profile.n)), f"model: word {word.seq} is not sorted in stream order")
    bench.check(any(w.record.flags & FLAG_SCREENED for w in ties), "model: no screened word")
    bench.check(any(w.record.status == STATUS_OK for w in ties), "model: no rescue")
    bench.check(any(w.record.status == STATUS_FAILED for w in ties), "model: every word rescued")
    await bench.finish()


def probe_word(index):
    codeword, llrs = pass_probe.noisy_word(PROBE, pass_probe.SEARCH_SEED, index, pass_probe.SEARCH_SIGMA)
    return codeword, llrs, pass_probe.view(llrs, PROBE)


async def run_probe_words(dut, indices):
    bench = await start_soft_bench(dut)
    await standard_setup(bench, {8: PROBE})
    words = [probe_word(index) for index in indices]
    send_frames(bench, 8, PROBE, [llrs for _, llrs, _ in words], tag=0x800)
    await bench.drain(bound=20000)
    bench.check(len(escalated(bench)) == len(indices), "model: a probe word does not escalate")
    return bench, words


@cocotb.test()
async def test_interpolation_without_roots(dut):
    """Two words whose interpolation polynomial gives the factorizer no roots.

    The words are BPSK words of RS(16,8) (field polynomial 0x11D, fcr 1, budget
    200, maximum list size 4, rule A) over AWGN at sigma 0.55, word i drawn
    from the generator seeded with [11, i] (pass_probe.noisy_word). The search
    ran over i = 0, 1, 2, ... on escalating words with pass_probe.view and took
    the first of each kind: word 195 is the first where no pass finds a series
    (it completes FAILED on the soft path at list size 4), and word 8 the first
    where the pass at list size 1 finds none and a later pass rescues the word
    sent (released at list size 2). The model test
    test_probe_words_are_the_first_of_their_kind repeats the search.
    """
    bench, words = await run_probe_words(dut, [PROBE_EMPTY_EVERY_PASS, PROBE_EMPTY_FIRST_PASS])
    (_, _, empty), (codeword, _, first_empty) = words
    bench.check(all(p.no_roots for p in empty.passes) and empty.soft.status == "FAILED",
                "model: word 195 finds a series")
    bench.check(first_empty.passes[0].no_roots and first_empty.soft.word == list(codeword),
                "model: word 8 finds a series at list size 1 or is not rescued")
    first, second = bench.model.words
    bench.check(first.record.status == STATUS_FAILED and first.record.path == PATH_SOFT
                and first.record.list_size == PROBE.max_list, f"model: word 195 is {first.record}")
    bench.check(second.record.status == STATUS_OK and second.record.list_size == 2,
                f"model: word 8 is {second.record}")
    await bench.finish()


@cocotb.test()
async def test_interpolation_repeated_root(dut):
    """Words whose interpolation polynomial has a repeated root in the factorizer.

    Same code, channel and seed as test_interpolation_without_roots (RS(16,8),
    sigma 0.55, generator seeded with [11, i]), and the same search.
    Word 1179 is the first escalating word where a root of multiplicity 2 or
    more below the root node decides the outcome, that is where a factorizer
    that dropped the branches below such roots releases a different result. At
    list size 2 the root 138 has multiplicity 2 at depth 1, both series of the
    pass run through it, and one of them rebuilds the word sent, which is
    released at list size 2 (list size 3 without the branch). Word 310 is the
    first with any such root: at list size 4 the root 0 has multiplicity 2 at
    depths 1 to 8 and its branch ends in the one series. A repeated root at the
    root node is common, and word 8 has the root 0 twice there at list size 2.
    """
    indices = [PROBE_DECIDING_REPEAT, PROBE_DEEP_REPEAT, PROBE_EMPTY_FIRST_PASS]
    bench, words = await run_probe_words(dut, indices)
    (deciding_codeword, _, deciding), (deep_codeword, _, deep), (_, _, shallow) = words
    bench.check(pass_probe.repeated_below_root(deciding) and deciding.repeated_root_decides(),
                "model: word 1179 has no repeated root that decides its outcome")
    bench.check(deciding.soft.word == list(deciding_codeword) and deciding.soft.list_size == 2,
                "model: word 1179 is not rescued at list size 2")
    bench.check(pass_probe.repeated_below_root(deep) and deep.soft.word == list(deep_codeword),
                "model: word 310 has no repeated root below the root node or is not rescued")
    bench.check(any(p.repeated() for p in shallow.passes), "model: word 8 has no repeated root")
    for word in bench.model.words:
        bench.check(word.record.status == STATUS_OK and word.record.path == PATH_SOFT,
                    f"model: word {word.seq} is {word.record}")
    await bench.finish()
