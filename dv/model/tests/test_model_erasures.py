"""Erasure flags in the model: errors-and-erasures decoding against reedsolo and galois, and the block's rules."""

import galois
import numpy as np
import pytest
import reedsolo

from model import channel, encoder, hard, records, top_model
from model import soft_pass as sp
from model.flush import FlushModel
from model.hard import PATH_HARD, PATH_NONE, PATH_SOFT, STATUS_ABORTED, STATUS_FAILED, STATUS_OK
from model.profiles import (REJECT_ERASE_MAX, REJECT_LIST, REJECT_NONE, CompiledProfile, ProfileFields,
                            reject_reason)

# (n, k, poly, fcr)
SHAPES = [
    (255, 223, 0x1D, 0), (255, 223, 0x1D, 1), (255, 239, 0x2B, 112), (64, 48, 0x2D, 1),
    (40, 32, 0x4D, 0), (24, 22, 0x5F, 7), (33, 1, 0x63, 200), (96, 64, 0x69, 11),
    (37, 29, 0x87, 0), (17, 3, 0x8D, 5),
]


def compiled(n, k, poly, fcr, depth=1, erase_en=1, erase_max=None):
    if erase_max is None:
        erase_max = n - k - 2
    return CompiledProfile(ProfileFields(poly=poly, fcr=fcr, n=n, k=k, depth=depth, erase_en=erase_en,
                                         erase_max=erase_max))


def received(code, rng, errors, erasures, magnitude=2):
    """A codeword with ``errors`` wrong symbols and ``erasures`` zeroed positions, apart from each other."""
    sent = encoder.encode(code, rng.integers(0, 256, code.k))
    positions = rng.permutation(code.n)
    erased = sorted(int(s) for s in positions[:erasures])
    wrong = sorted(int(s) for s in positions[erasures:erasures + errors])
    llrs = channel.clean_llrs(sent, 20)
    llrs = channel.plant_errors(llrs, sent, wrong, rng, magnitude=magnitude)
    llrs[erased] = 0
    return sent, llrs, erased, wrong


def decode(code, llrs, erase_max=None, threshold=0x18, erasure_guard=True):
    erased = hard.erased_positions(llrs, code.erase_en)
    return hard.decode(code, hard.hard_decisions(llrs), hard.reliabilities(llrs), threshold, erased,
                       erase_max, erasure_guard=erasure_guard)


def reedsolo_decode(code, word, erased):
    """reedsolo's errors-and-erasures decoder, or None when it gives up."""
    codec = reedsolo.RSCodec(nsym=code.nk, nsize=255, fcr=code.fcr, prim=0x100 | code.poly, generator=2)
    try:
        _, full, _ = codec.decode(bytearray(int(v) for v in word), erase_pos=list(erased) or None)
    except reedsolo.ReedSolomonError:
        return None
    return [int(v) for v in full]


# Hard decoder against reedsolo

