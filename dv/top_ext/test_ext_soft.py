"""Extrinsic output of soft-path words: list sizes, stopping rules, reused passes, ties, far competitors."""

import cocotb
import numpy as np

import ext_stimulus as stim
from model.hard import PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_SCREENED

from sizes import scaled
from tb import start_bench, standard_setup

BASE24 = ProfileFields(poly=0x4D, fcr=1, n=24, k=12, depth=4, budget=640, max_list=4, stop_rule=0, ext_en=1)
BASE40 = ProfileFields(poly=0x1D, fcr=1, n=40, k=24, depth=2, budget=640, max_list=4, stop_rule=0, ext_en=1)
BASE32 = ProfileFields(poly=0x2B, fcr=3, n=32, k=12, depth=2, budget=640, max_list=3, stop_rule=1, ext_en=1)

LIST_PROFILES = {
    1: BASE24.with_(beta=20),
    2: BASE24.with_(max_list=2, beta=64),
    3: BASE24.with_(max_list=3, beta=127),
    4: BASE24.with_(max_list=3, stop_rule=1, beta=1),
    5: BASE24.with_(max_list=1, stop_rule=1, beta=0),
    6: BASE40.with_(stop_rule=1, beta=45),
    7: BASE40.with_(beta=127),
    8: BASE24.with_(max_list=2, ext_en=0, beta=99),
}


def makers(fields):
    t = (fields.n - fields.k) // 2

    def faded(rng):
        return stim.faded(fields, rng, int(rng.integers(t + 1, min(fields.n, 2 * t + 2))),
                          top=int(rng.integers(3, 12)))

    def between(rng):
        return stim.between(fields, rng)
    return faded, between


def soft_key(fields, outcome):
    if not outcome.escalates:
        return None
    rule = "AB"[fields.stop_rule]
    if outcome.status != "OK":
        return (rule, "FAILED")
    return (rule, outcome.list_size, outcome.reused, outcome.early, min(outcome.candidates, 2))


def collect(fields, rng, per_key, tries):
    """Escalating words, at most ``per_key`` of each (rule, list size, reused, early, candidates) key."""
    faded, between = makers(fields)
    words, outcomes, seen = [], [], {}
    for attempt in range(tries):
        llrs = (faded if attempt % 2 else between)(rng)
        outcome = stim.classify(fields, llrs)
        key = soft_key(fields, outcome)
        if key is None or seen.get(key, 0) >= per_key:
            continue
        seen[key] = seen.get(key, 0) + 1
        words.append(llrs)
        outcomes.append(outcome)
    return words, outcomes


def soft_ok(word):
    return word.record.status == STATUS_OK and word.record.path == PATH_SOFT


@cocotb.test()
async def test_ext_soft_list_sizes_and_rules(dut):
    """Soft words at list sizes 1 to 4 under rule A and rule B, reused passes, rule-B words released
    from an earlier pass than the last, candidate sets of one and two words, and soft failures,
    beside a soft profile without EXT_EN."""
    bench = await start_bench(dut, soft_pause=0.05, stall=0.05)
    await standard_setup(bench, LIST_PROFILES)
    rng = np.random.default_rng(7001)
    keys = set()
    tag = 0x400
    for index, fields in LIST_PROFILES.items():
        # One word of each key in CI. The candidates drawn do not depend on
        # per_key, so every key is still reached.
        words, outcomes = collect(fields, rng, per_key=scaled(2, 1), tries=60)
        keys |= {soft_key(fields, o) for o in outcomes}
        tag = stim.send_words(bench, index, fields, words, tag)
    await bench.drain(bound=20000)

    reached = {(key[0], key[1]) for key in keys if key[1] != "FAILED"}
    wanted = {(rule, size) for rule in "AB" for size in range(1, 5)}
    bench.check(wanted <= reached, f"stimulus: list sizes reached {sorted(reached)}, missing "
                f"{sorted(wanted - reached)}")
    bench.check(any(k[1] != "FAILED" and k[2] for k in keys), "stimulus: no OK word with a reused pass")
    bench.check(any(k[0] == "B" and k[1] != "FAILED" and k[3] for k in keys),
                "stimulus: no rule-B word released from an earlier pass")
    bench.check(any(k[1] != "FAILED" and k[4] == 2 for k in keys), "stimulus: no candidate set of two words")
    soft = [w for w in bench.model.words if soft_ok(w) and w.profile.ext_en]
    dut._log.info("soft OK extrinsic words %d, keys %s", len(soft), sorted(keys, key=str))
    await bench.finish()


