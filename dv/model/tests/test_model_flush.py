"""Flush outcomes of the top model."""

import numpy as np
import reedsolo

from model import channel, top_model
from model.flush import ABORTED, EITHER, FlushModel, aborted_record, counter_bounds
from model.hard import PATH_NONE, STATUS_ABORTED, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_SCREENED

FIELDS = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=3)


def frames(count, rng, errors=0):
    codec = reedsolo.RSCodec(nsym=8, nsize=255, fcr=0, prim=0x11D, generator=2)
    out = []
    for tag in range(count):
        llrs = []
        for _ in range(FIELDS.depth):
            word = list(codec.encode(bytes(int(v) for v in rng.integers(0, 256, FIELDS.k))))
            positions = rng.choice(FIELDS.n, errors, replace=False) if errors else []
            llrs.append(channel.plant_errors(channel.clean_llrs(word), word, positions, rng, magnitude=2))
        out.append(top_model.frame_beats(llrs, tag=tag, profile=2))
    return out


def flushed_model(issued):
    rng = np.random.default_rng(5)
    model = top_model.TopModel(soft_engines=True)
    model.table.write(2, FIELDS)
    model.commit(2)
    first, second, third = frames(3, rng, errors=1)
    model.accept_beats(first + second + third[:20])
    flush = FlushModel(model)
    assert flush.start(issued)
    return model, flush


def test_partial_frame_aborted_and_not_short():
    model, _ = flushed_model(issued=2)
    assert len(model.words) == 9
    assert model.stats["FRAMES_SHORT"] == 0 and model.stats["WORDS_ENTERED"] == 9
    for word in model.words[6:]:
        assert word.flush == ABORTED and word.slot_undefined
        assert word.record.status == STATUS_ABORTED and word.record.path == PATH_NONE
        assert word.record.flags == 0 and word.record.corrected == 0 and word.record.k == FIELDS.k
        assert word.record.seq == word.seq and word.record.cw == word.cw and word.record.tag == 2
    assert [getattr(w, "flush", None) for w in model.words[:6]] == [None, None] + [EITHER] * 4


def test_either_takes_the_seen_outcome():
    model, _ = flushed_model(issued=0)
    normal = model.words[0].record
    assert FlushModel.expected(model.words[0], normal) == normal
    assert model.words[0].flush == EITHER
    seen = aborted_record(model.words[1].record)
    assert FlushModel.expected(model.words[1], seen) == seen and model.words[1].flush == ABORTED
    # a wrong ABORTED record does not match the expected one
    wrong = aborted_record(model.words[2].record)
    wrong.corrected = 1
    assert FlushModel.expected(model.words[2], wrong) != wrong


def test_second_write_and_end():
    model, flush = flushed_model(issued=0)
    assert not flush.start(0) and flush.flushes == 1
    flush.end()
    assert model.irq_status & top_model.IRQ_FLUSH_DONE and not flush.active


def test_counters_and_bounds():
    model, _ = flushed_model(issued=0)
    for word in model.words:
        FlushModel.expected(word, word.record)
        model.record_answered(word.record)
    assert model.stats["WORDS_ABORTED"] == 3 and model.stats["FLUSH_WORDS"] == 3
    assert model.stats["WORDS_OK"] == 6
    bounds = counter_bounds(model.words)
    assert bounds["WORDS_ESCALATED"] == (0, 0)
    screened = sum(1 for w in model.words[:6] if w.record.flags & FLAG_SCREENED)
    assert bounds["WORDS_SCREENED"][0] == screened


def test_status_values():
    assert (STATUS_OK, STATUS_FAILED, STATUS_ABORTED) == (0, 1, 2)
