"""Test-pattern fallback in the top model: routes, records, slots, counters, parity and flush, against reedsolo."""

import numpy as np
import pytest
import reedsolo

from model import encoder, top_model
from model import test_pattern as tp
from model.flush import ABORTED, FlushModel, counter_bounds
from model.hard import PATH_BYPASS, PATH_HARD, PATH_NONE, PATH_SOFT, STATUS_ABORTED, STATUS_FAILED, STATUS_OK
from model.profiles import (REJECT_ERASE_MAX, REJECT_LIST, REJECT_NONE, REJECT_TP_ETA, CompiledProfile,
                            ProfileFields, reject_reason)
from model.records import (DEFINED_MASK, FLAG_COMBINED, FLAG_POISONED, FLAG_RETRIED, FLAG_SCREENED, FLAG_TIMEOUT,
                           Record, reserved_bits)
from model.top_model import (STATISTICS, TP_STAGE_CHECK, TP_STAGE_COLLECT, TP_STAGE_LOAD, TP_STAGE_STREAM,
                             TP_STATISTICS)

INDEX = 3
# RS(40,32), t = 4
LIST_ZERO = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, budget=640, max_list=0, tp_eta=2)
ENGINE = LIST_ZERO.with_(max_list=1)
BYPASS = LIST_ZERO.with_(max_list=2, overload=1)


def model_with(fields, screen=None):
    model = top_model.TopModel(soft_engines=True)
    model.table.write(INDEX, fields)
    assert model.commit(INDEX) == (1, REJECT_NONE)
    if screen is not None:
        model.screen_threshold = screen
    return model


def codec(fields):
    return reedsolo.RSCodec(nsym=fields.n - fields.k, nsize=255, fcr=fields.fcr, prim=0x100 | fields.poly,
                            generator=2)


def reedsolo_decodes(fields, word):
    try:
        codec(fields).decode(bytearray(int(v) for v in word))
    except reedsolo.ReedSolomonError:
        return False
    return True


def llrs_of(symbols, magnitudes):
    bits = (np.asarray(symbols, dtype=np.int64)[:, None] >> np.arange(8)) & 1
    return np.where(bits == 1, -magnitudes, magnitudes).astype(np.int64)


def beyond_reach(fields, seed, wrong=4, magnitude=20, low=1):
    """A codeword with ``wrong`` whole-symbol errors and one more at bit 3 of symbol 0, its least reliable
    bit. The hard word is t + 1 errors away, pattern 1 is t away."""
    rng = np.random.default_rng(seed)
    profile = CompiledProfile(fields, INDEX)
    sent = encoder.encode(profile, rng.integers(0, 256, fields.k).tolist())
    symbols = list(sent)
    magnitudes = np.full((fields.n, 8), magnitude, dtype=np.int64)
    for j in rng.choice(np.arange(1, fields.n), wrong, replace=False):
        symbols[j] ^= int(rng.integers(1, 256))
    symbols[0] ^= 1 << 3
    magnitudes[0, 3] = low
    return sent, llrs_of(symbols, magnitudes)


def within_reach(fields, seed, wrong=2, magnitude=10, weak=None):
    """A codeword with ``wrong`` whole-symbol errors, every bit at ``magnitude`` except the errors' bits at
    ``weak`` when given."""
    rng = np.random.default_rng(seed)
    profile = CompiledProfile(fields, INDEX)
    sent = encoder.encode(profile, rng.integers(0, 256, fields.k).tolist())
    symbols = list(sent)
    magnitudes = np.full((fields.n, 8), magnitude, dtype=np.int64)
    for j in rng.choice(fields.n, wrong, replace=False):
        symbols[j] ^= int(rng.integers(1, 256))
        if weak is not None:
            magnitudes[j] = weak
    return sent, llrs_of(symbols, magnitudes)


def send(model, llrs, tag=1):
    model.accept_beats(top_model.frame_beats([llrs], tag=tag, profile=INDEX))
    return model.words[-1]


def tp_stats(model):
    return {name: model.stats[name] for name in TP_STATISTICS}


def counts(**values):
    return {name: values.get(name, 0) for name in TP_STATISTICS}


# Registers, compile rule and record layout

