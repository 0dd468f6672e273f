"""Erasure guard in the model against reedsolo decoding and a distance count, for every decoder."""

import numpy as np
import pytest
import reedsolo

from model import channel, encoder, hard, top_model
from model import soft_pass as sp
from model import test_pattern as tp
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import REJECT_NONE, CompiledProfile, ProfileFields
from model.test_pattern import ROUTE_LIST_ZERO

# RS(40,32) of the reported word, and two other shapes for the hard path
RS40 = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, budget=640, max_list=4, erase_en=1, erase_max=6)
SHAPES = [RS40, RS40.with_(poly=0x2B, fcr=0, n=24, k=12, erase_max=10),
          RS40.with_(poly=0x87, fcr=5, n=60, k=44, erase_max=14)]
INDEX = 2


def codec(fields):
    return reedsolo.RSCodec(nsym=fields.n - fields.k, nsize=255, fcr=fields.fcr, prim=0x100 | fields.poly,
                            generator=2)


def reference(fields, word, erased):
    """reedsolo's errors-and-erasures decoding, or None when it gives up."""
    try:
        _, full, _ = codec(fields).decode(bytearray(int(v) for v in word), erase_pos=list(erased) or None)
    except reedsolo.ReedSolomonError:
        return None
    return [int(v) for v in full]


def is_codeword(fields, word):
    return codec(fields).check(bytearray(int(v) for v in word))[0]


def moved(word, hard_word, erased):
    """Positions outside the erasures in which ``word`` differs from the hard decisions."""
    erased = set(erased)
    return sum(1 for j, (a, b) in enumerate(zip(word, hard_word)) if j not in erased and int(a) != int(b))


def guard(fields, f):
    return fields.n - fields.k - 2 - f


def message(rng, k):
    return [int(v) for v in rng.integers(0, 256, k)]


def decode(fields, llrs, erasure_guard=True):
    profile = CompiledProfile(fields)
    erased = hard.erased_positions(llrs, True)
    return hard.decode(profile, hard.hard_decisions(llrs), hard.reliabilities(llrs), 0x18, erased,
                       fields.erase_max, erasure_guard=erasure_guard)


def near_limit_word(fields, rng):
    """The reported word: f = n - k - 2 and a received word one informative symbol from c2 = c1 + x.

    x is the codeword that is 0 outside E and p0, p1, p2 and nonzero at p0,
    from decoding the word that is 0 except at p0 with E, p1 and p2 erased.
    The word takes c2 at p0 and p1 and c1 elsewhere, with strong LLRs except
    at p2 (magnitudes 1 to 3). Returns c1, c2, the LLRs as stored and E.
    """
    n, nk = fields.n, fields.n - fields.k
    while True:
        positions = [int(j) for j in rng.permutation(n)[:nk + 1]]
        erased, (p0, p1, p2) = sorted(positions[:nk - 2]), positions[nk - 2:]
        single = [0] * n
        single[p0] = int(rng.integers(1, 256))
        x = reference(fields, single, erased + [p1, p2])
        if x is not None and all(x[j] for j in erased + [p0, p1, p2]):
            break
    c1 = encoder.encode(CompiledProfile(fields), message(rng, fields.k))
    c2 = [a ^ b for a, b in zip(c1, x)]
    symbols = [c2[j] if j in (p0, p1) else c1[j] for j in range(n)]
    llrs = channel.symbol_bits(symbols) * -2 + 1
    llrs = llrs * rng.integers(20, 32, (n, 8))
    llrs[p2] = np.sign(llrs[p2]) * rng.integers(1, 4, 8)
    llrs[erased] = 0
    return c1, c2, llrs, erased, (p0, p1, p2)


# Hard path

