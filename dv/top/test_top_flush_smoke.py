"""Flush smoke tests at the top level: nothing in flight, under traffic, and of a halted output.

The model knows nothing of flushes, so these tests close the model's open frame at the flush and
take an ABORTED record for any word that was not final when the flush started.
"""

import cocotb
from cocotb.triggers import RisingEdge

from model.hard import PATH_NONE, STATUS_ABORTED
from model.profiles import ProfileFields
from model.records import Record
from model.top_model import IRQ_FLUSH_DONE

from tb import (CTRL, CTRL_IN_EN, IRQ_STATUS, PROD_IDX, STATUS, STATUS_DMA_HALTED, STATUS_INPUT_IDLE, Bench,
                standard_setup)
from traffic import random_frame

HARD = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4)
SOFT = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=4, budget=256, max_list=1, stop_rule=0, overload=0)
CTRL_FLUSH = 1 << 4
STATUS_FLUSH_ACTIVE = 1 << 0
WORDS_ABORTED = 0x0B4
FLUSH_WORDS = 0x0C8
# statistics that a flush makes timing-dependent: a word drained from the escalation queue is never
# handed to an engine, and the model has no flush counter
FLUSH_LOOSE_STATS = ("WORDS_ESCALATED", "FLUSH_WORDS")


class FlushBench(Bench):
    """The bench, taking ABORTED records for words that a flush may end."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.abortable_from = None
        self.must_abort = set()
        self.aborted = []

    def _record_burst(self, burst, size):
        record = Record.unpack(burst.beats[0][0])
        seq = len(self.records)
        if seq < len(self.model.words):
            word = self.model.words[seq]
            if record.status == STATUS_ABORTED:
                self.check(self.abortable_from is not None and seq >= self.abortable_from,
                           f"record {seq} ABORTED, but its word was final before the flush")
                word.record = Record(seq=word.record.seq, tag=word.tag, cw=word.cw, profile=word.profile.index,
                                     copies=word.record.copies, status=STATUS_ABORTED, path=PATH_NONE, k=word.k)
                word.outcome = "aborted"
                word.slot_unchecked = True
                word.loose = ()
                self.aborted.append(seq)
            else:
                self.check(seq not in self.must_abort, f"record {seq} not ABORTED, but its word entered in a flush")
        super()._record_burst(burst, size)

    @staticmethod
    def sequences(word):
        if word.outcome == "aborted":
            # the hard write always happens, an aborted engine may not have written
            first = word.writes[0] if word.writes else list(word.slot)
            return [[first], [first, first]]
        return Bench.sequences(word)


async def start_flush_bench(dut, **options):
    bench = FlushBench(dut, **options)
    await bench.start()
    return bench


def close_model_frame(model):
    """The flush closes the open frame as a tlast would, without a FRAMES_SHORT count."""
    before = len(model.words)
    frame = model.open
    if frame is not None:
        model.open = None
        model.frames.append(frame)
        if frame.copy == 0 and frame.last_copy == 1:
            model._release(frame, length_error=True)
        else:
            model.stats["FRAMES_UNCOMBINED"] += 1
    if model.dropping == "invalid":
        model.dropping = None
    return range(before, len(model.words))


async def flush(bench, abortable_from=None, bound=200000):
    """Write CTRL.FLUSH, close the model's frame once the input has stopped, and wait for the end.
    Words from abortable_from on (by default those without a record yet) may complete ABORTED."""
    bench.abortable_from = len(bench.records) if abortable_from is None else abortable_from
    await bench.write(CTRL, CTRL_IN_EN | CTRL_FLUSH)
    start = bench.cycle
    for _ in range(2):
        await RisingEdge(bench.dut.clk)
    closed = close_model_frame(bench.model)
    bench.must_abort.update(closed)
    while (await bench.read(CTRL)) & CTRL_FLUSH:
        bench.check(bench.cycle - start < bound, f"flush still running after {bound} cycles")
        if bench.errors:
            raise AssertionError(f"{len(bench.errors)} checks failed, first: {bench.errors[0]}")
    bench.model.irq_status |= IRQ_FLUSH_DONE
    return bench.cycle - start, len(closed)


async def check_flush_counters(bench):
    aborted = await bench.read(WORDS_ABORTED)
    flushed = await bench.read(FLUSH_WORDS)
    bench.check(aborted == len(bench.aborted), f"WORDS_ABORTED {aborted}, {len(bench.aborted)} ABORTED records")
    bench.check(flushed == aborted, f"FLUSH_WORDS {flushed}, WORDS_ABORTED {aborted}")


@cocotb.test()
async def test_flush_smoke_nothing_in_flight(dut):
    """A flush with nothing in flight ends within 64 cycles, sets FLUSH_DONE, aborts nothing and
    leaves the input enabled; a second flush behaves the same."""
    bench = await start_flush_bench(dut)
    await standard_setup(bench, {3: HARD})
    for attempt in range(2):
        await bench.write(CTRL, CTRL_IN_EN | CTRL_FLUSH)
        start = bench.cycle
        # STATUS is read after CTRL, so that it is never older than the CTRL read that ends the loop
        while True:
            ctrl = await bench.read(CTRL)
            status = await bench.read(STATUS)
            if not ctrl & CTRL_FLUSH:
                break
            bench.check(bench.cycle - start < 64, f"flush {attempt} still running after 64 cycles")
        bench.check(not status & STATUS_FLUSH_ACTIVE, "FLUSH_ACTIVE still set after CTRL.FLUSH dropped")
        irq = await bench.read(IRQ_STATUS)
        bench.check(irq & IRQ_FLUSH_DONE, f"flush {attempt}: FLUSH_DONE not set ({irq:#x})")
        await bench.write(IRQ_STATUS, IRQ_FLUSH_DONE)
        bench.check((await bench.read(STATUS)) & STATUS_INPUT_IDLE, "input not idle after the flush")
        bench.check((await bench.read(CTRL)) & CTRL_IN_EN, "IN_EN lost by the flush")
        bench.check(await bench.read(WORDS_ABORTED) == 0, "words aborted with nothing in flight")
        bench.check(await bench.read(FLUSH_WORDS) == 0, "FLUSH_WORDS counted with nothing in flight")
        bench.check(await bench.read(PROD_IDX) == 0, "PROD_IDX moved")
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} checks failed, first: {bench.errors[0]}")


@cocotb.test()
async def test_flush_under_traffic(dut):
    """A flush in the middle of a frame, with hard and escalating words in flight: the open frame
    closes and completes ABORTED, final words keep their outcome, and the input resumes after it."""
    bench = await start_flush_bench(dut, stall=0.05)
    await standard_setup(bench, {3: HARD, 5: SOFT})
    for frame in range(6):
        index, fields = (5, SOFT) if frame % 2 else (3, HARD)
        errors = fields.n - fields.k if index == 5 else None
        bench.send_beats(random_frame(bench, index, fields, tag=frame, max_errors=errors))
    # the flush lands inside the fifth frame
    await bench.wait_for(lambda: bench.model.beat_count >= 4 * 160 + 70, "the fifth frame")
    cycles, closed = await flush(bench)
    dut._log.info(f"flush took {cycles} cycles and closed a frame of {closed} words")
    bench.check(closed == 4, f"the flush closed {closed} words, expected the open frame's 4")
    for frame in range(6, 9):
        bench.send_beats(random_frame(bench, 3, HARD, tag=frame))
    await bench.drain(bound=20000)
    await check_flush_counters(bench)
    await bench.finish(skip_stats=FLUSH_LOOSE_STATS)
    dut._log.info(f"ABORTED records: {bench.aborted}")
    bench.check(len(bench.aborted) >= 4, "fewer ABORTED records than words of the closed frame")


@cocotb.test()
async def test_flush_halted_output(dut):
    """A flush of a halted output writes the failed record again first, then the words that waited
    behind it, and leaves the output running."""
    bench = await start_flush_bench(dut)
    await standard_setup(bench, {3: HARD})
    bench.inject_slverr("record", 7)
    for frame in range(2):
        bench.send_beats(random_frame(bench, 3, HARD, tag=frame))
    await bench.wait_for(lambda: len(bench.record_bursts) >= 8 and bench.record_bursts[7].b_cycle >= 0,
                         "the failing record")
    for _ in range(50):
        await RisingEdge(dut.clk)
    bench.check((await bench.read(STATUS)) & STATUS_DMA_HALTED, "output not halted")
    bench.send_beats(random_frame(bench, 3, HARD, tag=2))
    await bench.wait_for(lambda: bench.soft.empty() and not bench.soft.active, "the third frame")
    for _ in range(200):
        await RisingEdge(dut.clk)
    # the failed record is written again under its own sequence number
    bench.records = bench.records[:7]
    cycles, closed = await flush(bench, abortable_from=8)
    dut._log.info(f"flush of the halted output took {cycles} cycles")
    bench.check(closed == 0, "the flush closed a frame")
    await bench.drain()
    bench.check(not (await bench.read(STATUS)) & STATUS_DMA_HALTED, "still halted after the flush")
    await check_flush_counters(bench)
    await bench.finish(skip_stats=FLUSH_LOOSE_STATS)
