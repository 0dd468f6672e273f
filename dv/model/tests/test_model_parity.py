"""Parity rules of the hard path's memories and the PARITY_ERRORS they count."""

from dataclasses import replace

import numpy as np
import pytest
import reedsolo

from model import channel, parity, top_model
from model.hard import PATH_HARD, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_POISONED, FLAG_RETRIED


def test_every_failed_read_counts():
    model = top_model.TopModel()
    parity.count_flips(model, "frame buffer", 256)
    parity.count_flips(model, "combining slot", 128)
    # the reads of both memories meet in many cycles, and each still counts
    assert model.stats["PARITY_ERRORS"] == 2 * 256 + 2 * 128
    assert model.irq_status == top_model.IRQ_PARITY


def test_no_flip_no_count():
    model = top_model.TopModel()
    parity.count_flips(model, "combining slot", 0)
    assert model.stats["PARITY_ERRORS"] == 0 and model.irq_status == 0


# Short word ring and Chien headers
def one_word(n, k, errors, max_list=0, seed=5):
    rng = np.random.default_rng(seed)
    model = top_model.TopModel(soft_engines=True)
    fields = ProfileFields(poly=0x1D, fcr=1, n=n, k=k, depth=1, budget=256, max_list=max_list)
    model.table.write(2, fields)
    model.commit(2)
    codec = reedsolo.RSCodec(nsym=n - k, nsize=255, fcr=1, prim=0x11D, generator=2)
    codeword = list(codec.encode(bytes(int(v) for v in rng.integers(0, 256, k))))
    positions = rng.choice(n, errors, replace=False)
    llrs = channel.plant_errors(channel.clean_llrs(codeword), codeword, positions, rng, magnitude=2)
    model.accept_beats(top_model.frame_beats([llrs], tag=1, profile=2))
    return model, model.words[0], codeword


def test_ring_error_runs_word_again():
    model, word, codeword = one_word(3, 1, errors=1)
    assert word.record.status == STATUS_OK
    parity.read_errors(model, word, "hard word ring", 1)
    record = word.record
    assert record.status == STATUS_OK and record.path == PATH_HARD and record.flags == FLAG_RETRIED
    assert record.corrected == 1 and word.slot == codeword[:1]
    assert model.stats["PARITY_ERRORS"] == 1 and model.irq_status & top_model.IRQ_PARITY


def test_ring_flip_that_stays_fails_one_read():
    # the second run reads the retention store, not the ring
    model, word, codeword = one_word(8, 4, errors=2)
    parity.stored_flip(model, word, "hard word ring")
    assert word.record.status == STATUS_OK and word.record.flags == FLAG_RETRIED
    assert word.slot == codeword[:4] and model.stats["PARITY_ERRORS"] == 1


def test_ring_error_in_second_run_poisons():
    model, word, _ = one_word(3, 1, errors=1)
    parity.read_errors(model, word, "hard word ring", 2)
    record = word.record
    assert record.status == STATUS_FAILED and record.path == PATH_HARD
    assert record.flags == FLAG_POISONED | FLAG_RETRIED and record.corrected == 0
    assert model.stats["PARITY_ERRORS"] == 2


def test_header_read_again_clears():
    model, word, codeword = one_word(40, 32, errors=3)
    before = replace(word.record)
    parity.read_errors(model, word, "Chien header", 1)
    assert word.record == before and word.slot == codeword[:32]
    assert model.stats["PARITY_ERRORS"] == 1 and model.irq_status & top_model.IRQ_PARITY


def test_header_flip_poisons_short_word():
    model, word, codeword = one_word(3, 1, errors=1)
    parity.stored_flip(model, word, "Chien header")
    record = word.record
    assert record.status == STATUS_FAILED and record.path == PATH_HARD and record.flags == FLAG_POISONED
    assert record.corrected == 0 and record.ext_valid == 0
    # the data as read is intact, so the slot keeps the corrected message
    assert word.slot == codeword[:1] and word.writes == [codeword[:1]]
    assert model.stats["PARITY_ERRORS"] == 2


def test_header_flip_stops_escalation():
    model, word, _ = one_word(40, 32, errors=5, max_list=2)
    assert word.escalated and model.stats["WORDS_ESCALATED"] == 1
    parity.stored_flip(model, word, "Chien header")
    record = word.record
    assert record.status == STATUS_FAILED and record.path == PATH_HARD and record.flags == FLAG_POISONED
    assert record.list_size == 0 and record.passes == 0 and not word.escalated
    assert word.outcome == "hard" and len(word.writes) == 1 and model.stats["WORDS_ESCALATED"] == 0
    assert model.stats["PARITY_ERRORS"] == 2


def test_unknown_memory_or_count():
    model, word, _ = one_word(3, 1, errors=0)
    with pytest.raises(ValueError):
        parity.read_errors(model, word, "Chien roots", 1)
    with pytest.raises(ValueError):
        parity.read_errors(model, word, "Chien header", 3)
    assert model.stats["PARITY_ERRORS"] == 0
