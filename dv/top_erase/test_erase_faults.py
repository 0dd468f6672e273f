"""Erasures under memory parity errors, flush, reset and a recommit of ERASE_MAX."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import erase_stimulus  # noqa: F401  (puts dv/top on the path)
from erase_stimulus import FramePlan, reach
from model.hard import PATH_HARD, PATH_SOFT, STATUS_ABORTED, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_POISONED, FLAG_RETRIED
from model.top_model import IRQ_PARITY, STATISTICS, TopModel

from flush_bench import FlushDriver
from random_traffic import CommitTracker
from tb import IRQ_ENABLE, IRQ_STATUS, PROD_IDX, perase, start_bench, standard_setup
from test_top_flush import check_flush_outcomes
from test_top_parity import (PARITY_ERRORS, clear_word, find_written, finish_with_count, flip, irq_seen, memory,
                             poison, retention_word, retry)

HARD = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=1, erase_en=1, erase_max=6)
SOFT = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, budget=640, max_list=2, stop_rule=0, overload=0,
                     erase_en=1, erase_max=6)
HARD_BUFFER_SLOTS = 4
RETENTION_SLOTS = 16
# hard word buffer entry: erased mark above the hard symbol and the reliability
ERASED_ENTRY = 1 << 16
ENTRY_MASK = (1 << 17) - 1
LLR_MASK = (1 << 64) - 1


async def wait_cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)


def erased_word(fields, rng, erased, errors):
    """LLRs and flagged symbols of one word: the given symbols flagged, ``errors`` weak errors elsewhere."""
    plan = FramePlan(fields, rng)
    plan.erase_symbols(0, erased)
    plan.plant(0, errors)
    return plan


def rescued_with_erasures(fields, rng, erased):
    """A word with these erasures that fails the hard decoder and that the soft pass releases OK."""
    while True:
        plan = erased_word(fields, rng, erased, reach(fields, len(erased)) + 1)
        model = TopModel(soft_engines=True)
        model.table.write(0, fields)
        model.commit(0)
        model.accept_beats(plan.beats(index=0))
        word = model.words[0]
        if word.escalated and word.record.path == PATH_SOFT and word.record.status == STATUS_OK:
            return plan


async def parity_start(dut, fields, index=2):
    bench = await start_bench(dut)
    await standard_setup(bench, {index: fields})
    await bench.write(IRQ_ENABLE, IRQ_PARITY)
    return bench


# Parity

async def hard_buffer_case(dut, retention_too):
    fields = HARD
    bench = await parity_start(dut, fields)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    last = fields.n - 1
    # the last symbol erased, a retention word with data well before it
    kept = 20
    plan = erased_word(fields, rng, [3, 4, 5, last], 1)
    if retention_too:
        poison(bench, 0, retried=True)
    else:
        retry(bench, 0)
    hard_buffers = [memory(dut, "hard word buffer", slot=slot) for slot in range(HARD_BUFFER_SLOTS)]
    retention = [memory(dut, "retention store", slot=slot) for slot in range(RETENTION_SLOTS)]
    clear_word(hard_buffers, last)
    clear_word(retention, kept)
    plan.send(bench, tag=2, index=2)
    if retention_too:
        array = await find_written(bench, retention, kept, LLR_MASK, retention_word(plan.llrs[0][kept]))
        flip(array, kept)
    array = await find_written(bench, hard_buffers, last, ENTRY_MASK, ERASED_ENTRY)
    flip(array, last)
    await bench.drain(bound=20000)
    return bench


@cocotb.test()
async def test_erase_parity_hard_buffer_retry(dut):
    """A flip in the hard word buffer entry of an erased symbol: the second run rebuilds the mark from the sums."""
    bench = await hard_buffer_case(dut, retention_too=False)
    record = bench.model.words[0].record
    bench.check((record.status, record.flags, record.erased) == (STATUS_OK, FLAG_RETRIED, 4), f"model: {record}")
    await finish_with_count(bench, 1)


@cocotb.test()
async def test_erase_parity_hard_buffer_and_retention(dut):
    """The second run meets a retention flip too: poisoned and retried, ERASED still f."""
    bench = await hard_buffer_case(dut, retention_too=True)
    record = bench.model.words[0].record
    bench.check((record.status, record.path, record.flags, record.erased)
                == (STATUS_FAILED, PATH_HARD, FLAG_POISONED | FLAG_RETRIED, 4), f"model: {record}")
    await finish_with_count(bench, 2)


@cocotb.test()
async def test_erase_parity_retention_hard_extrinsic(dut):
    """A retention flip under a hard word of an EXT_EN profile that completes OK is never read, so it
    neither retries nor fails the word."""
    fields = HARD.with_(ext_en=1, beta=30)
    bench = await parity_start(dut, fields)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    kept = fields.n - 2
    plan = erased_word(fields, rng, [0, 1, 2, 3], 1)
    retention = [memory(dut, "retention store", slot=slot) for slot in range(RETENTION_SLOTS)]
    clear_word(retention, kept)
    plan.send(bench, tag=5, index=2)
    array = await find_written(bench, retention, kept, LLR_MASK, retention_word(plan.llrs[0][kept]))
    flip(array, kept)
    await bench.drain(bound=20000)
    record = bench.model.words[0].record
    bench.check((record.status, record.path, record.flags, record.ext_valid) == (STATUS_OK, PATH_HARD, 0, 1),
                f"model: {record}")
    bench.check(await bench.read(PARITY_ERRORS) == 0, "PARITY_ERRORS counts a read of the retention store")
    # restore the word so that no later read meets the flip
    flip(array, kept)
    await bench.finish()


@cocotb.test()
async def test_erase_parity_retention_soft_once(dut):
    """A retention flip read by the soft pass of a word with erasures: the pass restarts, OK and retried."""
    fields = SOFT
    bench = await parity_start(dut, fields)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    # three erasures leave the engine room for the three errors (n - k - 2 - f = 3)
    plan = rescued_with_erasures(fields, rng, [10, 11, 12])
    retry(bench, 0)
    position = fields.n - 2
    retention = [memory(dut, "retention store", slot=slot) for slot in range(RETENTION_SLOTS)]
    clear_word(retention, position)
    plan.send(bench, tag=3, index=2)
    array = await find_written(bench, retention, position, LLR_MASK, retention_word(plan.llrs[0][position]))
    flip(array, position)
    bench.check(await irq_seen(bench), "no parity error from the retention store")
    flip(array, position)
    await bench.drain(bound=20000)
    record = bench.model.words[0].record
    bench.check((record.status, record.path, record.flags, record.erased) == (STATUS_OK, PATH_SOFT, FLAG_RETRIED, 3),
                f"model: {record}")
    await finish_with_count(bench, 1)


# Flush and reset

BURSTY = ProfileFields(poly=0x1D, fcr=1, n=48, k=32, depth=8, budget=400, max_list=2, stop_rule=0, overload=0,
                       erase_en=1, erase_max=10)


def burst_frame(fields, rng, start, length, extra=1):
    """A frame with one lock loss of ``length`` beats from ``start`` and errors up to reach + ``extra``."""
    plan = FramePlan(fields, rng)
    plan.erase_burst(start, length)
    for cw in range(fields.depth):
        f = len(plan.erased_symbols(cw))
        plan.plant(cw, int(rng.integers(0, reach(fields, f) + extra + 1)))
    return plan


@cocotb.test()
async def test_erase_flush_mid_burst(dut):
    """A flush written while the input is inside a lock loss: ABORTED records carry ERASED 0 and ERASE_LIMIT 0,
    the counters follow word entry, and flagged traffic after the flush decodes as usual."""
    fields = BURSTY
    bench = await start_bench(dut)
    await standard_setup(bench, {1: fields})
    driver = FlushDriver(bench)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    beats = fields.n * fields.depth
    for frame in range(4):
        burst_frame(fields, rng, 100 + 20 * frame, 8 * fields.erase_max + frame).send(
            bench, tag=0x300 + frame, index=1)
    # inside frame 2's burst
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= 2 * beats + 100 + 40 + 30, "frame 2's lock loss",
                         bound=20000)
    start = await driver.write()
    await driver.wait_end(bound=20000)
    await bench.drain(bound=40000)
    aborted = [w for w in bench.model.words if w.record.status == STATUS_ABORTED]
    dut._log.info("ERASE_FLUSH written at cycle %d: %d words, %d ABORTED", start, len(bench.model.words), len(aborted))
    bench.check(aborted, "stimulus: no word ABORTED by the flush")

    for frame in range(2):
        burst_frame(fields, rng, 50, 8 * fields.erase_max + 2).send(bench, tag=0x380 + frame, index=1)
    await bench.drain(bound=40000)
    check_flush_outcomes(bench)
    await driver.check_counters()


@cocotb.test()
async def test_erase_reset_mid_burst(dut):
    """Reset inside a lock loss, a flagged frame offered and a PERASE read set up in the first cycle after release."""
    fields = BURSTY
    bench = await start_bench(dut, soft_pause=0.05)
    await standard_setup(bench, {1: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    beats = fields.n * fields.depth
    for frame in range(3):
        burst_frame(fields, rng, 150, 8 * fields.erase_max + 1).send(bench, tag=0x400 + frame, index=1)
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= beats + 150 + 20, "frame 1's lock loss",
                         bound=20000)
    bench.consumer.kill()
    offered = burst_frame(fields, rng, 0, 8 * fields.erase_max, extra=0)

    def offer():
        offered.send(bench, tag=0x4FF, index=1)
    await bench.reset(mid_cycle=True, before_release=offer)
    rdata, error, waits = await bench.apb(perase(1), setup_now=True)
    bench.check(rdata == 0 and not error, f"PERASE 1 read {rdata:#x} in the first cycle after reset ({waits} waits)")
    for _ in range(20):
        await RisingEdge(dut.clk)
        bench.check(not int(dut.s_axis_soft_tready.value), "the soft input is ready before its enable")
    for name in ("ERASED_SYMBOLS", "WORDS_ERASED", "WORDS_ERASE_LIMIT", "WORDS_ENTERED"):
        value = await bench.read(STATISTICS[name])
        bench.check(value == 0, f"{name} reads {value} after the reset")
    for address, expected in ((PROD_IDX, 0), (IRQ_STATUS, 0)):
        value = await bench.read(address)
        bench.check(value == expected, f"register {address:#05x} reads {value:#x} after the reset")

    await standard_setup(bench, {1: fields})
    await bench.drain(bound=20000)
    words = bench.model.words
    bench.check(len(words) == fields.depth and all(w.record.erased == fields.erase_max for w in words),
                f"stimulus: the offered frame gave {[w.record.erased for w in words]}")
    await bench.finish()


# Recommit

@cocotb.test()
async def test_erase_max_recommit_under_traffic(dut):
    """ERASE_MAX and ERASE_EN recommitted while frames stream: each frame keeps its own snapshot's limit."""
    fields = ProfileFields(poly=0x2D, fcr=3, n=32, k=20, depth=4, erase_en=1, erase_max=6)
    bench = await start_bench(dut)
    await standard_setup(bench, {9: fields})
    tracker = CommitTracker(bench)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    settings = [(1, 4), (1, 10), (0, 10), (1, 0), (1, 6), (1, 8)]
    sent = 0
    for step, (erase_en, erase_max) in enumerate(settings):
        for _ in range(3):
            plan = FramePlan(fields, rng)
            for cw in range(fields.depth):
                f = int(rng.integers(0, 9))
                start = int(rng.integers(0, fields.n - f + 1))
                plan.erase_symbols(cw, range(start, start + f))
                plan.plant(cw, int(rng.integers(0, reach(fields, f) + 1)))
            plan.send(bench, tag=sent & 0xFFFF, index=9)
            sent += 1
        # the commit lands while these frames are still being taken
        await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= (sent - 2) * fields.n * fields.depth,
                             "frames under way", bound=20000)
        await tracker.recommit(9, fields.with_(erase_en=erase_en, erase_max=erase_max))
    await bench.drain(bound=20000)
    limits = {(w.profile.erase_en, w.profile.erase_max) for w in bench.model.words}
    dut._log.info("ERASE_RECOMMIT %d words over snapshots %s, %d over the limit", len(bench.model.words),
                  sorted(limits), sum(1 for w in bench.model.words if w.record.erase_limit))
    bench.check(len(limits) >= 4, f"stimulus: words of {len(limits)} snapshots only")
    await bench.finish()