def test_ptp_register_and_rule_9():
    fields = ProfileFields.from_registers(LIST_ZERO.pcode, LIST_ZERO.psoft, ptp=0xFFFF_FFF3)
    assert fields.tp_eta == 3 and fields.ptp == 3 and LIST_ZERO.ptp == 2
    assert ProfileFields.from_registers(LIST_ZERO.pcode, LIST_ZERO.psoft).tp_eta == 0
    assert reject_reason(LIST_ZERO.with_(tp_eta=4)) == REJECT_NONE
    assert reject_reason(LIST_ZERO.with_(tp_eta=5)) == REJECT_TP_ETA
    assert reject_reason(LIST_ZERO.with_(tp_eta=7)) == REJECT_TP_ETA
    # the specification's examples
    rs3 = ProfileFields(poly=0x1D, n=3, k=1, depth=1)
    assert reject_reason(rs3.with_(tp_eta=3)) == REJECT_NONE
    assert reject_reason(rs3.with_(tp_eta=4)) == REJECT_TP_ETA
    rs33 = ProfileFields(poly=0x1D, n=33, k=1, depth=1, erase_en=1, erase_max=30)
    assert reject_reason(rs33.with_(tp_eta=3)) == REJECT_NONE
    assert reject_reason(rs33.with_(tp_eta=4)) == REJECT_TP_ETA
    # N - ERASE_MAX applies only with ERASE_EN, and rule 9 comes after rules 7 and 8
    assert reject_reason(rs33.with_(tp_eta=4, erase_en=0)) == REJECT_NONE
    assert reject_reason(rs33.with_(tp_eta=5, max_list=5)) == REJECT_LIST
    assert reject_reason(rs33.with_(tp_eta=5, erase_max=31)) == REJECT_ERASE_MAX
    assert CompiledProfile(LIST_ZERO.with_(tp_eta=4)).tp_eta == 4


def test_record_fields_tp_route_and_found():
    record = Record(seq=5, tp_route=3, tp_found=16)
    value = record.pack()
    assert value >> 105 & 3 == 3 and value >> 107 & 0x1F == 16
    assert Record.unpack(record.to_bytes()) == record
    assert reserved_bits(value) == 0
    assert DEFINED_MASK >> 105 & 0x7F == 0x7F and DEFINED_MASK >> 112 == 0
    assert reserved_bits(1 << 112) == 1 << 112
    with pytest.raises(ValueError):
        Record(tp_found=32).pack()
    with pytest.raises(ValueError):
        Record(tp_route=4).pack()
    assert tp.TpRecord is Record


# List size 0 route

def test_list_zero_route_releases_the_winner():
    model = model_with(LIST_ZERO)
    sent, llrs = beyond_reach(LIST_ZERO, 1)
    word = send(model, llrs)
    hard = [int(v) for v in word.hard]
    # independently: t + 1 errors, out of reach of a bounded-distance decoder, and one bit flip brings it back
    assert not reedsolo_decodes(LIST_ZERO, hard)
    flipped = list(hard)
    flipped[0] ^= 1 << 3
    assert reedsolo_decodes(LIST_ZERO, flipped)
    assert word.result.status == STATUS_FAILED

    assert word.outcome == "test-pattern" and word.tp_route == tp.ROUTE_LIST_ZERO and word.escalated
    assert model.tp_routes(word) == {tp.ROUTE_LIST_ZERO}
    record = word.record
    assert (record.status, record.path, record.tp_route) == (STATUS_OK, PATH_SOFT, 2)
    assert record.tp_found == word.tp.found >= 1
    assert (record.list_size, record.passes, record.flags) == (0, 0, 0)
    assert record.corrected == sum(1 for a, b in zip(sent, hard) if a != b) == 5
    # the hard path's speculative write, then the fallback's
    assert word.writes == [list(word.result.word[:32]), sent[:32]]
    assert word.slot == sent[:32]
    assert bytes(codec(LIST_ZERO).encode(bytes(word.slot))) == bytes(sent)
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)
    assert model.stats["WORDS_ESCALATED"] == 0 and not word.handed
    model.record_answered(record)
    assert model.stats["WORDS_OK"] == 1


def test_list_zero_without_eta_fails_on_the_hard_path():
    model = model_with(LIST_ZERO.with_(tp_eta=0))
    _, llrs = beyond_reach(LIST_ZERO, 1)
    word = send(model, llrs)
    assert word.outcome == "hard" and word.tp is None and not word.escalated
    assert (word.record.status, word.record.path, word.record.tp_route, word.record.tp_found) == (1, 0, 0, 0)
    assert model.tp_routes(word) == set()
    assert tp_stats(model) == counts()