@pytest.mark.parametrize("n,k,poly,fcr", SHAPES)
def test_errata_decoder_matches_reedsolo(n, k, poly, fcr):
    rng = np.random.default_rng(n * 131 + k * 7 + fcr)
    code = compiled(n, k, poly, fcr)
    nk = n - k
    cases = [(e, f) for f in range(0, min(nk, n) + 1) for e in range(0, (nk - f) // 2 + 1) if e + f <= n]
    picks = [cases[i] for i in rng.choice(len(cases), min(len(cases), 24), replace=False)]
    picks += [(0, min(nk, n)), ((nk - 1) // 2, 1), (nk // 2, 0)]
    for e, f in picks:
        sent, llrs, erased, wrong = received(code, rng, e, f)
        word = hard.hard_decisions(llrs)
        # the decoder alone, with a limit that lets every f through and no erasure guard
        result = decode(code, llrs, erase_max=nk, erasure_guard=False)
        reference = reedsolo_decode(code, word, erased)
        assert reference == sent, (e, f)
        assert result.status == STATUS_OK, (e, f, result)
        assert result.word == sent
        changed = [s for s in range(n) if word[s] != sent[s]]
        assert result.error_positions == changed
        assert result.corrected == len(changed)
        assert result.linear_complexity == e + f or not any(result.syndromes)
        assert not result.erase_limit and result.erasures == f


@pytest.mark.parametrize("n,k,poly,fcr", SHAPES[:6])
def test_past_reach_never_a_wrong_word(n, k, poly, fcr):
    rng = np.random.default_rng(n + 3 * k + fcr)
    code = compiled(n, k, poly, fcr)
    nk = n - k
    for _ in range(30):
        f = int(rng.integers(0, nk + 1))
        e = (nk - f) // 2 + int(rng.integers(1, 3))
        if e + f > n:
            continue
        sent, llrs, erased, wrong = received(code, rng, e, f)
        word = hard.hard_decisions(llrs)
        result = decode(code, llrs, erase_max=nk)
        if result.status == STATUS_OK:
            # another codeword within reach of the received word
            assert not any(hard.syndromes(code, result.word))
            off = [s for s in range(n) if s not in set(erased) and result.word[s] != word[s]]
            assert 2 * len(off) + f <= nk
            reference = reedsolo_decode(code, word, erased)
            if reference is not None:
                assert reference == result.word
            if f >= 1:
                assert len(off) <= nk - 2 - f
        else:
            assert result.locator_rejected or result.recheck_failed or result.screened
            assert result.escalates == (not 1 <= f == nk - 2)


@pytest.mark.parametrize("n,k,poly,fcr", [(64, 48, 0x2D, 1), (255, 223, 0x1D, 0), (24, 22, 0x5F, 7)])
def test_errata_locator_is_lambda_gamma(n, k, poly, fcr):
    """Psi against galois: the monic product of (1 - X x) over every errata position."""
    rng = np.random.default_rng(k)
    code = compiled(n, k, poly, fcr)
    gf = galois.GF(2**8, irreducible_poly=0x100 | poly)
    nk = n - k
    for _ in range(12):
        f = int(rng.integers(0, nk + 1))
        e = int(rng.integers(0, (nk - f) // 2 + 1))
        sent, llrs, erased, wrong = received(code, rng, e, f)
        result = decode(code, llrs, erase_max=nk)
        if not any(result.syndromes):
            continue
        expected = galois.Poly([1], field=gf)
        for s in erased + wrong:
            expected *= galois.Poly([int(gf(2) ** (n - 1 - s)), 1], field=gf)
        assert result.locator == [int(c) for c in expected.coeffs[::-1]]


def test_errors_only_equals_old_berlekamp_massey():
    rng = np.random.default_rng(77)
    code = compiled(40, 24, 0x1D, 3)
    for _ in range(200):
        sequence = [int(v) for v in rng.integers(0, 256, 16)]
        if rng.random() < 0.3:
            sequence[:int(rng.integers(1, 16))] = [0] * int(rng.integers(1, 16))
            sequence = sequence[:16]
        old = hard.berlekamp_massey(code.gf, sequence)
        new = hard.errata_berlekamp_massey(code.gf, sequence, [1])
        assert new == old


def test_locator_degree_never_over_length():
    """Delta sums Psi_j for j up to L only, which is every coefficient while deg Psi <= L."""
    rng = np.random.default_rng(8)
    code = compiled(64, 32, 0x1D, 0)
    for _ in range(300):
        f = int(rng.integers(0, 33))
        erased = sorted(int(s) for s in rng.choice(64, f, replace=False))
        gamma = hard.erasure_locator(code, erased)
        sequence = [int(v) for v in rng.integers(0, 256, 32)]
        psi, length = hard.errata_berlekamp_massey(code.gf, sequence, gamma)
        assert len(psi) - 1 <= length
        assert psi[0] == 1


def test_specification_example_rs_255_223():
    rng = np.random.default_rng(255)
    code = compiled(255, 223, 0x1D, 0, erase_max=30)
    sent, llrs, erased, wrong = received(code, rng, 6, 20)
    result = decode(code, llrs)
    assert result.status == STATUS_OK and result.linear_complexity == 26 and result.word == sent
    sent, llrs, erased, wrong = received(code, rng, 7, 20)
    result = decode(code, llrs)
    assert result.status == STATUS_FAILED and result.escalates and not result.erase_limit


def test_erasure_limit():
    rng = np.random.default_rng(5)
    code = compiled(40, 32, 0x1D, 0, erase_max=4)
    sent, llrs, erased, wrong = received(code, rng, 0, 5)
    result = decode(code, llrs)
    assert result.status == STATUS_FAILED and result.erase_limit and result.locator_rejected
    assert not result.escalates and result.corrected == 0
    assert result.word == [int(v) for v in hard.hard_decisions(llrs)]
    assert all(result.word[s] == 0 for s in erased)
    sent, llrs, erased, wrong = received(code, rng, 2, 4)
    result = decode(code, llrs)
    assert result.status == STATUS_OK and result.word == sent


def test_erased_symbol_that_was_zero_needs_no_correction():
    code = compiled(24, 16, 0x1D, 1)
    message = [0] * 15 + [9]
    sent = encoder.encode(code, message)
    llrs = channel.clean_llrs(sent, 20)
    llrs[[0, 3]] = 0
    result = decode(code, llrs)
    assert result.status == STATUS_OK and result.word == sent and result.corrected == 0
    assert result.erasures == 2 and not any(result.syndromes)


def test_screen_looks_outside_erased_positions():
    rng = np.random.default_rng(31)
    code = compiled(40, 32, 0x1D, 0, erase_max=6)
    sent = encoder.encode(code, rng.integers(0, 256, 32))
    while sum(1 for s in (4, 5, 6, 7) if sent[s]) < 2:
        sent = encoder.encode(code, rng.integers(0, 256, 32))

    # erasure corrections alone never fire it, whatever the threshold
    llrs = channel.clean_llrs(sent, 30)
    llrs[[4, 5, 6, 7]] = 0
    result = decode(code, llrs, threshold=0)
    assert result.status == STATUS_OK and not result.screened and result.corrected >= 2

    # a reliable correction outside them fires it
    planted = channel.plant_errors(llrs, sent, [20], rng, magnitude=30)
    planted[[4, 5, 6, 7]] = 0
    result = decode(code, planted)
    assert result.screened and result.status == STATUS_FAILED and result.escalates

    # an in-lock symbol of reliability 0 (some LLRs 0, not all) is not erased and keeps it quiet
    weak = np.array(planted)
    weak[20][0] = 0
    assert hard.erased_positions(weak, 1) == [4, 5, 6, 7]
    result = decode(code, weak)
    assert result.status == STATUS_OK and not result.screened


def test_no_erasures_without_erase_en():
    rng = np.random.default_rng(2)
    code = compiled(40, 32, 0x1D, 0, erase_en=0)
    sent, llrs, erased, wrong = received(code, rng, 0, 3)
    assert hard.erased_positions(llrs, code.erase_en) == []
    result = decode(code, llrs)
    assert result.erasures == 0 and not result.erase_limit
    # three zeroed symbols decode as three errors
    assert result.status in (STATUS_OK, STATUS_FAILED)
    if result.status == STATUS_OK:
        assert result.word == sent and result.linear_complexity == sum(1 for s in erased if sent[s])


# Soft pass, rule A

def test_rule_a_threshold_example():
    assert sp.agreement_threshold(35, 32) == 33
    assert sp.agreement_threshold(40, 32) == 36
    assert sp.agreement_threshold(30, 1) == 1


def test_rule_a_counts_informative_positions():
    """On an ERASE_EN profile the winner's distance leaves out the erased positions, the bound is n' - tau'."""
    rng = np.random.default_rng(41)
    n, k, poly = 40, 32, 0x1D
    code = compiled(n, k, poly, 1, erase_max=6)
    seen_difference = False
    for trial in range(40):
        # f = 3 leaves the erasure guard room for the two errors (g = 3)
        sent, llrs, erased, wrong = received(code, rng, 2, 3, magnitude=1)
        prof = {"poly": poly, "fcr": 1, "n": n, "k": k, "budget": 400, "max_list": 3, "stop_rule": "A"}
        with_erasures = sp.soft_decode(llrs, dict(prof, erase_en=True))
        without = sp.soft_decode(llrs, prof)
        informative = n - len(erased)
        tau = sp.agreement_threshold(informative, k)
        hard_word = hard.hard_decisions(llrs)
        for entry in with_erasures.trace:
            if entry.winner is None:
                continue
            winner = entry.candidates[entry.winner]
            counted = sum(1 for s in range(n) if s not in set(erased) and winner[s] != hard_word[s])
            assert entry.winner_distance == counted
        last = with_erasures.trace[-1]
        stopped = last.winner is not None and last.winner_distance <= informative - tau
        assert stopped or with_erasures.list_size == 3
        for entry in with_erasures.trace[:-1]:
            assert entry.winner is None or entry.winner_distance > informative - tau
        seen_difference |= (with_erasures.passes, with_erasures.list_size) != (without.passes, without.list_size)
    assert seen_difference


def test_rule_a_without_erasures_unchanged():
    rng = np.random.default_rng(43)
    n, k, poly = 24, 16, 0x1D
    code = compiled(n, k, poly, 0)
    for _ in range(10):
        sent, llrs, erased, wrong = received(code, rng, 5, 0, magnitude=2)
        prof = {"poly": poly, "fcr": 0, "n": n, "k": k, "budget": 300, "max_list": 4, "stop_rule": "A"}
        a = sp.soft_decode(llrs, dict(prof, erase_en=True))
        b = sp.soft_decode(llrs, prof)
        assert (a.status, a.word, a.list_size, a.passes) == (b.status, b.word, b.list_size, b.passes)


# Profiles and records

def test_perase_register_and_rule_8():
    base = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=1, erase_en=1, erase_max=6)
    assert base.perase == 0x0601
    assert ProfileFields.from_registers(base.pcode, base.psoft, base.pext, 0xFFFF_FFFF).erase_max == 0x3F
    assert ProfileFields.from_registers(base.pcode, base.psoft, base.pext, base.perase) == base
    assert reject_reason(base) == REJECT_NONE
    assert reject_reason(base.with_(erase_max=7)) == REJECT_ERASE_MAX
    # checked whatever ERASE_EN is, after rule 7
    assert reject_reason(base.with_(erase_max=7, erase_en=0)) == REJECT_ERASE_MAX
    assert reject_reason(base.with_(erase_max=7, max_list=5)) == REJECT_LIST
    assert reject_reason(base.with_(n=2, k=2, erase_max=0)) != REJECT_ERASE_MAX
    code = CompiledProfile(base)
    assert code.alpha_top == int(code.gf.alpha_pow(39))


def test_record_fields_pack():
    record = records.Record(seq=1, erased=0xA5, erase_limit=1)
    value = record.pack()
    assert value >> 96 & 0xFF == 0xA5 and value >> 104 & 1 == 1
    assert records.reserved_bits(value) == 0
    # bits 105 to 111 hold TP_ROUTE and TP_FOUND, 112 up are reserved
    assert records.reserved_bits(1 << 105) == 0
    assert records.reserved_bits(1 << 112) == 1 << 112
    assert records.Record.unpack(record.to_bytes()) == record


# Top model

def model_with(profiles):
    model = top_model.TopModel(soft_engines=True)
    for index, fields in profiles.items():
        model.table.write(index, fields)
        model.commit(index)
    return model


def encode_words(fields, rng, count):
    code = CompiledProfile(fields)
    return [encoder.encode(code, rng.integers(0, 256, fields.k)) for _ in range(count)]


ERASING = ProfileFields(poly=0x1D, fcr=1, n=24, k=16, depth=4, erase_en=1, erase_max=5)
PLAIN = ERASING.with_(erase_en=0)


def test_flagged_beats_zeroed_only_with_erase_en():
    rng = np.random.default_rng(61)
    model = model_with({1: ERASING, 2: PLAIN})
    words = encode_words(ERASING, rng, 4)
    llrs = [channel.clean_llrs(w) for w in words]
    burst, counts = top_model.lock_loss(4, 10, 9)
    assert counts == [2, 2, 3, 2]
    model.accept_beats(top_model.frame_beats(llrs, profile=1, erase=burst))
    model.accept_beats(top_model.frame_beats(llrs, profile=2, erase=burst))
    for cw in range(4):
        erased = [s for s in range(24) if top_model.beat_index(4, cw, s) in burst]
        word = model.words[cw]
        assert word.erased == erased and word.record.erased == len(erased) == counts[cw]
        assert word.record.status == STATUS_OK and word.slot == words[cw][:16]
        assert word.record.corrected == sum(1 for s in erased if words[cw][s])
        plain = model.words[4 + cw]
        assert plain.erased == [] and plain.record.erased == 0 and plain.record.corrected == 0
    assert model.stats["ERASED_SYMBOLS"] == 9 and model.stats["WORDS_ERASED"] == 4
    assert model.stats["WORDS_ERASE_LIMIT"] == 0


def test_erase_limit_word_in_model():
    rng = np.random.default_rng(62)
    model = model_with({1: ERASING.with_(max_list=2, budget=300)})
    words = encode_words(ERASING, rng, 4)
    llrs = [channel.clean_llrs(w) for w in words]
    # 24 beats: f = 6 in every word, one over ERASE_MAX 5
    model.accept_beats(top_model.frame_beats(llrs, profile=1, erase=range(40, 64)))
    for word in model.words:
        record = word.record
        assert (record.status, record.path, record.erased, record.erase_limit) == (STATUS_FAILED, PATH_HARD, 6, 1)
        assert not word.escalated and record.list_size == 0 and record.flags == 0 and record.corrected == 0
        assert word.slot == [v if s < 10 else 0 for s, v in enumerate(word.hard[:16])]
    assert model.stats["WORDS_ERASE_LIMIT"] == 4 and model.stats["WORDS_ESCALATED"] == 0


def test_escalation_carries_erasures_and_rule_a():
    rng = np.random.default_rng(63)
    fields = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, budget=400, max_list=3, erase_en=1, erase_max=6)
    model = model_with({1: fields})
    code = CompiledProfile(fields)
    for _ in range(10):
        sent, llrs, erased, wrong = received(code, rng, 3, 4, magnitude=1)
        model.accept_beats(top_model.frame_beats([llrs], profile=1))
        word = model.words[-1]
        assert word.record.erased == 4 and word.escalated
        direct = sp.soft_decode(llrs, {"poly": 0x1D, "fcr": 1, "n": 40, "k": 32, "budget": 400, "max_list": 3,
                                       "stop_rule": "A", "erase_en": True})
        assert word.record.path == PATH_SOFT
        assert (word.record.list_size, word.record.passes) == (direct.list_size, direct.passes)


def test_incomplete_word_counts_missing_positions():
    rng = np.random.default_rng(64)
    model = model_with({1: ERASING})
    words = encode_words(ERASING, rng, 4)
    beats = top_model.frame_beats([channel.clean_llrs(w) for w in words], profile=1)[:90]
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    model.accept_beats(beats)
    # 90 beats of 96: every codeword misses its last symbol, codewords 2 and 3 the one before too
    assert [w.record.erased for w in model.words] == [1, 1, 2, 2]
    assert all(w.record.erase_limit == 0 and w.record.status == STATUS_FAILED for w in model.words)
    assert [w.record.path for w in model.words] == [PATH_NONE] * 4
    model = model_with({1: ERASING})
    beats = top_model.frame_beats([channel.clean_llrs(w) for w in words], profile=1)[:40]
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    model.accept_beats(beats)
    assert [w.record.erased for w in model.words] == [14] * 4
    assert [w.record.erase_limit for w in model.words] == [1] * 4
    assert model.stats["WORDS_ERASE_LIMIT"] == 4


def test_combined_copies_erase_only_where_every_copy_flagged():
    rng = np.random.default_rng(65)
    model = model_with({1: ERASING})
    words = encode_words(ERASING, rng, 4)
    llrs = [channel.clean_llrs(w, 10) for w in words]
    model.accept_beats(top_model.frame_beats(llrs, tag=5, profile=1, copy=0, last_copy=0, erase=[0, 1, 2, 3]))
    model.accept_beats(top_model.frame_beats(llrs, tag=5, profile=1, copy=1, last_copy=1, erase=[0, 5]))
    assert [w.record.erased for w in model.words] == [1, 0, 0, 0]
    assert model.words[0].erased == [0]
    assert all(w.record.copies == 2 and w.record.status == STATUS_OK for w in model.words)


def test_in_lock_zero_llrs_are_erased():
    rng = np.random.default_rng(66)
    model = model_with({1: ERASING, 2: PLAIN})
    words = encode_words(ERASING, rng, 4)
    llrs = [channel.clean_llrs(w) for w in words]
    llrs[2][7] = 0
    model.accept_beats(top_model.frame_beats(llrs, profile=1))
    model.accept_beats(top_model.frame_beats(llrs, profile=2))
    assert [w.record.erased for w in model.words] == [0, 0, 1, 0, 0, 0, 0, 0]
    assert model.stats["ERASED_SYMBOLS"] == 1


def test_aborted_and_bus_error_records_carry_no_erasures():
    rng = np.random.default_rng(67)
    model = model_with({1: ERASING})
    flush = FlushModel(model)
    words = encode_words(ERASING, rng, 4)
    beats = top_model.frame_beats([channel.clean_llrs(w) for w in words], profile=1, erase=range(0, 30))
    model.accept_beats(beats[:50])
    flush.start(issued=0)
    assert model.words and all(w.record.status == STATUS_ABORTED for w in model.words)
    assert all(w.record.erased == 0 and w.record.erase_limit == 0 for w in model.words)
    # 8 or 7 flagged beats and 11 or 12 missing ones per codeword
    assert [w.normal_record.erased for w in model.words] == [19] * 4
    model.mark_bus_error(model.words[0])
    assert model.words[0].record.erased == 0 and model.words[0].record.erase_limit == 0
    # entry counted them all the same
    assert model.stats["ERASED_SYMBOLS"] == 76 and model.stats["WORDS_ERASE_LIMIT"] == 4


def test_recommit_erase_max_is_another_snapshot():
    rng = np.random.default_rng(68)
    model = model_with({1: ERASING})
    words = encode_words(ERASING, rng, 4)
    llrs = [channel.clean_llrs(w) for w in words]
    model.accept_beats(top_model.frame_beats(llrs, tag=3, profile=1, copy=0, last_copy=0))
    model.table.write(1, ERASING.with_(erase_max=4))
    model.commit(1)
    model.accept_beats(top_model.frame_beats(llrs, tag=3, profile=1, copy=1, last_copy=1))
    assert model.stats["COPIES_MISMATCH"] == 1
    # a frame keeps the limit of its own snapshot
    model.accept_beats(top_model.frame_beats(llrs, profile=1, erase=range(0, 20)))
    assert [w.record.erase_limit for w in model.words] == [1] * 4
