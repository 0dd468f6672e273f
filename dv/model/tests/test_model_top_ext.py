"""Extrinsic fields of the top model: PEXT, record bit 71 and the expected slot of each outcome."""

import numpy as np
import reedsolo

from model import channel, extrinsic, records, top_model
from model.flush import aborted_record
from model.hard import PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields


def model_with(fields, index=3, soft_engines=False):
    model = top_model.TopModel(soft_engines=soft_engines)
    model.table.write(index, fields)
    model.commit(index)
    return model


def codewords(fields, count, rng):
    codec = reedsolo.RSCodec(nsym=fields.n - fields.k, nsize=255, fcr=fields.fcr, prim=0x100 | fields.poly,
                             generator=2)
    return [list(codec.encode(bytes(int(v) for v in rng.integers(0, 256, fields.k)))) for _ in range(count)]


def test_pext_register_image():
    fields = ProfileFields(poly=0x1D, n=24, k=16, depth=1, ext_en=1, beta=0x55)
    assert fields.pext == 0x5501
    back = ProfileFields.from_registers(fields.pcode, fields.psoft, 0xFFFF_FFFF)
    assert back.ext_en == 1 and back.beta == 0x7F
    assert ProfileFields.from_registers(fields.pcode, fields.psoft) == fields.with_(ext_en=0, beta=0)


def test_record_bit_71():
    record = records.Record(seq=1, ext_valid=1, flags=0x7F)
    value = record.pack()
    assert value >> 71 & 1 == 1 and value >> 64 & 0xFF == 0xFF
    assert records.Record.unpack(value) == record
    assert records.reserved_bits(value) == 0
    assert records.Record.unpack(1 << 71).ext_valid == 1


def test_hard_words_ext_valid_and_values():
    rng = np.random.default_rng(4)
    fields = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=3, ext_en=1, beta=40)
    model = model_with(fields)
    words = codewords(fields, 3, rng)
    llrs = [channel.clean_llrs(w, 20) for w in words]
    # codeword 2 far past t, so it fails
    llrs[2] = channel.plant_errors(llrs[2], words[2], range(10), rng, magnitude=2)
    model.accept_beats(top_model.frame_beats(llrs, tag=1, profile=3))
    ok, _, failed = model.words
    assert ok.record.status == STATUS_OK and ok.record.ext_valid == 1
    assert failed.record.status == STATUS_FAILED and failed.record.ext_valid == 0
    assert model.extrinsic(failed) is None
    bits = channel.symbol_bits(words[0])
    assert np.array_equal(model.extrinsic(ok), np.where(bits == 1, -40, 40))
    model.mark_bus_error(ok)
    assert ok.record.ext_valid == 0 and model.extrinsic(ok) is None


def test_profile_without_ext_en():
    rng = np.random.default_rng(5)
    fields = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=1, ext_en=0, beta=40)
    model = model_with(fields)
    model.accept_beats(top_model.frame_beats([channel.clean_llrs(codewords(fields, 1, rng)[0])], profile=3))
    word = model.words[0]
    assert word.record.status == STATUS_OK and word.record.ext_valid == 0 and model.extrinsic(word) is None


def test_aborted_and_poisoned_clear_ext_valid():
    record = records.Record(status=STATUS_OK, ext_valid=1)
    assert aborted_record(record).ext_valid == 0
    rng = np.random.default_rng(6)
    fields = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=1, ext_en=1, beta=3)
    model = model_with(fields)
    model.accept_beats(top_model.frame_beats([channel.clean_llrs(codewords(fields, 1, rng)[0])], profile=3))
    model.mark_poisoned(model.words[0])
    assert model.words[0].record.ext_valid == 0


def test_soft_word_uses_last_pass_candidates():
    rng = np.random.default_rng(8)
    fields = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, budget=640, max_list=4, stop_rule=0,
                           ext_en=1, beta=77)
    model = model_with(fields, soft_engines=True)
    found = None
    for _ in range(60):
        word = codewords(fields, 1, rng)[0]
        llrs = channel.plant_errors(channel.clean_llrs(word, 20), word, rng.choice(40, 5, replace=False), rng,
                                    magnitude=2)
        model.accept_beats(top_model.frame_beats([llrs], profile=3))
        last = model.words[-1]
        if last.outcome == "soft" and last.record.status == STATUS_OK:
            found = last
            break
    assert found is not None, "no rescued word in 60 tries"
    assert found.record.path == PATH_SOFT and found.record.ext_valid == 1
    expected = extrinsic.extrinsic_word(found.llrs, found.soft.word, found.soft.trace[-1].candidates, 77)
    assert np.array_equal(model.extrinsic(found), expected)
    model.mark_bypassed(found)
    assert found.record.ext_valid == 0 and model.extrinsic(found) is None


def test_hard_write_of_failed_and_incomplete_words():
    rng = np.random.default_rng(9)
    fields = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=2, ext_en=1, beta=12)
    model = model_with(fields)
    words = codewords(fields, 2, rng)
    llrs = [channel.plant_errors(channel.clean_llrs(w, 20), w, range(12), rng, magnitude=2) for w in words]
    beats = top_model.frame_beats(llrs, profile=3)[:47]
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    model.accept_beats(beats)
    failed, incomplete = model.words
    assert failed.record.status == STATUS_FAILED and not failed.incomplete
    assert incomplete.incomplete and incomplete.result is None
    # d is what the correction stream sends, zero symbols where the codeword has no data
    assert model.hard_sent_word(failed) == list(failed.result.word)
    sent = model.hard_sent_word(incomplete)
    assert sent[23] == 0 and sent[:23] == list(incomplete.hard[:23])
    bits = channel.symbol_bits(sent)
    assert np.array_equal(model.hard_extrinsic(incomplete), np.where(bits == 1, -12, 12))