def test_words_that_never_escalate_stay_out():
    model = model_with(LIST_ZERO.with_(erase_en=1, erase_max=2))
    sent, llrs = within_reach(LIST_ZERO, 2)
    ok = send(model, llrs)
    assert ok.outcome == "hard" and ok.record.status == STATUS_OK and ok.record.tp_route == 0

    # over ERASE_MAX
    _, llrs = beyond_reach(LIST_ZERO, 3)
    llrs[5:8] = 0
    over = send(model, llrs, tag=2)
    assert over.record.erase_limit and over.outcome == "hard" and model.tp_routes(over) == set()

    # incomplete
    _, llrs = beyond_reach(LIST_ZERO, 4)
    beats = top_model.frame_beats([llrs], tag=3, profile=INDEX)[:30]
    model.accept_beats(beats[:-1] + [(beats[-1][0], beats[-1][1], True)])
    short = model.words[-1]
    assert short.incomplete and short.outcome == "none" and short.record.tp_route == 0

    # poisoned before the escalation: back on the hard path, nothing counted
    _, llrs = beyond_reach(LIST_ZERO, 5)
    poisoned = send(model, llrs, tag=4)
    assert poisoned.outcome == "test-pattern"
    model.mark_poisoned(poisoned)
    record = poisoned.record
    assert (record.status, record.path, record.tp_route, record.tp_found) == (STATUS_FAILED, PATH_HARD, 0, 0)
    assert record.flags == FLAG_POISONED and poisoned.writes == [poisoned.writes[0]]
    assert model.tp_routes(poisoned) == set()
    assert tp_stats(model) == counts()


def test_list_zero_turned_away_on_a_bypass_profile():
    fields = LIST_ZERO.with_(overload=1)
    model = model_with(fields)
    _, llrs = beyond_reach(fields, 6)
    word = send(model, llrs)
    assert word.outcome == "test-pattern"
    model.mark_turned_away(word)
    record = word.record
    assert (record.status, record.path, record.tp_route, record.tp_found) == (STATUS_FAILED, PATH_BYPASS, 0, 0)
    assert word.outcome == "bypass" and word.writes == [word.writes[0]] and word.slot == word.writes[0]
    assert tp_stats(model) == counts(TP_TURNED_AWAY=1)
    # the bench sees the fallback after all
    model.mark_test_pattern(word, tp.ROUTE_LIST_ZERO)
    assert word.record.tp_route == 2 and tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)


def test_no_pattern_decoded():
    model = model_with(LIST_ZERO)
    # eight whole-symbol errors: no pattern of two bit flips comes within reach
    _, llrs = beyond_reach(LIST_ZERO, 7, wrong=8, low=20)
    word = send(model, llrs)
    assert word.tp.found == 0
    record = word.record
    assert (record.status, record.path, record.tp_route, record.tp_found, record.corrected) == (1, 1, 2, 0, 0)
    assert word.writes[1] == [int(v) for v in word.hard[:32]]
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_FAILED=1)


def test_screen_refuses_the_winner():
    # two strong errors: the hard path corrects them, its screen fires, and the fallback's winner is the same
    model = model_with(LIST_ZERO, screen=24)
    sent, llrs = within_reach(LIST_ZERO, 8, wrong=2, magnitude=28)
    word = send(model, llrs)
    assert word.result.screened and word.outcome == "test-pattern"
    assert word.tp.winner.word == list(sent) and word.tp.screened
    record = word.record
    assert (record.status, record.path, record.tp_route, record.corrected) == (STATUS_FAILED, PATH_SOFT, 2, 0)
    assert record.flags == FLAG_SCREENED and record.tp_found == word.tp.found
    assert word.slot == [int(v) for v in word.hard[:32]]
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_SCREENED=1)
    assert model.stats["WORDS_SCREENED"] == 1


def test_hard_screened_word_released_keeps_the_flag():
    model = model_with(LIST_ZERO, screen=24)
    sent, llrs = within_reach(LIST_ZERO, 8, wrong=2, magnitude=28)
    word = send(model, llrs)
    assert word.result.screened and word.tp.screened
    # SCREEN_THR raised past every reliability before the fallback decodes the word
    word.tp = None
    word.screen_threshold = 0xFF
    model.mark_test_pattern(word, tp.ROUTE_LIST_ZERO)
    record = word.record
    assert not word.tp.screened and word.slot == sent[:32]
    assert (record.status, record.flags, record.corrected) == (STATUS_OK, FLAG_SCREENED, 2)
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)
    assert model.stats["WORDS_SCREENED"] == 1


