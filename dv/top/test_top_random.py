"""Long random runs of the whole block against the model."""

import time
from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import tb

from model.combining import ADDED, LATE, RELEASED
from model.profiles import ProfileFields
from model.top_model import STATISTICS, frame_beats

from codes import encode
from random_traffic import (AwValidWatch, Bases, BusFaults, CommitTracker, Consumer, answer_until_error, broken_profile,
                            check_halted_output, check_issue_window, check_screened_bounds, check_screened_counter,
                            copy_sequence, crossing_bases, end_with_last, noisy_copy_llrs, quiesce, random_frame,
                            random_message_bytes, random_profile, report_stall, retag, set_input, set_screen,
                            settle_output, strip_last, stray_beats)
from combine_bench import CombineClock, set_comb_timeout
from sizes import scaled
from tb import STAT_CLEAR, CheckError, IRQ_STATUS, RING_LOG2, random_message, start_bench

RING_SIZES = (6, 6, 7, 9, 12, 16)
DEFAULT_SLOT_BASE, DEFAULT_RING_BASE = tb.SLOT_BASE, tb.RING_BASE


def choose_profiles(rng, count):
    """Random valid profiles on random indices, with at least one full-length and one k = 1 code."""
    indices = rng.sample(range(16), count)
    kinds = ["full", "k_one"] + [None] * (count - 2)
    return {index: random_profile(rng, kind) for index, kind in zip(indices, kinds)}


def frame_weights(profiles):
    """Frames of full-length codes are rarer, so the run is not spent on them."""
    return [1 if fields.n == 255 else 6 for fields in profiles.values()]


def randomize_bus(bench, rng):
    monitor = bench.monitor
    for plan in (monitor.aw_stall, monitor.w_stall, monitor.b_stall):
        plan.probability = rng.choice((0.0, 0.05, 0.2, 0.5))
    monitor.b_latency = rng.choice((1, 2, 6, 20))
    sink_pause = rng.choice((0.0, 0.2, 0.6))
    if sink_pause:
        bench.enc_sink.set_pause_generator(bench._pauses(sink_pause))
    else:
        bench.enc_sink.clear_pause_generator()
        bench.enc_sink.pause = False
    pause = rng.choice((0.0, 0.05, 0.3))
    if pause:
        bench.soft.set_pause_generator(bench._pauses(pause))
    else:
        # the pause generator can be stopped while it holds the source paused
        bench.soft.clear_pause_generator()
        bench.soft.pause = False
    return pause


async def reconfigure_output(bench, rng):
    """New ring size and bases once the output has settled with the input off."""
    await settle_output(bench)
    await bench.write(RING_LOG2, rng.choice(RING_SIZES))
    tb.SLOT_BASE, tb.RING_BASE = crossing_bases(rng) if rng.random() < 0.5 else (DEFAULT_SLOT_BASE, DEFAULT_RING_BASE)
    await bench.setup_output(bench.ring_log2)
    await set_input(bench, True)


def encoder_codewords(bench):
    codewords, current = [], []
    for data, last, _ in bench.monitor.enc_out:
        current.append(data)
        if last:
            codewords.append(current)
            current = []
    return codewords


async def check_encoder(bench, expected):
    await bench.wait_for(lambda: sum(1 for b in bench.monitor.enc_out if b[1]) >= len(expected), "codewords")
    for _ in range(50):
        await RisingEdge(bench.dut.clk)
    codewords = encoder_codewords(bench)
    wrong = [i for i, (a, b) in enumerate(zip(codewords, expected)) if a != b]
    bench.check(len(codewords) == len(expected) and not wrong,
                f"encoder: {len(codewords)} codewords for {len(expected)} expected, wrong at {wrong[:5]}")


async def bring_up(bench, profiles, ring_log2=6):
    await bench.setup_output(ring_log2)
    for index, fields in profiles.items():
        await bench.program_profile(index, fields)
    # the model keeps no time here, so combining slots leave by copies and evictions only
    await set_comb_timeout(bench, 0)


def summary(bench, started):
    words = bench.model.words
    outcome = Counter((w.record.status, w.record.path) for w in words)
    flags = Counter(name for r in bench.records for name in r.flag_names())
    bench.dut._log.info("%d words, %d records, %d cycles, %.1f s; outcomes %s; flags %s", len(words),
                        len(bench.records), bench.cycle, time.monotonic() - started, dict(outcome), dict(flags))


