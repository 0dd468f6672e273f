"""Parity flips in the memories that an extrinsic-enabled word's extrinsic reads."""

import cocotb
import numpy as np

from ext_faults_bench import (ExtTrace, HeldFlip, WordRams, candidate_set, check_written_once,
                              competitor_words, enable_parity_irq, model_word)
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_POISONED, FLAG_RETRIED
from model.top_model import frame_beats
from tb import standard_setup, start_bench
from test_top_parity import (PARITY_ERRORS, clear_word, find_written, finish_with_count, flip, hard_symbol, memory,
                             planted_word, poison, rescued_words, retention_word, retry)

INDEX = 2
HARD = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=1, ext_en=1, beta=16)
# one pass, so the word RAM holds the released word from its rebuild until the check
SOFT = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, budget=640, max_list=1, stop_rule=0, overload=0,
                     ext_en=1, beta=100)
# rule B at list size 2 keeps a second candidate in the last pass of some faded words
COMPETING = ProfileFields(poly=0x1D, fcr=1, n=24, k=12, depth=1, budget=640, max_list=2, stop_rule=1, overload=0,
                          ext_en=1, beta=40)
RETENTION_SLOTS = 16
HARD_BUFFER_SLOTS = 4
LLR_MASK = (1 << 64) - 1


async def parity_start(dut, fields):
    bench = await start_bench(dut)
    trace = ExtTrace(bench)
    await standard_setup(bench, {INDEX: fields})
    await enable_parity_irq(bench)
    return bench, trace


def retention_arrays(dut, address):
    arrays = [memory(dut, "retention store", slot=slot) for slot in range(RETENTION_SLOTS)]
    clear_word(arrays, address)
    return arrays


def expect_record(bench, status, path, flags):
    record = bench.model.words[0].record
    bench.check(record.status == status and record.path == path and record.flags == flags, f"model: {record}")


async def finish(bench, trace, parity_errors):
    trace.finish()
    await finish_with_count(bench, parity_errors)


# Correction stream
@cocotb.test()
async def test_ext_parity_hard_retention_unread(dut):
    """A retention flip under a hard word that completes OK: the first run reads no LLR sums, so the word
    completes OK without a flag and no parity error is counted."""
    bench, trace = await parity_start(dut, HARD)
    llrs = planted_word(HARD, bench.rng, 2)
    # the last symbol, which the old rule read last
    last = HARD.n - 1
    retention = retention_arrays(dut, last)
    bench.send_beats(frame_beats([llrs], profile=INDEX, tag=0x11))
    array = await find_written(bench, retention, last, LLR_MASK, retention_word(llrs[last]))
    flip(array, last)
    await bench.drain(bound=20000)
    expect_record(bench, STATUS_OK, PATH_HARD, 0)
    check_written_once(bench, trace, 0)
    trace.finish()
    errors = await bench.read(PARITY_ERRORS)
    bench.check(errors == 0, f"PARITY_ERRORS {errors}: the correction stream read the retention store")
    # the flipped word goes back before the final checks, so that nothing later meets it
    flip(array, last)
    await bench.finish()


@cocotb.test()
async def test_ext_parity_hard_buffer_mid_word(dut):
    """A hard word buffer error halfway through the message: the second run sends the rest alone."""
    bench, trace = await parity_start(dut, HARD)
    llrs = planted_word(HARD, bench.rng, 2)
    retry(bench, 0)
    middle = HARD.k // 2
    octet = llrs[middle]
    buffers = [memory(dut, "hard word buffer", slot=slot) for slot in range(HARD_BUFFER_SLOTS)]
    clear_word(buffers, middle)
    bench.send_beats(frame_beats([llrs], profile=INDEX, tag=0x12))
    reliability = int(np.abs(octet).min())
    array = await find_written(bench, buffers, middle, 0xFFFF, hard_symbol(octet) << 8 | reliability)
    flip(array, middle)
    await bench.drain(bound=20000)
    expect_record(bench, STATUS_OK, PATH_HARD, FLAG_RETRIED)
    check_written_once(bench, trace, 0)
    await finish(bench, trace, 1)


# Soft engine's check of the released word
async def soft_check_case(dut, fields, stimulus, places):
    """One escalated word. Once the word RAMs hold the whole candidate set of the last pass,
    ``places(holders, slot)`` names the words to flip until the parity interrupt, from the word RAM
    slots that hold each word of C (d first) and the retention store array that holds the word."""
    bench, trace = await parity_start(dut, fields)
    llrs = stimulus(bench.rng)
    word = model_word(fields, llrs)
    words = candidate_set(word)
    dut._log.info("soft word: %d passes, list size %d, %d words in C", word.soft.passes, word.soft.list_size,
                  len(words))
    retry(bench, 0)
    rams = WordRams(bench, fields.n)
    last = fields.n - 1
    retention = retention_arrays(dut, last)
    bench.send_beats(frame_beats([llrs], profile=INDEX, tag=0x20))
    slot = await find_written(bench, retention, last, LLR_MASK, retention_word(llrs[last]))
    holders = await rams.wait_all(words)
    held = HeldFlip(bench, places(holders, slot))
    dut._log.info("flipped %d memory words at cycle %d", held.flips, bench.cycle)
    await bench.drain(bound=20000)
    held.stop()
    bench.check(held.seen, "no parity interrupt after the flip")
    expect_record(bench, STATUS_OK, PATH_SOFT, FLAG_RETRIED)
    await finish(bench, trace, 1)


@cocotb.test()
async def test_ext_parity_soft_retention_in_check(dut):
    """The LLR sums of the last symbol, which the check reads after the pass."""
    last = SOFT.n - 1
    await soft_check_case(dut, SOFT, lambda rng: rescued_words(SOFT, rng, 1)[0],
                          lambda holders, slot: [(slot, last)])


@cocotb.test()
async def test_ext_parity_soft_competitor_in_check(dut):
    """The last symbol of every slot that holds a competitor of the released word."""
    last = COMPETING.n - 1
    await soft_check_case(dut, COMPETING, lambda rng: competitor_words(COMPETING, rng, 1)[0],
                          lambda holders, slot: [(array, last) for found in holders[1:] for array in found])


@cocotb.test()
async def test_ext_parity_soft_released_parity_positions(dut):
    """Positions k to n - 1 of the released word, which only its extrinsic reads."""
    positions = range(SOFT.k, SOFT.n)
    await soft_check_case(dut, SOFT, lambda rng: rescued_words(SOFT, rng, 1)[0],
                          lambda holders, slot: [(array, j) for array in holders[0] for j in positions])