# Engine-failure route

def test_engine_failure_route():
    model = model_with(ENGINE)
    sent, llrs = beyond_reach(ENGINE, 1)
    word = send(model, llrs)
    assert word.soft.status == "FAILED"
    assert word.outcome == "test-pattern" and word.tp_route == 3 and word.handed
    record = word.record
    assert (record.status, record.path, record.tp_route) == (STATUS_OK, PATH_SOFT, 3)
    assert (record.list_size, record.passes) == (word.soft.list_size, word.soft.passes) != (0, 0)
    # the engine writes nothing for a word it handed over
    assert word.writes == [list(word.result.word[:32]), sent[:32]]
    assert model.stats["WORDS_ESCALATED"] == 1
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)
    assert model.tp_routes(word) == {3}

    # turned away: the engine streams its hard decisions and completes FAILED
    model.mark_turned_away(word)
    record = word.record
    assert word.outcome == "soft"
    assert (record.status, record.path, record.tp_route, record.tp_found) == (STATUS_FAILED, PATH_SOFT, 0, 0)
    assert word.writes == [list(word.result.word[:32]), [int(v) for v in word.hard[:32]]]
    assert model.stats["WORDS_ESCALATED"] == 1
    assert tp_stats(model) == counts(TP_TURNED_AWAY=1)


def test_engine_ok_never_reaches_the_fallback():
    model = model_with(ENGINE.with_(max_list=4))
    sent, llrs = within_reach(ENGINE, 10, wrong=5, magnitude=20, weak=1)
    word = send(model, llrs)
    assert word.result.status == STATUS_FAILED and word.soft.status == "OK" and word.slot == sent[:32]
    assert word.outcome == "soft" and word.record.tp_route == 0 and model.tp_routes(word) == set()
    assert tp_stats(model) == counts()


def test_watchdog_abort_hands_over():
    model = model_with(ENGINE)
    model.on_escalate = lambda word: "timeout"
    sent, llrs = beyond_reach(ENGINE, 1)
    word = send(model, llrs)
    record = word.record
    assert word.outcome == "test-pattern" and word.timed_out
    assert (record.status, record.tp_route, record.list_size, record.flags) == (STATUS_OK, 3, 0, 0)
    # the passes started are the bench's to read
    assert word.loose_fields == ("passes",)
    assert model.stats["WORDS_ESCALATED"] == 1 and tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)

    model.mark_turned_away(word)
    record = word.record
    assert word.outcome == "timeout" and record.flags == FLAG_TIMEOUT and record.tp_route == 0
    assert (record.status, record.path) == (STATUS_FAILED, PATH_SOFT) and word.writes == [word.writes[0]]
    assert tp_stats(model) == counts(TP_TURNED_AWAY=1)


def test_watchdog_abort_without_eta():
    model = model_with(ENGINE.with_(tp_eta=0))
    model.on_escalate = lambda word: "timeout"
    _, llrs = beyond_reach(ENGINE, 1)
    word = send(model, llrs)
    assert word.outcome == "timeout" and word.record.flags == FLAG_TIMEOUT and tp_stats(model) == counts()


# Bypass route

def test_bypass_route():
    model = model_with(BYPASS)
    sent, llrs = beyond_reach(BYPASS, 11)
    word = send(model, llrs)
    # the engine's outcome is the default, the fallback's is load-dependent
    assert tp.ROUTE_BYPASS in model.tp_routes(word)
    before = word.outcome
    model.mark_test_pattern(word, tp.ROUTE_BYPASS)
    record = word.record
    assert before in ("soft", "test-pattern")
    assert (record.status, record.path, record.tp_route, record.list_size, record.passes) == (0, 1, 1, 0, 0)
    assert word.slot == sent[:32] and word.writes[1] == sent[:32]
    assert model.stats["WORDS_ESCALATED"] == 0 and not word.handed
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)

    # both queues full: FAILED with path bypass, turned away
    model.mark_bypassed(word)
    record = word.record
    assert (record.status, record.path, record.tp_route, record.tp_found) == (STATUS_FAILED, PATH_BYPASS, 0, 0)
    assert tp_stats(model) == counts(TP_TURNED_AWAY=1)