@cocotb.test()
async def test_random_mixed_profiles(dut):
    with Bases(DEFAULT_SLOT_BASE, DEFAULT_RING_BASE):
        await mixed_profiles(dut)


async def mixed_profiles(dut):
    started = time.monotonic()
    bench = await start_bench(dut)
    rng = bench.rng
    # escalation queue full is timing-dependent: profiles with the bypass policy may bypass
    bench.bypass_by_policy = True
    profiles = choose_profiles(rng, 9)
    await bring_up(bench, profiles)
    consumer = Consumer(bench, rng)
    check_issue_window(bench, consumer)
    consumer.start()
    await set_input(bench, True, encoder=True)

    tag = 0
    indices = list(profiles)
    weights = frame_weights(profiles)
    unused = [index for index in range(16) if index not in profiles]
    expected_codewords = []
    # 400 beats a phase in CI, 3300 in make regress
    phase_beats = scaled(3300, 400)
    for phase in range(6):
        await set_screen(bench, rng.choice((0, 1, 0x18, rng.randint(2, 31), 32, 33, 0xFF)))
        if phase:
            await reconfigure_output(bench, rng)
        if phase in (2, 4):
            # counters and interrupt bits cleared between phases
            await bench.write(STAT_CLEAR, 1)
            bench.model.stats = {name: 0 for name in bench.model.stats}
            bench.model.words_screened_base = len(bench.model.words)
            clear = rng.randrange(1 << 7)
            await bench.write(IRQ_STATUS, clear)
            bench.model.irq_status &= ~clear
        consumer.mode = rng.choice(("fast", "fast", "lazy", "trickle"))
        pause = randomize_bus(bench, rng)
        beats = 0
        while beats < phase_beats:
            index = rng.choices(indices, weights)[0]
            if rng.random() < 0.2:
                other = rng.choice(indices)
                frame = copy_sequence(rng, index, profiles[index], tag, (other, profiles[other]))
            else:
                frame = random_frame(rng, index, profiles[index], tag)
            tag = (tag + 1) & 0xFFFF
            beats += len(frame)
            bench.send_beats(frame)
            if rng.random() < 0.3:
                index = rng.choice(indices + unused[:1])
                data, codeword = random_message_bytes(rng, bench.model, index, profiles.get(index))
                bench.send_message(index, data)
                if codeword is not None:
                    expected_codewords.append([int(byte) for byte in codeword])
        dut._log.info("phase %d: ring %d, slot base %#x, ring base %#x, consumer %s, soft pause %.2f, SCREEN_THR %d",
                      phase, bench.ring_log2, tb.SLOT_BASE, tb.RING_BASE, consumer.mode, pause,
                      bench.model.screen_threshold)
        await quiesce(bench)
        await check_encoder(bench, expected_codewords)

    await consumer.stop()
    summary(bench, started)
    await check_screened_counter(bench)
    await bench.finish()


# Frame faults