@cocotb.test()
async def test_ext_soft_ties_and_far_competitors(dut):
    """Competitors at the released word's metric (D = 0), competitors more than 127 above it, and
    words sent as four copies whose sums reach -128 and +124 on bits where a competitor differs."""
    tie_fields = BASE24.with_(max_list=3, stop_rule=1, beta=17)
    far_fields = BASE32.with_(beta=90)
    profiles = {11: tie_fields, 12: far_fields, 13: tie_fields.with_(beta=127)}
    bench = await start_bench(dut, soft_pause=0.05)
    await standard_setup(bench, profiles)
    rng = np.random.default_rng(7002)

    # ties
    ties = []
    faded, between = makers(tie_fields)
    for attempt in range(400):
        llrs = (faded if attempt % 2 else between)(rng)
        outcome = stim.classify(tie_fields, llrs)
        if not (outcome.escalates and outcome.status == "OK" and outcome.candidates >= 2):
            continue
        moved = stim.toward_tie(llrs, outcome)
        if stim.classify(tie_fields, moved).tie:
            ties.append(moved)
            if len(ties) == 3:
                break

    # far competitors, one copy
    far, _ = stim.search(far_fields, rng, lambda rng: stim.between(far_fields, rng),
                         lambda o: o.escalates and o.status == "OK" and o.far, count=4, tries=200)

    # four copies, sums at the ends of the range on competing bits
    extreme, _ = stim.search(tie_fields, rng, lambda rng: stim.between(tie_fields, rng, kept=(20, 32), moved=(1, 8)),
                             lambda o: o.escalates and o.status == "OK" and o.candidates >= 2 and o.extreme,
                             count=4, tries=200, copies=4)

    # the first 2 far and 2 extreme words of the 4 found in CI
    tag = stim.send_words(bench, 11, tie_fields, ties, 0x500)
    tag = stim.send_words(bench, 12, far_fields, far[:scaled(4, 2)], tag)
    tag = stim.send_words(bench, 13, tie_fields, extreme[:scaled(4, 2)], tag, copies=4)
    await bench.drain(bound=20000)

    bench.check(ties and len(far) >= 2 and len(extreme) >= 2,
                f"stimulus: {len(ties)} ties, {len(far)} far, {len(extreme)} four-copy extreme words")
    seen_tie = seen_far = seen_extreme = 0
    for word in bench.model.words:
        if not soft_ok(word):
            continue
        outcome = stim.classify(word.profile.fields, word.llrs)
        seen_tie += int(bool(outcome.tie))
        seen_far += int(outcome.far)
        seen_extreme += int(outcome.extreme and word.record.copies == 4)
    bench.check(seen_tie >= 1 and seen_far >= 2 and seen_extreme >= 2,
                f"model: {seen_tie} tie, {seen_far} far and {seen_extreme} extreme soft words released")
    await bench.finish()