def test_bypass_without_eta_is_not_turned_away():
    model = model_with(BYPASS.with_(tp_eta=0))
    model.on_escalate = lambda word: "bypass"
    _, llrs = beyond_reach(BYPASS, 11)
    word = send(model, llrs)
    assert word.outcome == "bypass" and tp_stats(model) == counts()
    with pytest.raises(ValueError):
        model.mark_test_pattern(word, tp.ROUTE_BYPASS)


def test_flags_carried_and_bad_route():
    model = model_with(LIST_ZERO)
    _, llrs = beyond_reach(LIST_ZERO, 1)
    word = send(model, llrs)
    model.mark_retried(word)
    word.record.flags |= FLAG_COMBINED
    model.mark_test_pattern(word, tp.ROUTE_LIST_ZERO)
    assert word.record.flags == FLAG_RETRIED | FLAG_COMBINED
    with pytest.raises(ValueError):
        model.mark_test_pattern(word, 0)
    # setting the same outcome again counts once
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)


# Extrinsic output

def extrinsic_by_rule(llrs, d, others, beta):
    """The values of Extrinsic output, computed bit by bit from the metric's definition."""
    llrs = np.asarray(llrs, dtype=np.int64)
    hard_bits = llrs < 0

    def metric(word):
        bits = (np.asarray(word)[:, None] >> np.arange(8)) & 1
        return int(np.abs(llrs)[(bits == 1) != hard_bits].sum())

    best = metric(d)
    values = np.zeros(llrs.shape, dtype=np.int64)
    for j in range(llrs.shape[0]):
        for b in range(8):
            v = d[j] >> b & 1
            sign = 1 - 2 * v
            rivals = [metric(c) for c in others if c[j] >> b & 1 != v]
            if rivals:
                values[j, b] = max(-127, min(127, sign * (min(rivals) - best) - int(llrs[j, b])))
            else:
                values[j, b] = sign * beta
    return values


def test_extrinsic_of_a_fallback_word():
    fields = LIST_ZERO.with_(tp_eta=4, ext_en=1, beta=40)
    model = model_with(fields)
    sent, llrs = beyond_reach(fields, 12, wrong=4, low=2)
    word = send(model, llrs)
    assert word.record.status == STATUS_OK and word.record.ext_valid == 1
    # C from reedsolo: every pattern's bounded-distance decode, distinct, ranked by metric then pattern
    result = word.tp
    found = {}
    for pattern in range(16):
        candidate = tp.pattern_word(result.positions.hard, result.tests, result.flips, pattern)
        try:
            _, full, _ = codec(fields).decode(bytearray(candidate))
        except reedsolo.ReedSolomonError:
            continue
        full = [int(v) for v in full]
        if sum(1 for a, b in zip(full, candidate) if a != b) <= 4:
            found.setdefault(tuple(full), pattern)
    assert len(found) == word.record.tp_found
    hard_bits = np.asarray(llrs) < 0
    metric = {c: int(np.abs(llrs)[((np.asarray(c)[:, None] >> np.arange(8)) & 1 == 1) != hard_bits].sum())
              for c in found}
    ranked = sorted(found, key=lambda c: (metric[c], found[c]))
    assert list(ranked[0]) == sent
    expected = extrinsic_by_rule(llrs, sent, [list(c) for c in ranked[1:5]], 40)
    assert np.array_equal(model.extrinsic(word), expected)
    competitors, _ = model.extrinsic_competition(word)
    assert competitors == min(4, len(found) - 1)


def test_extrinsic_none_when_failed():
    fields = LIST_ZERO.with_(ext_en=1, beta=3)
    model = model_with(fields)
    _, llrs = beyond_reach(fields, 7, wrong=8, low=20)
    word = send(model, llrs)
    assert word.record.status == STATUS_FAILED and model.extrinsic(word) is None


# Parity