def faulty_items(rng, profiles, invalid, tag, copy_indices=None):
    """One run of beats mixing good frames with every kind of framing fault, ending on tlast.

    Profiles of the copy sequences go into ``copy_indices``.
    """
    indices = list(profiles)
    weights = frame_weights(profiles)

    def frame():
        nonlocal tag
        index = rng.choices(indices, weights)[0]
        tag = (tag + 1) & 0xFFFF
        return random_frame(rng, index, profiles[index], tag), profiles[index]

    beats = []
    kinds = Counter()
    for _ in range(rng.randint(3, 8)):
        kind = rng.choice(("good", "good", "short", "short_near_end", "sof_tlast", "no_tlast", "sof_inside",
                           "stray", "stray_then_sof", "invalid", "invalid_cut", "long", "copy_alone", "copies"))
        kinds[kind] += 1
        full, fields = frame()
        size = len(full)
        if kind == "good":
            beats += full
        elif kind == "short":
            beats += end_with_last(full[:rng.randint(1, size - 1)])
        elif kind == "short_near_end":
            cut = fields.depth * (fields.n - 1) + rng.randint(0, fields.depth - 1)
            beats += end_with_last(full[:max(1, cut)])
        elif kind == "sof_tlast":
            beats += end_with_last(full[:1])
        elif kind == "no_tlast":
            beats += strip_last(full)
        elif kind == "sof_inside":
            beats += strip_last(full[:rng.randint(1, size - 1)])
        elif kind == "stray":
            beats += stray_beats(rng, rng.randint(1, 6))
        elif kind == "stray_then_sof":
            beats += stray_beats(rng, rng.randint(1, 6), tlast=False)
        elif kind in ("invalid", "invalid_cut"):
            index = rng.choice(invalid)
            user = full[0][1] & ~(0xF << 19) | index << 19
            bad = [(data, user if i == 0 else user & ~(1 << 23), last) for i, (data, _, last) in enumerate(full)]
            beats += bad if kind == "invalid" else strip_last(bad[:rng.randint(1, size)])
        elif kind == "long":
            beats += strip_last(full) + stray_beats(rng, rng.randint(1, 5))
        elif kind == "copies":
            index = rng.choices(indices, weights)[0]
            other = rng.choice(indices)
            beats += copy_sequence(rng, index, profiles[index], tag, (other, profiles[other]))
            if copy_indices is not None:
                copy_indices.add(index)
        else:
            copy, last_copy = rng.choice(((0, 0), (1, 1), (2, 0), (3, 1), (1, 0)))
            beats += retag(full, copy, last_copy)
    beats += frame()[0]
    return beats, kinds, tag


async def toggle_input(bench, rng, state):
    """IN_EN cleared for a while at random times, inside frames or between them."""
    while not state["stop"]:
        for _ in range(rng.randint(200, 3000)):
            await RisingEdge(bench.dut.clk)
            if state["stop"]:
                return
        await set_input(bench, False)
        for _ in range(rng.randint(1, 300)):
            await RisingEdge(bench.dut.clk)
        await set_input(bench, True)


@cocotb.test()
async def test_random_frame_errors(dut):
    started = time.monotonic()
    bench = await start_bench(dut)
    rng = bench.rng
    # escalation queue full is timing-dependent: profiles with the bypass policy may bypass
    bench.bypass_by_policy = True
    profiles = choose_profiles(rng, 7)
    await bring_up(bench, profiles)
    invalid = [index for index in range(16) if index not in profiles]
    rejected = invalid.pop()
    await bench.program_profile(rejected, broken_profile(rng, random_profile(rng)))
    invalid.append(rejected)

    commits = CommitTracker(bench)
    consumer = Consumer(bench, rng)
    check_issue_window(bench, consumer)
    consumer.start()
    await set_input(bench, True)

    tag = 0
    kinds = Counter()
    recommits = Counter()
    # 1000 beats a phase in CI, 4000 in make regress
    phase_beats = scaled(4000, 1000)
    for phase in range(5):
        await set_screen(bench, rng.choice((0, 0x18, rng.randint(1, 31), 32, 0xFF)))
        consumer.mode = rng.choice(("fast", "lazy", "trickle"))
        randomize_bus(bench, rng)
        toggling = {"stop": False}
        toggler = cocotb.start_soon(toggle_input(bench, rng, toggling))
        queued = 0
        while queued < phase_beats:
            beats, used, tag = faulty_items(rng, profiles, invalid, tag)
            kinds.update(used)
            queued += len(beats)
            bench.send_beats(beats)

            # recommit a profile while its frames are queued or in flight
            if rng.random() < 0.5:
                try:
                    await bench.wait_for(lambda: bench.soft.queue.qsize() <= rng.randint(0, 2), "the input queue")
                except CheckError:
                    await report_stall(bench)
                    raise
                for _ in range(rng.randint(0, 200)):
                    await RisingEdge(dut.clk)
                # a profile that copies use may be recommitted too, which drops their later copies
                candidates = list(profiles) + invalid[-1:]
                if not candidates:
                    continue
                index = rng.choice(candidates)
                change = rng.choice(("fcr", "shape", "broken", "same"))
                recommits[change] += 1
                current = profiles.get(index) or random_profile(rng)
                if change == "fcr":
                    fields = current.with_(fcr=rng.randrange(256))
                elif change == "shape":
                    fields = random_profile(rng, "short")
                elif change == "broken":
                    fields = broken_profile(rng, current)
                else:
                    fields = current
                state = await commits.recommit(index, fields)
                if state == 1:
                    profiles[index] = fields
                    if index in invalid:
                        invalid.remove(index)
                elif index in profiles and len(profiles) > 2:
                    del profiles[index]
                    invalid.append(index)
                elif index in profiles:
                    fields = random_profile(rng, "short")
                    await commits.recommit(index, fields)
                    profiles[index] = fields
        toggling["stop"] = True
        await toggler
        await set_input(bench, True)
        try:
            await quiesce(bench)
        except CheckError:
            await report_stall(bench)
            raise

    dut._log.info("faults %s, recommits %s, copies dropped as a mismatch %d", dict(kinds), dict(recommits),
                  bench.model.stats["COPIES_MISMATCH"])
    await consumer.stop()
    summary(bench, started)
    await check_screened_counter(bench)
    await bench.finish()


