"""Flush of the top model with combining slots resident."""

import numpy as np
import reedsolo

from model import channel, top_model
from model.combining import LATE, OPENED, SINGLE
from model.flush import ABORTED, EITHER, FlushModel
from model.hard import PATH_NONE, STATUS_ABORTED
from model.profiles import ProfileFields
from model.records import FLAG_COMBINED

FIELDS = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=3)


def copy_frame(rng, tag, copy, last_copy):
    codec = reedsolo.RSCodec(nsym=8, nsize=255, fcr=0, prim=0x11D, generator=2)
    llrs = [channel.clean_llrs(list(codec.encode(bytes(int(v) for v in rng.integers(0, 256, FIELDS.k)))))
            for _ in range(FIELDS.depth)]
    return top_model.frame_beats(llrs, tag=tag, profile=2, copy=copy, last_copy=last_copy)


def resident_model(rng):
    """Tags 0x11 (two copies), 0x12 (one) and 0x13 (two) resident, then a single copy and a cut copy 1 of 0x12."""
    model = top_model.TopModel(soft_engines=True)
    model.table.write(2, FIELDS)
    model.commit(2)
    for tag, copy in ((0x11, 0), (0x12, 0), (0x11, 1), (0x13, 0), (0x13, 1)):
        model.accept_beats(copy_frame(rng, tag, copy, 0))
    model.accept_beats(copy_frame(rng, 0x20, 0, 1))
    model.accept_beats(copy_frame(rng, 0x12, 1, 0)[:30])
    return model


def test_slots_released_aborted_in_opened_order():
    rng = np.random.default_rng(7)
    model = resident_model(rng)
    assert len(model.words) == FIELDS.depth and len(model.combining.slots) == 3
    flush = FlushModel(model)
    assert flush.start(issued=0)

    assert not model.combining.slots
    assert [w.flush for w in model.words[:3]] == [EITHER] * 3
    released = model.words[3:]
    assert [(w.tag, w.cw) for w in released] == [(tag, cw) for tag in (0x11, 0x12, 0x13) for cw in range(3)]
    for word in released:
        assert word.flush == ABORTED and word.slot_undefined
        record = word.record
        assert record.status == STATUS_ABORTED and record.path == PATH_NONE and record.flags == 0
        assert record.copies == 2 and record.seq == word.seq and record.k == FIELDS.k
        # the normal record kept the combined flag, the ABORTED one clears every flag
        assert word.normal_record.flags & FLAG_COMBINED
    stats = model.stats
    assert (stats["SLOTS_EVICTED"], stats["SLOTS_TIMEOUT"], stats["FRAMES_SHORT"]) == (0, 0, 0)
    assert list(model.combining.released) == [0x11, 0x12, 0x13]


def test_released_tags_late_after_the_flush():
    rng = np.random.default_rng(8)
    model = resident_model(rng)
    FlushModel(model).start(issued=0)
    flush_end = len(model.combining.log)
    model.accept_beats(copy_frame(rng, 0x13, 2, 1))
    model.accept_beats(copy_frame(rng, 0x11, 0, 0))
    model.accept_beats(copy_frame(rng, 0x12, 0, 1))
    model.accept_beats(copy_frame(rng, 0x30, 0, 0))
    outcomes = [entry[3] for entry in model.combining.log[flush_end:]]
    assert outcomes == [LATE, LATE, SINGLE, OPENED]
    assert model.stats["COPIES_LATE"] == 2 and model.combining.resident(0x30) is not None
