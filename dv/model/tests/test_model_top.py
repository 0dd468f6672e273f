"""Frame rules of the top model on small hand-worked cases."""

import numpy as np
import reedsolo

from model import channel, records, top_model
from model.hard import PATH_HARD, PATH_NONE, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields


def model_with(n=24, k=16, depth=3, poly=0x1D, fcr=0, index=2):
    model = top_model.TopModel()
    model.table.write(index, ProfileFields(poly=poly, fcr=fcr, n=n, k=k, depth=depth))
    model.commit(index)
    return model


def codewords(n, k, depth, rng, fcr=0, poly=0x1D):
    codec = reedsolo.RSCodec(nsym=n - k, nsize=255, fcr=fcr, prim=0x100 | poly, generator=2)
    return [list(codec.encode(bytes(int(v) for v in rng.integers(0, 256, k)))) for _ in range(depth)]


def test_interleave_order():
    rng = np.random.default_rng(1)
    words = codewords(24, 16, 3, rng)
    beats = top_model.frame_beats([channel.clean_llrs(w) for w in words], tag=7, profile=2)
    assert len(beats) == 72
    for i, (tdata, tuser, tlast) in enumerate(beats):
        assert channel.unpack_beat(tdata) == list(channel.clean_llrs([words[i % 3][i // 3]])[0])
        assert (tuser >> 23 & 1) == (i == 0) and tlast == (i == 71)
        assert tuser & 0xFFFF == 7 and tuser >> 19 & 0xF == 2


def test_normal_frame_decodes_in_order():
    rng = np.random.default_rng(2)
    model = model_with()
    words = codewords(24, 16, 3, rng)
    model.accept_beats(top_model.frame_beats([channel.clean_llrs(w) for w in words], tag=9, profile=2))
    assert [w.seq for w in model.words] == [0, 1, 2]
    for cw, word in enumerate(model.words):
        assert word.record.status == STATUS_OK and word.record.path == PATH_HARD and word.record.cw == cw
        assert word.slot == words[cw][:16] and word.record.tag == 9 and word.record.k == 16


def test_short_frame_completeness():
    # D = 3, n = 24: codeword c is complete when B > 3 * 23 + c
    rng = np.random.default_rng(3)
    model = model_with()
    words = codewords(24, 16, 3, rng)
    beats = top_model.frame_beats([channel.clean_llrs(w) for w in words], profile=2)[:71]
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    model.accept_beats(beats)
    outcome = [(w.record.status, w.record.path, w.incomplete) for w in model.words]
    assert outcome == [(STATUS_OK, PATH_HARD, False), (STATUS_OK, PATH_HARD, False),
                       (STATUS_FAILED, PATH_NONE, True)]
    assert all(w.record.flags == records.FLAG_LENGTH_ERROR for w in model.words)
    assert model.words[2].slot == words[2][:16]
    assert model.stats["FRAMES_SHORT"] == 1


def test_truncated_frame_fills_zeros():
    rng = np.random.default_rng(4)
    model = model_with()
    words = codewords(24, 16, 3, rng)
    beats = top_model.frame_beats([channel.clean_llrs(w) for w in words], profile=2)[:4]
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    model.accept_beats(beats)
    assert [w.record.status for w in model.words] == [STATUS_FAILED] * 3
    assert model.words[0].slot == [words[0][0], words[0][1]] + [0] * 14
    assert model.words[1].slot == [words[1][0]] + [0] * 15


def test_long_frame_and_dropped_beats():
    rng = np.random.default_rng(5)
    model = model_with()
    words = codewords(24, 16, 3, rng)
    beats = top_model.frame_beats([channel.clean_llrs(w) for w in words], profile=2, tlast=False)
    extra = [(0, 0, False), (0, 0, False), (0, 0, True), (0, 0, False)]
    model.accept_beats(beats + extra)
    assert model.stats["FRAMES_LONG"] == 1 and model.stats["BEATS_DROPPED"] == 4
    assert all(w.record.flags == records.FLAG_LENGTH_ERROR and w.record.status == STATUS_OK for w in model.words)


def test_invalid_frame_and_resident_copy():
    rng = np.random.default_rng(6)
    model = model_with()
    words = codewords(24, 16, 3, rng)
    llrs = [channel.clean_llrs(w) for w in words]
    model.accept_beats(top_model.frame_beats(llrs, profile=5))
    model.accept_beats(top_model.frame_beats(llrs, profile=2, copy=0, last_copy=0))
    model.accept_beats(top_model.frame_beats(llrs, profile=2, tag=3))
    assert model.stats["FRAMES_INVALID"] == 1 and model.stats["FRAMES_ACCEPTED"] == 2
    assert [w.tag for w in model.words] == [3, 3, 3] and model.words[0].seq == 0
    assert [slot.tag for slot in model.combining.slots] == [0]