def test_parity_restart_then_poison_before_selection():
    model = model_with(LIST_ZERO)
    sent, llrs = beyond_reach(LIST_ZERO, 1)
    word = send(model, llrs)
    assert model.tp_parity_error(word, TP_STAGE_LOAD) == "restarted"
    assert word.record.flags == FLAG_RETRIED and word.record.status == STATUS_OK and word.slot == sent[:32]
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)
    assert model.irq_status & top_model.IRQ_PARITY

    assert model.tp_parity_error(word, TP_STAGE_COLLECT) == "poisoned"
    record = word.record
    assert (record.status, record.path, record.tp_route, record.tp_found) == (STATUS_FAILED, PATH_SOFT, 2, 0)
    assert record.flags == FLAG_RETRIED | FLAG_POISONED and record.corrected == 0 and record.ext_valid == 0
    assert word.writes[1] == [int(v) for v in word.hard[:32]]
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_FAILED=1)
    model.record_answered(record)
    assert model.stats["WORDS_POISONED"] == 1


def test_parity_on_a_word_retried_before():
    model = model_with(LIST_ZERO)
    _, llrs = beyond_reach(LIST_ZERO, 1)
    word = send(model, llrs)
    # the correction stream ran it again, so the fallback's first error poisons it
    model.mark_retried(word)
    assert model.tp_parity_error(word, TP_STAGE_CHECK) == "poisoned"
    assert word.record.flags == FLAG_RETRIED | FLAG_POISONED
    # the release check comes after the selection
    assert word.record.tp_found == word.tp.found >= 1


def test_parity_in_release_stream():
    model = model_with(LIST_ZERO)
    sent, llrs = beyond_reach(LIST_ZERO, 1)
    word = send(model, llrs)
    assert model.tp_parity_error(word, TP_STAGE_STREAM) == "poisoned"
    record = word.record
    assert record.flags == FLAG_POISONED and record.status == STATUS_FAILED and record.tp_found >= 1
    # the stream sent the winner's bytes
    assert word.slot == sent[:32] and word.writes[1] == sent[:32]
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_FAILED=1)
    with pytest.raises(ValueError):
        model.tp_parity_error(word, "release")


def test_parity_outside_the_fallback_is_refused():
    model = model_with(LIST_ZERO.with_(tp_eta=0))
    _, llrs = beyond_reach(LIST_ZERO, 1)
    with pytest.raises(ValueError):
        model.tp_parity_error(send(model, llrs), TP_STAGE_LOAD)


def test_engine_poison_keeps_the_word_from_the_fallback():
    model = model_with(ENGINE)
    _, llrs = beyond_reach(ENGINE, 1)
    word = send(model, llrs)
    model.mark_poisoned(word, retried=True, in_soft_pass=True)
    record = word.record
    assert word.outcome == "soft" and record.tp_route == 0 and record.path == PATH_SOFT
    assert record.flags == FLAG_POISONED | FLAG_RETRIED and model.tp_routes(word) == set()
    assert tp_stats(model) == counts()


# Bus errors and flush

def test_bus_error_survives_an_outcome_change():
    model = model_with(BYPASS)
    _, llrs = beyond_reach(BYPASS, 11)
    word = send(model, llrs)
    model.mark_bus_error(word)
    model.mark_test_pattern(word, tp.ROUTE_BYPASS)
    record = word.record
    assert record.status == STATUS_FAILED and record.flags & (1 << 5) and record.ext_valid == 0
    # TP_OK counts the fallback's result before the output
    assert tp_stats(model) == counts(TP_TAKEN=1, TP_OK=1)


def test_flush_aborts_fallback_words():
    model = model_with(LIST_ZERO)
    words = [send(model, beyond_reach(LIST_ZERO, seed)[1], tag=seed) for seed in (1, 2, 3)]
    flush = FlushModel(model)
    flush.start(issued=1)
    aborted = Record(seq=1, tag=2, profile=INDEX, status=STATUS_ABORTED, path=PATH_NONE, copies=1, k=32)
    assert FlushModel.expected(words[1], aborted) == aborted
    assert words[1].record.tp_route == 0 and words[1].flush == ABORTED
    FlushModel.expected(words[2], words[2].record)
    bounds = counter_bounds(words)
    assert bounds["TP_TAKEN"] == (2, 3) and bounds["TP_OK"] == (2, 2)
    assert bounds["TP_TURNED_AWAY"] == (0, 0) and bounds["TP_FAILED"] == (0, 0)


def test_statistics_addresses():
    assert [STATISTICS[name] for name in TP_STATISTICS] == [0x0E0, 0x0E4, 0x0E8, 0x0EC, 0x0F0]
    assert max(STATISTICS.values()) == 0x0F0 and len(set(STATISTICS.values())) == len(STATISTICS)
