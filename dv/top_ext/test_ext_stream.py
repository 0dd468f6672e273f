"""Extrinsic output over a stream: ring wrap under a lagging consumer, flush, and an iterated frame."""

import cocotb
import numpy as np

import ext_stimulus as stim
from model import extrinsic
from model.hard import STATUS_ABORTED, STATUS_OK
from model.profiles import ProfileFields
from model.top_model import frame_beats

from tb import EXT_BASE, start_bench, standard_setup
from test_top_flush_smoke import FLUSH_LOOSE_STATS, check_flush_counters, flush, start_flush_bench

RING = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=8, ext_en=1, beta=60)
RING_SOFT = ProfileFields(poly=0x4D, fcr=1, n=24, k=12, depth=4, budget=640, max_list=2, stop_rule=0,
                          ext_en=1, beta=11)
PLAIN = ProfileFields(poly=0x2B, fcr=2, n=30, k=22, depth=4)


@cocotb.test()
async def test_ext_ring_wrap_lagging_consumer(dut):
    """N = 64 with a consumer 40 records behind: the ring wraps more than twice and the window's
    last places hold extrinsic writes, which must stay inside it."""
    bench = await start_bench(dut, stall=0.05)
    profiles = {0: RING, 1: RING_SOFT, 2: PLAIN}
    await standard_setup(bench, profiles, ring_log2=6, consumer=False)
    consumer = cocotb.start_soon(bench.run_consumer(period=24, lag=40))
    rng = np.random.default_rng(7100)
    tag = 0x800
    for frame in range(22):
        index = (0, 1, 0, 2)[frame % 4]
        fields = profiles[index]
        t = (fields.n - fields.k) // 2
        if index == 1:
            words = [stim.faded(fields, rng, int(rng.integers(t + 1, 2 * t))) if cw % 2 else
                     stim.planted(fields, rng, int(rng.integers(0, t + 1))) for cw in range(fields.depth)]
        else:
            words = [stim.planted(fields, rng, int(rng.integers(0, t + 2))) for _ in range(fields.depth)]
        tag = stim.send_words(bench, index, fields, words, tag)
    await bench.drain(bound=40000)
    consumer.cancel()
    await bench.consume(0)

    size = 64
    reach = max((b.seq - b.cons_at_issue) & 0xFFFFFFFF for b in bench.ext_bursts if hasattr(b, "seq"))
    wraps = len(bench.model.words) // size
    dut._log.info("%d words, %d wraps, deepest extrinsic write %d past CONS_IDX", len(bench.model.words),
                  wraps, reach)
    bench.check(wraps >= 2, f"stimulus: the ring wrapped {wraps} times")
    bench.check(reach >= size - 8, f"no extrinsic write in the window's last 8 places (deepest {reach})")
    bench.check(all(bench.ext_base <= b.address < EXT_BASE + extrinsic.SLOT_BYTES * size for b in bench.ext_bursts),
                "extrinsic write outside the N = 64 region")
    await bench.finish()


@cocotb.test()
async def test_ext_flush_aborted(dut):
    """A flush inside a frame with extrinsic hard and soft words in flight: ABORTED words have
    EXT_VALID 0, final words keep their outcome and slot, and traffic after the flush is normal."""
    hard = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4, ext_en=1, beta=25)
    soft = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=4, budget=256, max_list=2, stop_rule=0,
                         overload=0, ext_en=1, beta=126)
    bench = await start_flush_bench(dut, stall=0.05)
    await standard_setup(bench, {3: hard, 5: soft})
    rng = np.random.default_rng(7200)
    tag = 0x900
    for frame in range(6):
        index, fields = (5, soft) if frame % 2 else (3, hard)
        t = (fields.n - fields.k) // 2
        words = [stim.faded(fields, rng, int(rng.integers(t + 1, 2 * t))) if index == 5 else
                 stim.planted(fields, rng, int(rng.integers(0, t + 1))) for _ in range(fields.depth)]
        tag = stim.send_words(bench, index, fields, words, tag)
    await bench.wait_for(lambda: bench.model.beat_count >= 4 * 160 + 70, "the fifth frame")
    cycles, closed = await flush(bench)
    dut._log.info("flush took %d cycles and closed a frame of %d words", cycles, closed)
    for frame in range(3):
        words = [stim.planted(hard, rng, int(rng.integers(0, 5))) for _ in range(hard.depth)]
        tag = stim.send_words(bench, 3, hard, words, tag)
    await bench.drain(bound=20000)
    await check_flush_counters(bench)

    aborted = [r for r in bench.records if r.status == STATUS_ABORTED]
    bench.check(len(aborted) >= 4 and all(not r.ext_valid for r in aborted),
                f"{len(aborted)} ABORTED records, EXT_VALID on {sum(r.ext_valid for r in aborted)}")
    bench.check(sum(1 for r in bench.records if r.ext_valid) >= 12, "stimulus: few OK extrinsic words")
    await bench.finish(skip_stats=FLUSH_LOOSE_STATS)