@pytest.mark.parametrize("fields", SHAPES, ids=lambda f: f"rs{f.n}_{f.k}")
def test_hard_guard_against_reedsolo(fields):
    """Every f from 1 to n - k - 2 and every e within 2e + f <= n - k: OK exactly when e <= g."""
    rng = np.random.default_rng(fields.n)
    nk = fields.n - fields.k
    seen = {"at g": 0, "over g": 0}
    for f in range(1, nk - 1):
        for e in range((nk - f) // 2 + 1):
            sent = encoder.encode(CompiledProfile(fields), message(rng, fields.k))
            order = [int(j) for j in rng.permutation(fields.n)]
            erased, wrong = sorted(order[:f]), order[f:f + e]
            llrs = channel.plant_errors(channel.clean_llrs(sent, 20), sent, wrong, rng, magnitude=2)
            llrs[erased] = 0
            word = hard.hard_decisions(llrs)
            assert reference(fields, word, erased) == sent
            distance = moved(sent, word, erased)
            assert distance == e
            result = decode(fields, llrs)
            if distance <= guard(fields, f):
                seen["at g"] += distance == guard(fields, f)
                assert result.status == STATUS_OK and result.word == sent, (f, e)
            else:
                seen["over g"] += distance == guard(fields, f) + 1
                assert result.status == STATUS_FAILED and result.locator_rejected, (f, e)
                assert result.word == [int(v) for v in word]
                assert not result.escalation and result.guard_stop
                # without the guard the same word decodes to the codeword sent
                assert decode(fields, llrs, erasure_guard=False).word == sent
    assert seen["at g"] and seen["over g"], seen


@pytest.mark.parametrize("seed", range(6))
def test_reported_word_fails_on_the_hard_path(seed):
    """The received word lies one weak symbol from c2 at f = n - k - 2: FAILED, never c2."""
    rng = np.random.default_rng(seed)
    c1, c2, llrs, erased, (p0, p1, p2) = near_limit_word(RS40, rng)
    word = hard.hard_decisions(llrs)
    assert is_codeword(RS40, c1) and is_codeword(RS40, c2)
    assert reference(RS40, word, erased) == c2
    assert moved(c2, word, erased) == 1 and moved(c1, word, erased) == 2
    unguarded = decode(RS40, llrs, erasure_guard=False)
    assert unguarded.status == STATUS_OK and unguarded.word == c2
    result = decode(RS40, llrs)
    assert result.status == STATUS_FAILED and result.linear_complexity == 7 and result.locator_rejected
    assert result.word == [int(v) for v in word] and not result.escalation


# Escalation at f = n - k - 2

def model_with(fields):
    model = top_model.TopModel(soft_engines=True)
    model.table.write(INDEX, fields)
    assert model.commit(INDEX) == (1, REJECT_NONE)
    return model


def enter(model, llrs, tag):
    erase = [int(j) for j in np.flatnonzero(~np.asarray(llrs).any(axis=1))]
    model.accept_beats(top_model.frame_beats([llrs], tag=tag, profile=INDEX, erase=erase))
    return model.words[-1]


@pytest.mark.parametrize("fields", [RS40, RS40.with_(max_list=0, tp_eta=2), RS40.with_(overload=1, tp_eta=4)],
                         ids=["engines", "list size 0", "bypass"])
def test_no_escalation_at_the_limit(fields):
    """A word at f = n - k - 2 that is not final OK completes FAILED on the hard path; one at f = n - k - 3
    still escalates."""
    rng = np.random.default_rng(3)
    model = model_with(fields)
    for number in range(4):
        c1, c2, llrs, erased, _ = near_limit_word(fields, rng)
        word = enter(model, llrs, number)
        record = word.record
        assert (record.status, record.path, record.erased, record.erase_limit) == (STATUS_FAILED, PATH_HARD, 6, 0)
        assert not word.escalated and record.tp_route == 0 and record.corrected == 0
        assert word.slot == [int(v) for v in hard.hard_decisions(llrs)][:fields.k]
        assert model.tp_routes(word) == set()
    assert model.stats["WORDS_ESCALATED"] == 0 and model.stats["TP_TAKEN"] == 0

    # f = 5 with two errors (2 x 2 + 5 > 8) escalates
    sent = encoder.encode(CompiledProfile(fields), message(rng, fields.k))
    llrs = channel.plant_errors(channel.clean_llrs(sent, 20), sent, [10, 20], rng, magnitude=2)
    llrs[:5] = 0
    word = enter(model, llrs, 9)
    assert word.escalated and word.record.path == PATH_SOFT


# Soft engine

def engine_word(fields, rng, f, errors):
    """A codeword with f erasures and ``errors`` single-bit errors of magnitude 1, which put the sent
    symbol second at each of them."""
    sent = encoder.encode(CompiledProfile(fields), message(rng, fields.k))
    order = [int(j) for j in rng.permutation(fields.n)]
    erased, wrong = sorted(order[:f]), order[f:f + errors]
    llrs = channel.clean_llrs(sent, 20)
    for j in wrong:
        bit = int(rng.integers(0, 8))
        llrs[j, bit] = -llrs[j, bit] // 20
    llrs[erased] = 0
    return sent, llrs, erased


def soft_profile(fields, erasure_guard=True):
    return {"poly": fields.poly, "fcr": fields.fcr, "n": fields.n, "k": fields.k, "budget": fields.budget,
            "max_list": 4, "stop_rule": "A", "erase_en": True, "erasure_guard": erasure_guard}


def check_candidates(fields, llrs, erased, result):
    """Every candidate of every pass is a codeword within g of the hard decisions."""
    word = hard.hard_decisions(llrs)
    limit = guard(fields, len(erased))
    for entry in result.trace:
        for candidate in entry.candidates:
            assert is_codeword(fields, candidate)
            assert moved(candidate, word, erased) <= limit
    if result.status == "OK":
        assert moved(result.word, word, erased) <= limit


@pytest.mark.parametrize("f,cases", [(1, ("at g", "over g")), (3, ("at g", "over g")), (5, ("over g",))])
def test_engine_guard_at_g_and_over(f, cases):
    """The sent codeword g symbols away is released; g + 1 away it is dropped, which the engine without
    the guard would have released. At f = 5 the hard path already corrects g = 1 error."""
    fields = RS40
    limit = guard(fields, f)
    rng = np.random.default_rng(10 + f)
    found = dict.fromkeys(cases, 0)
    for attempt in range(60):
        if all(found.values()):
            break
        case = cases[attempt % len(cases)]
        errors = limit if case == "at g" else limit + 1
        sent, llrs, erased = engine_word(fields, rng, f, errors)
        assert decode(fields, llrs).status == STATUS_FAILED
        unguarded = sp.soft_decode(llrs, soft_profile(fields, erasure_guard=False))
        if unguarded.status != "OK" or unguarded.word != sent:
            continue
        assert moved(sent, hard.hard_decisions(llrs), erased) == errors
        result = sp.soft_decode(llrs, soft_profile(fields))
        check_candidates(fields, llrs, erased, result)
        if case == "at g":
            assert result.status == "OK" and result.word == sent
        else:
            assert result.word != sent
            assert sum(entry.dropped for entry in result.trace) >= 1
        found[case] += 1
    assert all(found.values()), found


def test_engine_guard_on_the_reported_word():
    """f = n - k - 2 leaves g = 0, so an engine asked directly keeps only a codeword equal to every
    informative hard decision."""
    rng = np.random.default_rng(21)
    for _ in range(3):
        c1, c2, llrs, erased, _ = near_limit_word(RS40, rng)
        result = sp.soft_decode(llrs, soft_profile(RS40))
        check_candidates(RS40, llrs, erased, result)
        assert result.status == "FAILED"
        assert sp.soft_decode(llrs, soft_profile(RS40, erasure_guard=False)).word in (c1, c2)


# Test-pattern fallback

def fallback_word(fields, rng, f, whole, weak_bits):
    """A codeword with f erasures, ``whole`` strong wrong symbols and ``weak_bits`` single-bit errors of
    magnitude 1 that become the first test positions."""
    sent = encoder.encode(CompiledProfile(fields), message(rng, fields.k))
    order = [int(j) for j in rng.permutation(fields.n)]
    erased = sorted(order[:f])
    wrong = order[f:f + whole]
    flipped = order[f + whole:f + whole + weak_bits]
    llrs = channel.plant_errors(channel.clean_llrs(sent, 30), sent, wrong, rng, magnitude=30)
    for j in flipped:
        bit = int(rng.integers(0, 8))
        llrs[j, bit] = -llrs[j, bit] // 30
    llrs[erased] = 0
    return sent, llrs, erased, flipped


@pytest.mark.parametrize("f", [1, 3])
def test_fallback_guard_at_g_and_over(f):
    """A pattern that reaches the sent codeword g symbols from h is kept and released; one that reaches
    it g + 1 symbols from h is dropped, and TP_FOUND leaves it out."""
    fields = RS40.with_(max_list=0, tp_eta=4)
    profile = CompiledProfile(fields)
    limit = guard(fields, f)
    reach = (8 - f) // 2
    rng = np.random.default_rng(30 + f)
    for case, distance in (("at g", limit), ("over g", limit + 1)):
        # the pattern that flips every weak bit leaves ``reach`` errors
        weak_bits = distance - reach
        sent, llrs, erased, flipped = fallback_word(fields, rng, f, reach, weak_bits)
        h = [int(v) for v in hard.hard_decisions(llrs)]
        assert moved(sent, h, erased) == distance
        assert decode(fields, llrs, erasure_guard=False).status == STATUS_FAILED
        result = tp.tp_decode(profile, llrs, fields.tp_eta, 0x18)
        assert result.tests[:weak_bits] == sorted(flipped)
        for outcome in result.patterns:
            expected = reference(fields, outcome.word, erased)
            within = expected is not None and 2 * moved(expected, outcome.word, erased) + f <= 8
            kept = within and moved(expected, h, erased) <= limit
            assert outcome.decoded == kept, (case, outcome.pattern)
            assert outcome.guarded == (within and not kept), (case, outcome.pattern)
        assert result.found == len({tuple(p.codeword) for p in result.patterns if p.decoded})
        if case == "at g":
            assert result.status == STATUS_OK and result.winner.word == sent
        else:
            assert any(outcome.guarded for outcome in result.patterns)
            assert all(c.word != sent for c in result.codewords)
            assert result.status == STATUS_FAILED or result.winner.word != sent

    # the same word through the list-size-0 route: the record counts only what the guard kept
    model = model_with(fields)
    sent, llrs, erased, _ = fallback_word(fields, rng, f, reach, limit + 1 - reach)
    word = enter(model, llrs, 1)
    assert word.record.tp_route == ROUTE_LIST_ZERO and word.record.path == PATH_SOFT
    assert word.record.tp_found == word.tp.found
    assert word.slot != sent[:fields.k] or word.record.status != STATUS_OK
    for codeword in word.tp.codewords:
        assert moved(codeword.word, word.hard, erased) <= limit