# Resets

@cocotb.test()
async def test_random_reset_storm(dut):
    started = time.monotonic()
    bench = await start_bench(dut, sink_pause=0.2)
    rng = bench.rng
    # escalation queue full is timing-dependent: profiles with the bypass policy may bypass
    bench.bypass_by_policy = True
    profiles = choose_profiles(rng, 5)
    consumer = Consumer(bench, rng)
    check_issue_window(bench, consumer)
    indices = list(profiles)
    weights = frame_weights(profiles)
    resets = rng.randint(4, 6)
    tag = 0

    for round_number in range(resets + 1):
        await bring_up(bench, profiles, ring_log2=rng.choice(RING_SIZES))
        await set_screen(bench, rng.choice((0x18, rng.randint(0, 31))))
        consumer.mode = rng.choice(("fast", "lazy", "trickle"))
        randomize_bus(bench, rng)
        consumer.start()
        await bench.enable(soft=True, enc=True)
        messages = []
        for _ in range(rng.randint(4, 14)):
            index = rng.choices(indices, weights)[0]
            if rng.random() < 0.3:
                bench.send_beats(copy_sequence(rng, index, profiles[index], tag))
            else:
                bench.send_beats(random_frame(rng, index, profiles[index], tag))
            tag = (tag + 1) & 0xFFFF
            if rng.random() < 0.5:
                message = random_message(rng, profiles[index].k)
                bench.send_message(index, message)
                messages.append((index, message))
        if round_number == resets:
            break

        # reset anywhere from the set-up to the end of the traffic
        delay = rng.choice((0, rng.randint(1, 60), rng.randint(60, 800), rng.randint(800, 4000)))
        for _ in range(delay):
            await RisingEdge(dut.clk)
        await consumer.stop()
        dut._log.info("reset %d after %d cycles: %d words entered, %d records", round_number, delay,
                      len(bench.model.words), len(bench.records))
        await bench.reset(cycles=rng.randint(1, 6), mid_cycle=rng.random() < 0.5)
        consumer.reset()
        bench.monitor.enc_out.clear()
        bench.monitor.enc_in.clear()

    await bench.drain()
    await bench.wait_for(lambda: sum(1 for b in bench.monitor.enc_out if b[1]) >= len(messages), "codewords")
    await consumer.stop()
    codewords, current = [], []
    for data, last, _ in bench.monitor.enc_out:
        current.append(data)
        if last:
            codewords.append(current)
            current = []
    expected = [encode(profiles[index], message) for index, message in messages]
    bench.check(codewords == expected, f"{len(codewords)} codewords after the last reset, "
                f"{sum(a != b for a, b in zip(codewords, expected))} differ from {len(expected)} expected")
    bench.check([r.seq for r in bench.records] == list(range(len(bench.model.words))),
                "records after the last reset are not one per word in order")
    summary(bench, started)
    await check_screened_counter(bench)
    await bench.finish()


# Bus errors

async def check_statistics(bench, skip=()):
    """Counters the halt leaves defined, against the model, and IRQ_STATUS."""
    for name, address in STATISTICS.items():
        if name in ("WORDS_ENTERED", "WORDS_ESCALATED", "WORDS_SCREENED") or name in skip:
            continue
        value = await bench.read(address)
        bench.check(value == bench.model.stats[name], f"{name} reads {value}, expected {bench.model.stats[name]}")
    irq = await bench.read(IRQ_STATUS)
    bench.check(irq == bench.model.irq_status, f"IRQ_STATUS {irq:#x}, expected {bench.model.irq_status:#x}")


