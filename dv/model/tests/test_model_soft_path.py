"""Soft path of the top model (TopModel(soft_engines=True)) against galois and reedsolo."""

import galois
import numpy as np
import pytest
import reedsolo

from model import channel, top_model
from model.hard import PATH_BYPASS, PATH_HARD, PATH_NONE, PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_LENGTH_ERROR, FLAG_POISONED, FLAG_SCREENED, FLAG_TIMEOUT
from model.soft_pass import LLR_LSB_NATS

# use case 1 code: RS(40,32), x^8 + x^4 + x^3 + x^2 + 1, fcr 1
RS40 = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=8, budget=640, max_list=4, stop_rule=0)
EBN0_DB = 6.2
INDEX = 3


def model_with(fields, soft=True, index=INDEX, screen=None):
    model = top_model.TopModel(soft_engines=soft)
    model.table.write(index, fields)
    model.commit(index)
    if screen is not None:
        model.screen_threshold = screen
    return model


def reference(fields):
    gf = galois.GF(2**8, irreducible_poly=0x100 | fields.poly)
    rs = galois.ReedSolomon(255, 255 - (fields.n - fields.k), c=fields.fcr, field=gf, alpha=gf(2))
    return rs, gf


def encoder(fields):
    codec = reedsolo.RSCodec(nsym=fields.n - fields.k, nsize=255, fcr=fields.fcr, prim=0x100 | fields.poly,
                             generator=2)
    return lambda message: list(codec.encode(bytes(int(v) for v in message)))


def awgn_words(fields, count, seed):
    """Codewords and their 6-bit LLRs, BPSK over AWGN at EBN0_DB, quantized as in soft_pass.rst."""
    rng = np.random.default_rng(seed)
    encode = encoder(fields)
    sigma = np.sqrt(1.0 / (2.0 * (fields.k / fields.n) * 10 ** (EBN0_DB / 10)))
    sent = [encode(rng.integers(0, 256, fields.k)) for _ in range(count)]
    return sent, [channel.awgn_llrs(word, sigma, rng) for word in sent]