@cocotb.test()
async def test_ext_soft_competitor_counts(dut):
    """Soft words whose candidate set holds zero to four words besides the released one. Four
    needs rule B to release the winner of an earlier pass beside a last pass of four kept words.
    RS(16,2) words whose hard decisions come from five codewords give every count from seed 11."""
    fields = ProfileFields(poly=0x1D, fcr=1, n=16, k=2, depth=1, budget=640, max_list=4, stop_rule=1,
                           ext_en=1, beta=33)
    bench = await start_bench(dut, soft_pause=0.05, stall=0.05)
    await standard_setup(bench, {9: fields})
    rng = np.random.default_rng(11)
    # one word of each count in CI
    wanted = {0: scaled(2, 1), 1: scaled(2, 1), 2: scaled(2, 1), 3: scaled(2, 1), 4: 1}
    chosen = {count: [] for count in wanted}
    for _ in range(400):
        llrs = stim.mixed(fields, rng)
        outcome = stim.classify(fields, llrs)
        if not (outcome.escalates and outcome.status == "OK"):
            continue
        count = len({tuple(int(v) for v in other) for other in outcome.others})
        if len(chosen[count]) < wanted[count]:
            chosen[count].append(llrs)
        if all(len(chosen[c]) == wanted[c] for c in wanted):
            break
    words = [llrs for count in sorted(chosen) for llrs in chosen[count]]
    stim.send_words(bench, 9, fields, words, 0x680)
    await bench.drain(bound=40000)

    bench.check(all(len(chosen[c]) == wanted[c] for c in wanted),
                f"stimulus: words per competitor count {({c: len(v) for c, v in chosen.items()})}")
    seen = {}
    for word in bench.model.words:
        if soft_ok(word):
            competitors, _ = bench.model.extrinsic_competition(word)
            seen[competitors] = seen.get(competitors, 0) + 1
    dut._log.info("soft OK words by competitor count %s", dict(sorted(seen.items())))
    bench.check(set(wanted) <= set(seen), f"model: competitor counts {sorted(seen)} of soft OK words released")
    await bench.finish()


@cocotb.test()
async def test_ext_speculative_slot_rewritten(dut):
    """Screened escalations and hard failures that the engine rescues: the hard path writes the slot
    from the corrected word first, the engine writes it again after every hard chunk, and the last
    write holds the soft values. Soft failures keep only the hard path's write."""
    fields = BASE32.with_(beta=50)
    odd = ProfileFields(poly=0x2B, fcr=3, n=41, k=25, depth=2, budget=640, max_list=2, stop_rule=0,
                        ext_en=1, beta=3)
    profiles = {14: fields, 15: odd}
    bench = await start_bench(dut, soft_pause=0.05, stall=0.05)
    await standard_setup(bench, profiles)
    rng = np.random.default_rng(7003)
    tag = 0x600
    for index, shape in profiles.items():
        t = (shape.n - shape.k) // 2
        screened, _ = stim.search(shape, rng, lambda rng: stim.between(shape, rng, kept=(26, 32)),
                                  lambda o: o.screened and o.status == "OK", count=4, tries=100)
        failures, _ = stim.search(shape, rng,
                                  lambda rng: stim.faded(shape, rng, int(rng.integers(t + 1, 2 * t + 1))),
                                  lambda o: o.escalates and not o.screened, count=6, tries=100)
        # the first 2 screened words and 3 hard failures in CI
        tag = stim.send_words(bench, index, shape, screened[:scaled(4, 2)] + failures[:scaled(6, 3)], tag)
    await bench.drain(bound=20000)

    ext = [w for w in bench.model.words if w.profile.ext_en]
    rescued_screened = [w for w in ext if soft_ok(w) and w.record.flags & FLAG_SCREENED]
    rescued_failed = [w for w in ext if soft_ok(w) and not w.record.flags & FLAG_SCREENED]
    soft_failed = [w for w in ext if w.record.path == PATH_SOFT and w.record.status == STATUS_FAILED]
    dut._log.info("screened rescued %d, hard failures rescued %d, soft failures %d",
                  len(rescued_screened), len(rescued_failed), len(soft_failed))
    bench.check(len(rescued_screened) >= 2 and len(rescued_failed) >= 2,
                "stimulus: too few rescued screened words or hard failures")
    for word in rescued_screened + rescued_failed:
        groups = bench.ext_write_groups(word.seq)
        bench.check(groups is not None and len(groups) == 2, f"word {word.seq}: extrinsic writes not hard then engine")
    await bench.finish()