@cocotb.test()
async def test_random_bus_errors(dut):
    started = time.monotonic()
    bench = await start_bench(dut)
    rng = bench.rng
    # escalation queue full is timing-dependent: profiles with the bypass policy may bypass
    bench.bypass_by_policy = True
    profiles = choose_profiles(rng, 6)
    await bring_up(bench, profiles, ring_log2=rng.choice(RING_SIZES))
    faults = BusFaults(bench, rng, data_rate=rng.uniform(0.03, 0.15))
    consumer = Consumer(bench, rng)
    check_issue_window(bench, consumer)
    answer_until_error(bench, faults)
    aw_valid = AwValidWatch(bench)
    consumer.mode = rng.choice(("fast", "lazy", "trickle"))
    randomize_bus(bench, rng)
    consumer.start()
    await set_input(bench, True)

    indices = list(profiles)
    weights = frame_weights(profiles)
    queued = 0
    planned = 0
    tag = 0
    settled = False
    # 1250 beats with the drain after 500 in CI, 10000 and 4000 in make regress
    total_beats, settle_beats = scaled((10000, 4000), (1250, 500))
    while queued < total_beats:
        index = rng.choices(indices, weights)[0]
        frame = random_frame(rng, index, profiles[index], tag)
        tag += 1
        queued += len(frame)
        planned += profiles[index].depth
        bench.send_beats(frame)
        if queued >= settle_beats and not settled:
            # output not halted: with the data errors so far, WORDS_ENTERED matches once drained
            settled = True
            await bench.wait_for(lambda: bench.soft.empty() and not bench.soft.active, "the soft input to drain")
            await settle_output(bench)
            await set_input(bench, True)

    # One record error near the end of the traffic. Words of frames still in the frame
    # buffer then have no sequence numbers, so WORDS_ENTERED is only bounded.
    # The pick starts past the records already answered, because a run of few long
    # frames answers most of its records by the settle, and an answered record
    # never fails.
    first_open = max(planned - 30, len(bench.records))
    faults.record_error_seq = rng.randint(first_open, planned - 1)
    await bench.wait_for(lambda: faults.record_error_seen is not None, "the failing record", bound=8000)
    halt = faults.record_error_seq

    # the output halts: wait until no port moves
    while bench.cycle - bench.monitor.last_progress < 3000:
        await RisingEdge(dut.clk)
    await consumer.stop()
    dut._log.info("record %d failed; %d data errors at %s", halt, len(faults.data_errors), faults.data_errors)
    entered = await check_halted_output(bench, halt, aw_valid, len(bench.model.words))
    for word in bench.model.words:
        count = len(bench.writes.get(word.seq, []))
        most = max(len(sequence) for sequence in bench.admissible(word))
        bench.check(count <= most, f"word {word.seq} ({word.outcome}): {count} data writes, at most {most} allowed")
    await check_statistics(bench)
    await check_screened_bounds(bench, entered)
    dut._log.info("WORDS_ENTERED %d: %d words accepted, %d records and %d data writes issued", entered,
                  len(bench.model.words), len(bench.records), len(bench.data_bursts))
    summary(bench, started)
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} checks failed, first: {bench.errors[0]}")


@cocotb.test()
async def test_words_entered_output_halted(dut):
    bench = await start_bench(dut)
    rng = bench.rng
    fields = ProfileFields(poly=0x1D, fcr=0, n=32, k=24, depth=2)
    await bring_up(bench, {1: fields})
    faults = BusFaults(bench, rng)
    faults.record_error_seq = 0
    answer_until_error(bench, faults)
    aw_valid = AwValidWatch(bench)
    consumer = Consumer(bench, rng)
    check_issue_window(bench, consumer)
    consumer.start()
    await set_input(bench, True)
    for tag in range(15):
        bench.send_beats(random_frame(rng, 1, fields, tag))
    await bench.wait_for(lambda: faults.record_error_seen is not None, "the failing record")
    while bench.cycle - bench.monitor.last_progress < 2000:
        await RisingEdge(dut.clk)
    await consumer.stop()

    # frames released while the output is halted may wait in the frame buffer without sequence numbers
    entered = await check_halted_output(bench, 0, aw_valid, len(bench.model.words))
    accepted = await bench.read(STATISTICS["FRAMES_ACCEPTED"])
    dut._log.info("output halted at record 0: %d frames accepted, %d words in the model, WORDS_ENTERED %d, "
                  "%d data writes", accepted, len(bench.model.words), entered, len(bench.data_bursts))
    bench.check(accepted == bench.model.stats["FRAMES_ACCEPTED"],
                f"FRAMES_ACCEPTED reads {accepted}, expected {bench.model.stats['FRAMES_ACCEPTED']}")
    await check_statistics(bench)
    await check_screened_bounds(bench, entered)
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} checks failed, first: {bench.errors[0]}")