def run_frames(model, fields, llrs, index=INDEX):
    depth = fields.depth
    for start in range(0, len(llrs), depth):
        model.accept_beats(top_model.frame_beats(llrs[start:start + depth], tag=start // depth, profile=index))
    return model.words


def zero_syndromes(rs, gf, word, n):
    # shortened word: the leading zeros of the mother code are implied
    return not rs.detect(gf(np.concatenate([np.zeros(255 - n, dtype=np.int64), np.asarray(word)])))


def reliability_metric(llr, word):
    """Sum of |LLR| over the bits where the word differs from the hard decisions (soft_pass.rst, Selection)."""
    llr = np.asarray(llr)
    hard_bits = (llr < 0).astype(np.int64)
    bits = (np.asarray(word, dtype=np.int64)[:, None] >> np.arange(8)) & 1
    return int((np.abs(llr) * (bits != hard_bits)).sum())


@pytest.fixture(scope="module")
def awgn_run():
    sent, llrs = awgn_words(RS40, 480, seed=2024)
    model = model_with(RS40)
    run_frames(model, RS40, llrs)
    return sent, llrs, model


def test_switch_off_keeps_hard_outcomes():
    sent, llrs = awgn_words(RS40, 160, seed=7)
    words = run_frames(model_with(RS40, soft=False), RS40, llrs)
    failed = [w for w in words if w.record.status == STATUS_FAILED]
    assert failed, "no hard failure at this seed"
    for word in words:
        assert word.record.path == PATH_HARD and word.record.list_size == 0 and word.record.passes == 0
        assert not word.escalated and word.soft is None


def test_switch_on_same_as_off_without_escalation():
    # MAX_LIST 0: nothing escalates, so every record and slot is the switch-off one
    fields = RS40.with_(max_list=0)
    _, llrs = awgn_words(fields, 160, seed=7)
    off = model_with(fields, soft=False)
    on = model_with(fields, soft=True)
    run_frames(off, fields, llrs)
    run_frames(on, fields, llrs)
    assert any(w.record.status == STATUS_FAILED for w in on.words)
    for a, b in zip(off.words, on.words):
        assert a.record == b.record and list(a.slot) == list(b.slot)
        assert not b.escalated and len(b.writes) == 1
    assert on.stats["WORDS_ESCALATED"] == 0


def test_escalation_set_is_hard_failures(awgn_run):
    sent, llrs, model = awgn_run
    rs, gf = reference(RS40)
    escalated = 0
    for word in model.words:
        received = np.concatenate([np.zeros(255 - RS40.n, dtype=np.int64), np.asarray(word.hard)])
        _, errors = rs.decode(gf(received), errors=True)
        galois_failed = int(errors) < 0
        screened = bool(word.record.flags & FLAG_SCREENED)
        assert word.escalated == (galois_failed or screened), f"word {word.seq}"
        escalated += word.escalated
        if not word.escalated:
            assert word.record.path == PATH_HARD and word.record.status == STATUS_OK
            assert len(word.writes) == 1 and word.writes[0] == list(word.slot)
    assert escalated == model.stats["WORDS_ESCALATED"] > 0


def test_soft_records_and_slots(awgn_run):
    sent, llrs, model = awgn_run
    rs, gf = reference(RS40)
    k = RS40.k
    rescued = escalated = 0
    for word, codeword, llr in zip(model.words, sent, llrs):
        if not word.escalated:
            continue
        escalated += 1
        record = word.record
        assert record.path == PATH_SOFT and 1 <= record.list_size <= RS40.max_list
        assert 1 <= record.passes <= record.list_size
        # first write is the hard path's output: the hard decisions when the locator was rejected
        if word.result.locator_rejected:
            assert word.writes[0] == [int(v) for v in word.hard[:k]]
        assert len(word.writes) == 2 and word.writes[1] == list(word.slot)
        if record.status == STATUS_OK:
            released = word.soft.word
            assert zero_syndromes(rs, gf, released, RS40.n)
            assert list(word.slot) == list(released[:k])
            assert record.corrected == sum(1 for a, b in zip(released, word.hard) if a != b)
            # at this noise level no wrong word is released (soft_pass.rst, Measured rescue)
            assert list(released) == list(codeword)
            rescued += 1
        else:
            assert record.status == STATUS_FAILED and record.corrected == 0
            assert list(word.slot) == [int(v) for v in word.hard[:k]]
    assert escalated > 0 and 3 * rescued >= escalated, f"{rescued} of {escalated} rescued"


def test_stop_rule_budget_and_list_reach_the_soft_pass():
    fields = RS40.with_(budget=300, max_list=2, stop_rule=1)
    model = model_with(fields)
    assert model.soft_profile(model.table.snapshot(INDEX)) == {
        "poly": 0x1D, "fcr": 1, "n": 40, "k": 32, "budget": 300, "max_list": 2, "stop_rule": "B",
        "erase_en": False}
    _, llrs = awgn_words(fields, 320, seed=11)
    words = run_frames(model, fields, llrs)
    soft = [w for w in words if w.escalated]
    assert soft
    for word in soft:
        # rule B never stops at L = 1, so the word reaches list size 2
        assert word.record.list_size == 2


def test_screened_correctable_word_escalates():
    # t = 4 errors on reliable positions: galois corrects them, the screen fires
    fields = RS40.with_(depth=1)
    rs, gf = reference(fields)
    rng = np.random.default_rng(3)
    codeword = encoder(fields)(rng.integers(0, 256, fields.k))
    llr = channel.plant_errors(channel.clean_llrs(codeword, 31), codeword, [1, 9, 20, 35], rng, magnitude=31)
    model = model_with(fields)
    word = run_frames(model, fields, [llr])[0]
    received = np.concatenate([np.zeros(255 - fields.n, dtype=np.int64), np.asarray(word.hard)])
    galois_message = [int(v) for v in rs.decode(gf(received))][-fields.k:]
    assert galois_message == codeword[:fields.k]
    assert word.record.flags & FLAG_SCREENED and word.escalated and word.record.path == PATH_SOFT
    assert model.stats["WORDS_SCREENED"] == 1 and model.stats["WORDS_ESCALATED"] == 1
    # the hard write holds the corrected message, the second the soft result
    assert word.writes[0] == galois_message
    if word.record.status == STATUS_OK:
        assert zero_syndromes(rs, gf, word.soft.word, fields.n)
        # released word is at least as reliable as the sent codeword
        assert reliability_metric(llr, word.soft.word) <= reliability_metric(llr, codeword)
    else:
        assert list(word.slot) == [int(v) for v in word.hard[:fields.k]]


def test_incomplete_and_poisoned_words_not_escalated():
    fields = RS40.with_(depth=2)
    rng = np.random.default_rng(4)
    encode = encoder(fields)
    llrs = []
    for _ in range(2):
        codeword = encode(rng.integers(0, 256, fields.k))
        llrs.append(channel.plant_errors(channel.clean_llrs(codeword, 20), codeword,
                                         rng.choice(fields.n, 7, replace=False), rng, magnitude=2))
    model = model_with(fields)
    beats = top_model.frame_beats(llrs, profile=INDEX)[:-1]   # codeword 1 misses its last symbol
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    model.accept_beats(beats)
    complete, incomplete = model.words
    assert incomplete.incomplete and not incomplete.escalated
    assert incomplete.record.path == PATH_NONE and incomplete.record.status == STATUS_FAILED
    assert incomplete.record.flags == FLAG_LENGTH_ERROR and incomplete.record.list_size == 0
    # a complete codeword of the short frame escalates and keeps the length-error flag
    assert complete.escalated and complete.record.path == PATH_SOFT
    assert complete.record.flags & FLAG_LENGTH_ERROR
    assert model.stats["WORDS_ESCALATED"] == 1
    # poisoned before escalation: FAILED on the hard path, not counted as escalated
    model.mark_poisoned(complete)
    assert not complete.escalated and complete.record.path == PATH_HARD
    assert complete.record.flags & FLAG_POISONED and complete.record.status == STATUS_FAILED
    assert complete.record.list_size == 0 and complete.record.passes == 0 and len(complete.writes) == 1
    assert model.stats["WORDS_ESCALATED"] == 0


def test_bypass_and_timeout_events():
    fields = RS40.with_(overload=1)
    _, llrs = awgn_words(fields, 480, seed=2024)
    events = {}

    def on_escalate(word):
        events[word.seq] = "bypass" if len(events) % 2 == 0 else "timeout"
        return events[word.seq]

    model = model_with(fields)
    model.on_escalate = on_escalate
    words = run_frames(model, fields, llrs)
    assert "bypass" in events.values() and "timeout" in events.values()
    for word in words:
        event = events.get(word.seq)
        if event is None:
            continue
        record = word.record
        assert record.status == STATUS_FAILED and record.corrected == 0 and word.soft is None
        assert list(word.slot) == word.writes[0] and len(word.writes) == 1
        if event == "bypass":
            assert record.path == PATH_BYPASS and not record.flags & FLAG_TIMEOUT
            assert record.list_size == 0 and record.passes == 0 and word.loose_fields == ()
        else:
            assert record.path == PATH_SOFT and record.flags & FLAG_TIMEOUT
            assert set(word.loose_fields) == {"list_size", "passes"}
    # a timed-out word was handed to an engine, a bypassed one was not
    assert model.stats["WORDS_ESCALATED"] == sum(1 for e in events.values() if e == "timeout")


def test_bypass_observed_after_the_soft_result():
    fields = RS40.with_(overload=1)
    _, llrs = awgn_words(fields, 480, seed=2024)
    model = model_with(fields)
    words = run_frames(model, fields, llrs)
    soft = [w for w in words if w.escalated]
    before = model.stats["WORDS_ESCALATED"]
    model.mark_bypassed(soft[0])
    assert soft[0].record.path == PATH_BYPASS and soft[0].record.list_size == 0
    assert list(soft[0].slot) == soft[0].writes[0] and len(soft[0].writes) == 1
    assert model.stats["WORDS_ESCALATED"] == before - 1


def test_llr_scale_matches_the_specification():
    # one LSB is 0.5 nat: u = (2 y / sigma^2) / 0.5, rounded half away from zero, clipped to 6 bits
    assert LLR_LSB_NATS == channel.LLR_LSB_NATS == 0.5
    assert list(channel.quantize(np.array([0.5, -0.5, 1.49, 40.0, -40.0]))) == [1, -1, 1, 31, -32]