def iterate(llrs, values):
    """The next iteration's input: the channel LLRs plus an eighth of the extrinsic, clipped."""
    return np.clip(llrs + np.round(np.asarray(values) / 8).astype(np.int64), stim.COPY_MIN, stim.COPY_MAX)


@cocotb.test()
async def test_ext_iteration_resent(dut):
    """A frame combined from two copies, then iterated with its extrinsic: resent as copies under the
    old tag it is late (COPIES_LATE, no completion), under a new tag it is decoded, and as a single
    copy under the old tag it is decoded too. A frame sent as a single copy and iterated as copies
    under its own tag is combined and decoded."""
    fields = ProfileFields(poly=0x2B, fcr=1, n=24, k=16, depth=2, ext_en=1, beta=30)
    bench = await start_bench(dut)
    await standard_setup(bench, {6: fields})
    rng = np.random.default_rng(7300)
    old_tag, new_tag = 0x0A00, 0x0A01
    first = [stim.planted(fields, rng, int(rng.integers(1, 4)), strong=12) for _ in range(fields.depth)]
    for copy in range(2):
        bench.send_beats(frame_beats(first, tag=old_tag, profile=6, copy=copy, last_copy=copy))
    await bench.drain()
    combined = bench.model.words[:fields.depth]
    bench.check(all(w.record.status == STATUS_OK and w.record.copies == 2 for w in combined),
                "stimulus: the first iteration is not two OK combined words")
    # the inner decoder's next input, from the extrinsic read back out of the slots
    second = []
    for word, llrs in zip(combined, first):
        index = word.seq % 64
        memory = bench.ext_memory.get(index)
        bench.check(memory is not None, f"word {word.seq}: no extrinsic slot in memory")
        values = extrinsic.slot_values(bytes(memory[:8 * fields.n])) if memory else np.zeros((fields.n, 8))
        second.append(iterate(llrs, values))

    late_before = bench.model.stats["COPIES_LATE"]
    for copy in range(2):
        bench.send_beats(frame_beats(second, tag=old_tag, profile=6, copy=copy, last_copy=copy))
    for copy in range(2):
        bench.send_beats(frame_beats(second, tag=new_tag, profile=6, copy=copy, last_copy=copy))
    bench.send_beats(frame_beats(second, tag=old_tag, profile=6, copy=0, last_copy=1))

    # a single copy leaves no released tag, so its iteration as copies under that tag is combined
    single_tag = 0x0A02
    bench.send_beats(frame_beats(first, tag=single_tag, profile=6, copy=0, last_copy=1))
    for copy in range(2):
        bench.send_beats(frame_beats(second, tag=single_tag, profile=6, copy=copy, last_copy=copy))
    await bench.drain()

    bench.check(bench.model.stats["COPIES_LATE"] - late_before == 2,
                f"model: {bench.model.stats['COPIES_LATE'] - late_before} late copies, expected 2")
    words = bench.model.words[fields.depth:]
    tags = [(w.tag, w.record.copies) for w in words]
    wanted = ([(new_tag, 2)] * fields.depth + [(old_tag, 1)] * fields.depth + [(single_tag, 1)] * fields.depth
              + [(single_tag, 2)] * fields.depth)
    bench.check(tags == wanted, f"model: words of the resent frames carry (tag, copies) {tags}")
    await bench.finish()