# Residency timeouts

# 3 rounds from seed 11 in CI, 8 from seed 20261 in make regress. Seed 20261 takes
# its only short gap in round 7, so CI runs a seed whose first rounds hold both kinds.
TIMEOUT_SEED = scaled(20261, 11)
TIMEOUT_ROUNDS = scaled(8, 3)
TIMEOUT_CYCLES = 3000
TIMEOUT_MARGIN = 800


def small_profile(rng, kind):
    """A random profile cut to depth 3, list size 2 and budget 400, so one copy sequence stays short."""
    fields = random_profile(rng, kind)
    return fields.with_(depth=min(fields.depth, 3), max_list=min(fields.max_list, 2),
                        budget=min(fields.budget, 400))


class SplitTag:
    """Copies of one tag sent in two parts: copy 0 (and maybe copy 1) first, the rest after a gap."""

    def __init__(self, rng, index, fields, tag):
        generator = np.random.default_rng(rng.randrange(1 << 30))
        codewords = [encode(fields, random_message(rng, fields.k)) for _ in range(fields.depth)]
        count = rng.randint(2, 4)
        self.tag = tag
        self.copies = []
        for number in range(count):
            llrs = [noisy_copy_llrs(rng, fields, codeword, generator) for codeword in codewords]
            last = int(number == count - 1)
            self.copies.append(frame_beats(llrs, tag=tag, profile=index, copy=number, last_copy=last))
        self.split = rng.randint(1, count - 1)
        self.opened = None

    def first(self):
        return [beat for copy in self.copies[:self.split] for beat in copy]

    def rest(self):
        return [beat for copy in self.copies[self.split:] for beat in copy]


async def idle(bench, cycles):
    """An idle wait that the bench's no-progress bound does not count."""
    for _ in range(cycles):
        await RisingEdge(bench.dut.clk)
    bench.monitor.last_progress = max(bench.monitor.last_progress, bench.cycle)


