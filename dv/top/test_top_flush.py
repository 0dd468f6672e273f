"""Flush under traffic, of a halted output, with nothing in flight, with combining slots resident, and the ports at its end."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import channel
from model.combining import ADDED, LATE, OPENED, RELEASED, SINGLE
from model.flush import ABORTED
from model.hard import STATUS_ABORTED
from model.profiles import ProfileFields
from model.top_model import STATISTICS, frame_beats

from codes import encode
from combine_bench import CombineClock, set_comb_timeout
from flush_bench import CTRL_FLUSH, FlushDriver, wait_cycles
from tb import (CTRL, CTRL_ENC_EN, CTRL_IN_EN, DMA_ERR_SEQ, PROD_IDX, RING_BASE, STATUS, STATUS_DMA_HALTED,
                random_message, start_bench, standard_setup)
from test_top_combine import Plan
from traffic import random_frame

# back-to-back traffic whose escalations fill both engines and the queue
RS255 = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256, max_list=1, stop_rule=0, overload=0)
SMALL = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4)

# a flush with nothing in flight ends within this many cycles
IDLE_FLUSH_CYCLES = 64
# both flags are polled, three cycles per read, so the end is seen up to six cycles late
FLAG_POLL_CYCLES = 6


def noisy_words(fields, rng, escalate):
    """LLRs of one codeword per flag: t + 1 weak errors when set (the hard decoder fails), else 0 to t."""
    generator = np.random.default_rng(rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2
    out = []
    for flag in escalate:
        codeword = encode(fields, random_message(rng, fields.k))
        errors = t + 1 if flag else rng.randrange(t + 1)
        positions = generator.choice(fields.n, errors, replace=False) if errors else []
        out.append(channel.plant_errors(channel.clean_llrs(codeword, 20), codeword, positions, generator,
                                        magnitude=2))
    return out


def outcome_summary(bench):
    kinds = {}
    for word in bench.model.words:
        key = (getattr(word, "flush", None) or "before", "ABORTED" if word.record.status == STATUS_ABORTED else "normal")
        kinds[key] = kinds.get(key, 0) + 1
    return kinds


def check_flush_outcomes(bench):
    """Words released by the flush are ABORTED; records are one per word and in order."""
    bench.check([r.seq for r in bench.records] == list(range(len(bench.model.words))),
                "records are not one per word in sequence order")
    for word in bench.model.words:
        if getattr(word, "flush", None) == ABORTED:
            bench.check(word.record.status == STATUS_ABORTED, f"model: word {word.seq} released by the flush "
                        f"is not ABORTED")


@cocotb.test()
async def test_flush_nothing_in_flight(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {1: SMALL})
    driver = FlushDriver(bench)
    start = await driver.write()
    end = await driver.wait_end(bound=2000)
    if end is not None:
        dut._log.info("FLUSH_IDLE end seen %d cycles after the write", end - start)
        bench.check(end - start <= IDLE_FLUSH_CYCLES + FLAG_POLL_CYCLES,
                    f"an empty flush ended {end - start} cycles after its write")

    # traffic afterwards decodes as usual
    for tag in range(2):
        bench.send_beats(random_frame(bench, 1, SMALL, tag=tag))
    await bench.drain()
    await driver.check_counters()


@cocotb.test()
async def test_flush_under_traffic(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {0: RS255})
    driver = FlushDriver(bench)
    rng = bench.rng

    # frames 0 and 1 escalate every word, frames 2 to 5 about one word in three
    plan = [True] * 16 + [rng.random() < 1 / 3 for _ in range(32)]
    llrs = noisy_words(RS255, rng, plan)
    for frame in range(6):
        bench.send_beats(frame_beats(llrs[8 * frame:8 * frame + 8], tag=0x500 + frame, profile=0))

    # flush in the middle of frame 3, while frame 2 waits behind the escalations
    beats = RS255.n * RS255.depth
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= 3 * beats + 700, "frame 3 under way",
                         bound=20000)
    entered = await bench.read(STATISTICS["WORDS_ENTERED"])
    handed = await bench.read(STATISTICS["WORDS_ESCALATED"])
    waiting = [w.seq for w in bench.model.words[len(bench.records):entered] if w.escalated]
    dut._log.info("FLUSH_TRAFFIC before the write: %d words released, %d entered, %d handed to an engine, "
                  "%d records issued, escalated words without a record %s, open frame %s",
                  len(bench.model.words), entered, handed, len(bench.records), waiting,
                  bench.model.open is not None)
    bench.check(bench.model.open is not None, "no frame partly received at the flush")
    bench.check(entered < len(bench.model.words), "no released codeword waits for a sequence number")
    bench.check(handed >= 2 and len(waiting) >= 3, "the engines and the escalation queue are not all in use")
    start = await driver.write()

    # a second write during the flush changes nothing
    await wait_cycles(bench, 16)
    await driver.write()
    bench.check(driver.model.flushes == 1 and driver.write_cycle == start, "the second write started a flush")
    end = await driver.wait_end(bound=20000)
    dut._log.info("FLUSH_TRAFFIC end seen %s cycles after the write", None if end is None else end - start)

    await bench.drain(bound=40000)
    check_flush_outcomes(bench)
    dut._log.info("FLUSH_TRAFFIC outcomes by class %s", outcome_summary(bench))
    await driver.check_counters()


@cocotb.test()
async def test_flush_halted_output(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {3: SMALL})
    driver = FlushDriver(bench)
    bench.inject_slverr("record", 3)
    for tag in range(3):
        bench.send_beats(random_frame(bench, 3, SMALL, tag=tag))
    await bench.wait_for(lambda: driver.halt.failed is not None, "the failing record")
    await wait_cycles(bench, 500)

    status = await bench.read(STATUS)
    bench.check(status & STATUS_DMA_HALTED, f"STATUS {status:#x} without DMA_HALTED")
    error_seq = await bench.read(DMA_ERR_SEQ)
    bench.check(error_seq == 3, f"DMA_ERR_SEQ {error_seq}, expected 3")
    produced = await bench.read(PROD_IDX)
    bench.check(produced == 3, f"PROD_IDX {produced} while halted, expected 3")
    issued_before = len(bench.records)
    await driver.write()
    bench.check(driver.restarted == 3, f"the output restarted at record {driver.restarted}, expected 3")

    # the failed record is the first one written after the flush write
    await bench.wait_for(lambda: len(bench.records) > 3, "the failed record again")
    again = bench.record_bursts[3]
    bench.check(again.aw_cycle > driver.write_cycle and again.address == RING_BASE + 16 * 3,
                f"record 3 again at {again.address:#x}, cycle {again.aw_cycle}")
    later = [b for b in bench.monitor.bursts if b.aw_cycle > driver.write_cycle and getattr(b, "record", None)]
    bench.check(later and later[0] is again, "a record was written after the flush before the failed one")
    end = await driver.wait_end(bound=5000)
    dut._log.info("FLUSH_HALTED %d records issued before the flush, end seen %s cycles after the write",
                  issued_before, None if end is None else end - driver.write_cycle)
    status = await bench.read(STATUS)
    bench.check(not status & STATUS_DMA_HALTED, f"STATUS {status:#x} still halted after the flush")

    # new traffic after the flush
    for tag in range(2):
        bench.send_beats(random_frame(bench, 3, SMALL, tag=0x40 + tag))
    await bench.drain()
    check_flush_outcomes(bench)
    dut._log.info("FLUSH_HALTED outcomes by class %s", outcome_summary(bench))
    await driver.check_counters()


@cocotb.test()
async def test_flush_end_every_port(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {1: SMALL}, consumer=False, enc=True)
    driver = FlushDriver(bench, ctrl=CTRL_IN_EN | CTRL_ENC_EN)
    rng = bench.rng

    # frame 0 whole, frame 1 cut by the flush, frame 2 offered when the flush ends
    for tag in range(3):
        bench.send_beats(random_frame(bench, 1, SMALL, tag=0x70 + tag))
    messages = [random_message(rng, SMALL.k) for _ in range(80)]
    for message in messages:
        bench.send_message(1, message)
    frame = SMALL.n * SMALL.depth
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= frame + frame // 2, "frame 1 under way")
    start = await driver.write()

    # back-to-back CTRL reads from the cycle after the write, each dated after its last edge
    reads = []
    while True:
        await FallingEdge(dut.clk)
        rdata, error, waits = await bench.apb(CTRL, setup_now=True)
        await ReadOnly()
        reads.append((bench.cycle, rdata, error, waits))
        after = [c for c in bench.monitor.soft_cycles if c > start]
        if after and bench.cycle > after[0] + 8:
            break
        if bench.cycle - start > 5000:
            bench.check(False, "no beat taken within 5000 cycles of the flush write")
            break
    taken = min(c for c in bench.monitor.soft_cycles if c > start) if reads else None
    driver.flag_reads = [(cycle, "CTRL", bool(rdata & CTRL_FLUSH)) for cycle, rdata, _, _ in reads]
    driver.check_flags()
    driver.model.end()

    # The flush ends in the cycle before the first beat, and CTRL.FLUSH reads 0 from the cycle of
    # the beat. A read shows the register as it is in its access cycle, which its completing edge ends
    for cycle, rdata, error, waits in reads:
        bench.check(not error and waits == 0, f"CTRL read at cycle {cycle}: pslverr {int(error)}, {waits} waits")
        if taken is not None:
            expected = 0 if cycle >= taken else CTRL_FLUSH
            bench.check(rdata & CTRL_FLUSH == expected,
                        f"CTRL read {rdata:#x} at cycle {cycle}, first beat after the flush at {taken}")
    enc_cycles = {cycle for *_, cycle in bench.monitor.enc_in}
    dut._log.info("FLUSH_PORTS write %d, first beat %s, encoder byte in that cycle %s, reads at %s",
                  start, taken, taken in enc_cycles, [(c, r & CTRL_FLUSH) for c, r, _, _ in reads[-8:]])
    prior = [byte for byte in bench.monitor.enc_in if byte[3] < taken]
    parity_gap = bool(prior) and prior[-1][2] and taken - prior[-1][3] <= SMALL.n - SMALL.k
    bench.check(taken in enc_cycles or parity_gap, f"the encoder input took no byte in cycle {taken}")

    bench.consumer = cocotb.start_soon(bench.run_consumer())
    await bench.drain()
    await bench.wait_for(lambda: sum(1 for b in bench.monitor.enc_out if b[1]) >= len(messages), "codewords")
    words, current = [], []
    for data, last, _ in bench.monitor.enc_out:
        current.append(data)
        if last:
            words.append(current)
            current = []
    bench.check(words == [encode(SMALL, m) for m in messages], "encoder codewords around the flush are wrong")
    check_flush_outcomes(bench)
    dut._log.info("FLUSH_PORTS outcomes by class %s", outcome_summary(bench))
    # frame 1 was cut by the flush, frame 2 came after it
    statuses = {tag: [w.record.status == STATUS_ABORTED for w in bench.model.words if w.tag == tag]
                for tag in (0x71, 0x72)}
    bench.check(statuses[0x71] == [True] * SMALL.depth and statuses[0x72] == [False] * SMALL.depth,
                f"ABORTED by frame: {statuses}")
    await driver.check_counters()


# Flush with combining slots resident

SLOT_SMALL = ProfileFields(poly=0x2B, fcr=1, n=32, k=24, depth=3)
MID = ProfileFields(poly=0x1D, fcr=0, n=64, k=48, depth=4)


def tag_words(bench, tag):
    return [w for w in bench.model.words if w.tag == tag]


def tag_records(bench, tag):
    return [(bench.records[w.seq] if w.seq < len(bench.records) else None) for w in tag_words(bench, tag)]


def check_slot_aborted(bench, tags_copies):
    """The first frame of each tag completes ABORTED with its COPIES, in the order given and back to back."""
    seqs = []
    for tag, copies in tags_copies:
        words = tag_words(bench, tag)
        depth = words[0].profile.depth if words else 1
        words = words[:depth]
        records = tag_records(bench, tag)[:depth]
        bench.check(len(words) == depth, f"tag {tag:#x}: {len(words)} words")
        bench.check(all(r is not None and r.status == STATUS_ABORTED and r.copies == copies and r.flags == 0
                        for r in records), f"tag {tag:#x}: records {[str(r) for r in records]}, expected ABORTED "
                        f"with COPIES {copies}")
        seqs += [w.seq for w in words]
    bench.check(seqs == list(range(seqs[0], seqs[0] + len(seqs))) if seqs else False,
                f"slot words released out of order or not back to back: {seqs}")


def resident(bench):
    return [(slot.tag, slot.count) for slot in bench.model.combining.slots]


async def wait_beats_taken(bench, bound=3000):
    """True once the soft source is empty; False when no beat is taken for ``bound`` cycles."""
    last = len(bench.monitor.soft_cycles)
    idle = 0
    while not (bench.soft.empty() and not bench.soft.active):
        await RisingEdge(bench.dut.clk)
        count = len(bench.monitor.soft_cycles)
        idle = 0 if count != last else idle + 1
        last = count
        if idle > bound:
            return False
    return True


@cocotb.test()
async def test_flush_slots_resident(dut):
    """Three slots resident while single copies stream and escalated words wait for the engines."""
    bench = await start_bench(dut)
    clock = CombineClock(bench)
    profiles = {0: RS255, 2: SLOT_SMALL}
    await standard_setup(bench, profiles)
    driver = FlushDriver(bench)
    plan = Plan(bench, profiles)
    rng = bench.rng

    # 0x600 at RS(255,223) with copies 0 and 1, 0x601 with copy 0, 0x602 with copies 0 and 1
    plan.send(0x600, 0, 0, OPENED, profile=0)
    plan.send(0x601, 0, 0, OPENED)
    plan.send(0x600, 1, 0, ADDED, profile=0)
    plan.send(0x602, 0, 0, OPENED)
    plan.send(0x602, 1, 0, ADDED)
    slot_beats = 2 * RS255.n * RS255.depth + 3 * SLOT_SMALL.n * SLOT_SMALL.depth

    # single copies: frames 0 and 1 escalate every word, frames 2 to 5 about one word in three
    escalate = [True] * 16 + [rng.random() < 1 / 3 for _ in range(32)]
    llrs = noisy_words(RS255, rng, escalate)
    for frame in range(6):
        bench.send_beats(frame_beats(llrs[8 * frame:8 * frame + 8], tag=0x500 + frame, profile=0))
        plan.expected.append((0x500 + frame, 0, 1, SINGLE))

    # flush in the middle of single frame 3
    beats = RS255.n * RS255.depth
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= slot_beats + 3 * beats + 700,
                         "single frame 3 under way", bound=20000)
    entered = await bench.read(STATISTICS["WORDS_ENTERED"])
    handed = await bench.read(STATISTICS["WORDS_ESCALATED"])
    waiting = [w.seq for w in bench.model.words[len(bench.records):entered] if w.escalated]
    dut._log.info("FLUSH_SLOTS before the write: slots %s, %d words released, %d entered, %d handed, "
                  "%d records, escalated words without a record %s", resident(bench), len(bench.model.words),
                  entered, handed, len(bench.records), waiting)
    bench.check(resident(bench) == [(0x600, 2), (0x601, 1), (0x602, 2)], f"model slots {resident(bench)}")
    bench.check(bench.model.open is not None, "no single frame partly received at the flush")
    bench.check(handed >= 2 and len(waiting) >= 3, "the engines and the escalation queue are not all in use")
    await driver.write()
    bench.check(not resident(bench), f"model: slots {resident(bench)} after the flush start")
    await driver.wait_end(bound=20000)

    # a late copy after the flush
    plan.send(0x601, 1, 1, LATE)
    await bench.drain(bound=40000)
    plan.check()
    clock.check_separated()
    check_flush_outcomes(bench)
    check_slot_aborted(bench, [(0x600, 2), (0x601, 1), (0x602, 2)])
    cut = [w.seq for w in bench.model.words if w.tag == 0x503]
    first = min(w.seq for w in bench.model.words if w.tag == 0x600)
    bench.check(cut and first == cut[-1] + 1, f"slot words from {first}, the cut frame's words {cut}")
    stats = bench.model.stats
    bench.check((stats["COPIES_LATE"], stats["SLOTS_EVICTED"], stats["SLOTS_TIMEOUT"]) == (1, 0, 0),
                f"model counters late {stats['COPIES_LATE']}, evicted {stats['SLOTS_EVICTED']}, "
                f"timeout {stats['SLOTS_TIMEOUT']}")
    dut._log.info("FLUSH_SLOTS outcomes by class %s, WORDS_ABORTED %d", outcome_summary(bench),
                  stats["WORDS_ABORTED"])
    await driver.check_counters()


@cocotb.test()
async def test_flush_copy_waiting(dut):
    """Copy 1 of a resident tag waits in the frame buffer at the flush: it is added, then released ABORTED."""
    bench = await start_bench(dut)
    await standard_setup(bench, {1: MID}, consumer=False)
    await set_comb_timeout(bench, 0)
    driver = FlushDriver(bench)
    plan = Plan(bench, {1: MID})

    plan.send(0x700, 0, 0, OPENED, profile=1)
    bench.check(await wait_beats_taken(bench), "copy 0 not taken")

    # Single copies until word entry stops inside the last one. The consumer never moves, so the
    # ring window stops the output and word entry backs up behind it.
    tag, stuck, entered = 0x710, False, 0
    for _ in range(40):
        before = len(bench.model.words)
        plan.send(tag, 0, 1, SINGLE, profile=1)
        tag += 1
        if not await wait_beats_taken(bench):
            bench.check(False, f"single {tag - 1:#x} not taken whole: the input stopped before word entry")
            break
        await wait_cycles(bench, 1000)
        entered = await bench.read(STATISTICS["WORDS_ENTERED"])
        if entered < len(bench.model.words):
            stuck = True
            bench.check(entered >= before, f"{entered} words entered, the frames before the last hold {before}")
            break
    bench.check(stuck, "word entry never stopped")

    # copy 1 goes to the free bank and waits behind the frame in read-out
    plan.send(0x700, 1, 0, ADDED, profile=1)
    bench.check(await wait_beats_taken(bench), "copy 1 not taken whole")
    await wait_cycles(bench, 500)
    still = await bench.read(STATISTICS["WORDS_ENTERED"])
    dut._log.info("FLUSH_WAITING before the write: %d words released, %d entered (%d before copy 1), "
                  "%d records, slots %s", len(bench.model.words), still, entered, len(bench.records),
                  resident(bench))
    bench.check(still == entered and still < len(bench.model.words), f"word entry moved: {entered} then {still}")
    bench.check(resident(bench) == [(0x700, 2)], f"model slots {resident(bench)}")
    bench.check(bench.model.open is None, "a frame is open at the flush")
    released = len(bench.model.words)
    await driver.write()
    bench.consumer = cocotb.start_soon(bench.run_consumer())
    await driver.wait_end(bound=20000)

    plan.send(0x700, 2, 1, LATE, profile=1)
    await bench.drain()
    plan.check()
    check_flush_outcomes(bench)
    check_slot_aborted(bench, [(0x700, 2)])
    bench.check(bench.model.words[released].tag == 0x700 and len(bench.model.words) == released + MID.depth,
                "the slot's words are not the last ones")
    late = [bench.records[w.seq].status == STATUS_ABORTED for w in bench.model.words[still:released]]
    dut._log.info("FLUSH_WAITING outcomes by class %s, words entered during the flush ABORTED %s",
                  outcome_summary(bench), late)
    stats = bench.model.stats
    bench.check((stats["COPIES_LATE"], stats["SLOTS_EVICTED"], stats["SLOTS_TIMEOUT"]) == (1, 0, 0),
                f"model counters late {stats['COPIES_LATE']}, evicted {stats['SLOTS_EVICTED']}, "
                f"timeout {stats['SLOTS_TIMEOUT']}")
    await driver.check_counters()


@cocotb.test()
async def test_flush_released_tags(dut):
    """Four slots flushed, one of them with a copy cut by the flush; their tags are late afterwards."""
    bench = await start_bench(dut)
    await standard_setup(bench, {1: MID})
    await set_comb_timeout(bench, 0)
    driver = FlushDriver(bench)
    plan = Plan(bench, {1: MID})
    frame = MID.n * MID.depth

    plan.send(0x801, 0, 0, OPENED, profile=1)
    plan.send(0x802, 0, 0, OPENED, profile=1)
    plan.send(0x802, 1, 0, ADDED, profile=1)
    plan.send(0x803, 0, 0, OPENED, profile=1)
    plan.send(0x804, 0, 0, OPENED, profile=1)
    plan.send(0x805, 0, 1, SINGLE, profile=1)
    # copy 1 of 0x803, cut by the flush
    plan.send(0x803, 1, 0, ADDED, profile=1)
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= 6 * frame + 100, "copy 1 of 0x803 under way")
    await driver.write()
    await driver.wait_end(bound=20000)
    bench.check(bench.model.stats["BEATS_DROPPED"] > 0, "copy 1 of 0x803 was not cut by the flush")

    plan.send(0x802, 2, 1, LATE, profile=1)
    plan.send(0x801, 0, 0, LATE, profile=1)
    plan.send(0x804, 0, 1, SINGLE, profile=1)
    for tag in range(0x811, 0x815):
        plan.send(tag, 0, 0, OPENED, profile=1)
    for tag in range(0x811, 0x815):
        plan.send(tag, 1, 1, RELEASED, profile=1)
    plan.send(0x803, 1, 1, LATE, profile=1)
    await bench.drain()
    plan.check()
    check_flush_outcomes(bench)
    check_slot_aborted(bench, [(0x801, 1), (0x802, 2), (0x803, 2), (0x804, 1)])

    # after the flush: a single copy of a flushed tag and four new slots, none evicted
    after = {tag: tag_records(bench, tag)[-MID.depth:] for tag in [0x804] + list(range(0x811, 0x815))}
    for tag, records in after.items():
        copies = 1 if tag == 0x804 else 2
        bench.check(all(r is not None and r.status != STATUS_ABORTED and r.copies == copies for r in records),
                    f"tag {tag:#x} after the flush: {[str(r) for r in records]}")
    stats = bench.model.stats
    bench.check((stats["COPIES_LATE"], stats["SLOTS_EVICTED"], stats["SLOTS_TIMEOUT"]) == (3, 0, 0),
                f"model counters late {stats['COPIES_LATE']}, evicted {stats['SLOTS_EVICTED']}, "
                f"timeout {stats['SLOTS_TIMEOUT']}")
    dut._log.info("FLUSH_RELEASED outcomes by class %s, WORDS_ABORTED %d, BEATS_DROPPED %d", outcome_summary(bench),
                  stats["WORDS_ABORTED"], stats["BEATS_DROPPED"])
    await driver.check_counters()