@cocotb.test()
async def test_random_timeout_between_copies(dut):
    """Random frames and copies with COMB_TIMEOUT at 3,000 cycles, and tags whose copies straddle a gap.

    Each round sends random single frames and copy sequences, then one to five
    tags with only their first copies, then a single frame. After the output
    has drained, the input stays idle either past the limit, so that the open
    slots time out and their remaining copies come late, or for a short while,
    so that the remaining copies, sent first in the next round, complete the
    slots. A short gap is only taken when every remaining copy is judged more
    than the model's margin before its slot's limit, and a long gap lasts the
    limit and the margin past the end of the drain, because the model opens a
    slot when copy 0 closes and the block when it reads copy 0 out.
    """
    started = time.monotonic()
    bench = await start_bench(dut, seed=TIMEOUT_SEED)
    rng = bench.rng
    # escalation queue full is timing-dependent: profiles with the bypass policy may bypass
    bench.bypass_by_policy = True
    indices = rng.sample(range(16), 4)
    kinds = ("short", "k_one", "short", rng.choice(("short", "k_one")))
    profiles = {index: small_profile(rng, kind) for index, kind in zip(indices, kinds)}
    weights = [1] * len(indices)
    await bring_up(bench, profiles)
    clock = CombineClock(bench, margin=TIMEOUT_MARGIN)
    await set_comb_timeout(bench, TIMEOUT_CYCLES)
    consumer = Consumer(bench, rng)
    check_issue_window(bench, consumer)
    consumer.start()
    await set_input(bench, True)

    tag = 0
    pending = []
    gaps = Counter()
    # first copy number sent after the gap, by tag
    resumed, expired = {}, {}
    for round_number in range(TIMEOUT_ROUNDS):
        consumer.mode = rng.choice(("fast", "fast", "trickle"))
        randomize_bus(bench, rng)

        # remaining copies of the tags split over the last gap
        for split in pending:
            bench.send_beats(split.rest())
        pending = []

        for _ in range(rng.randint(1, 4)):
            index = rng.choices(indices, weights)[0]
            if rng.random() < 0.5:
                other = rng.choice(indices)
                bench.send_beats(copy_sequence(rng, index, profiles[index], tag, (other, profiles[other])))
            else:
                bench.send_beats(random_frame(rng, index, profiles[index], tag))
            tag = (tag + 1) & 0xFFFF

        # first copies of the split tags, then a single frame so that they are read out by the drain
        for _ in range(rng.randint(1, 5)):
            index = rng.choices(indices, weights)[0]
            split = SplitTag(rng, index, profiles[index], tag)
            tag = (tag + 1) & 0xFFFF
            bench.send_beats(split.first())
            pending.append(split)
        index = rng.choices(indices, weights)[0]
        bench.send_beats(random_frame(rng, index, profiles[index], tag))
        tag = (tag + 1) & 0xFFFF
        await quiesce(bench)

        # a short gap only while every remaining copy can be judged well inside its slot's limit
        resident = {slot.tag: slot.opened for slot in bench.model.combining.slots}
        for split in pending:
            split.opened = resident.get(split.tag)
        opened = [split.opened for split in pending if split.opened is not None]
        rest_cycles = 2 * sum(len(split.rest()) for split in pending) + 200
        wait = rng.randint(0, 400)
        short = bool(opened) and bench.cycle + wait + rest_cycles < min(opened) + TIMEOUT_CYCLES - TIMEOUT_MARGIN
        # the first chance of a short gap is always taken, so both kinds occur
        if short and (not gaps["short"] or rng.random() < 0.5):
            gaps["short"] += 1
            resumed.update({split.tag: split.split for split in pending if split.opened is not None})
            await idle(bench, wait)
        else:
            gaps["long"] += 1
            expired.update({split.tag: split.split for split in pending if split.opened is not None})
            before = bench.model.stats["SLOTS_TIMEOUT"]
            await idle(bench, TIMEOUT_CYCLES + TIMEOUT_MARGIN + wait)
            bench.check(not bench.model.combining.slots, "model: a slot outlived the long gap")
            dut._log.info("round %d: %d slots timed out in the gap", round_number,
                          bench.model.stats["SLOTS_TIMEOUT"] - before)
            await quiesce(bench)

    for split in pending:
        bench.send_beats(split.rest())

    # A late copy makes no record, and the block judges it only when it is
    # read out, which can be a whole frame after it closed at the input. We
    # end with a single frame, whose record shows that every copy ahead of it
    # has been judged and counted.
    index = rng.choices(indices, weights)[0]
    bench.send_beats(random_frame(rng, index, profiles[index], tag))
    await quiesce(bench)
    await consumer.stop()

    log = bench.model.combining.log
    outcomes = Counter(outcome for _, _, _, outcome in log)
    dut._log.info("TIMEOUT_RANDOM gaps %s, judged %s, SLOTS_TIMEOUT %d, SLOTS_EVICTED %d, COPIES_LATE %d",
                  dict(gaps), dict(outcomes), bench.model.stats["SLOTS_TIMEOUT"],
                  bench.model.stats["SLOTS_EVICTED"], bench.model.stats["COPIES_LATE"])
    clock.check_separated()
    bench.check(bench.model.stats["SLOTS_TIMEOUT"] >= 2, "model: fewer than two timeout releases")
    bench.check(gaps["short"] >= 1 and gaps["long"] >= 1, f"model: gaps {dict(gaps)}")
    completed = Counter(outcome for tag, copy, _, outcome in log if copy >= resumed.get(tag, 4))
    late = Counter(outcome for tag, copy, _, outcome in log if copy >= expired.get(tag, 4))
    bench.check(completed[RELEASED] >= 1 and set(completed) <= {ADDED, RELEASED},
                f"model: copies judged after a short gap {dict(completed)}")
    bench.check(late[LATE] >= 1 and set(late) == {LATE}, f"model: copies judged after a long gap {dict(late)}")
    summary(bench, started)
    await check_screened_counter(bench)
    await bench.finish()
