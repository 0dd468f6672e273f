"""Copies combined in the combining store, checked record by record and slot by slot against the model."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import channel
from model import hard as hard_decoder
from model.combining import ADDED, DUPLICATE, LATE, MISMATCH, OPENED, RELEASED, SINGLE
from model.hard import PATH_HARD, PATH_NONE, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_COMBINED, FLAG_LENGTH_ERROR, FLAG_POISONED, FLAG_SCREENED

from codes import encode
from combine_bench import (CombineClock, copy_beats, noisy_copy, planted_copy, random_codewords,
                           set_comb_timeout)
from tb import (CTRL, CTRL_ENC_EN, CTRL_IN_EN, ID, SCREEN_THR, CheckError, random_message, start_bench,
                standard_setup)

# max list size 0 keeps every word on the hard path
RESCUE = ProfileFields(poly=0x1D, fcr=0, n=64, k=48, depth=4)
SMALL = ProfileFields(poly=0x2B, fcr=1, n=32, k=24, depth=3)
OTHER = ProfileFields(poly=0x1D, fcr=3, n=32, k=24, depth=3)
LINE = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8)
PARITY_ERRORS = 0x0C0
COPY_SIGMA = {2: 0.55, 3: 0.65, 4: 0.75}


class Plan:
    """Frames of several tags sent in order, each copy with its own noise over the tag's codewords."""

    def __init__(self, bench, profiles):
        self.bench = bench
        self.profiles = profiles
        self.codewords = {}
        self.expected = []

    def send(self, tag, copy, last_copy, outcome, profile=2, cut=None):
        fields = self.profiles[profile]
        key = (tag, fields.n, fields.k)
        if key not in self.codewords:
            self.codewords[key] = random_codewords(self.bench.rng, fields)
        llrs = planted_copy(self.bench.rng, fields, self.codewords[key])
        self.bench.send_beats(copy_beats(llrs, tag, copy, last_copy, profile, cut))
        self.expected.append((tag, copy, last_copy, outcome))

    def check(self):
        log = self.bench.model.combining.log
        self.bench.check(log == self.expected, "model judged the plan otherwise: "
                         + "; ".join(f"{got} for {want}" for got, want in zip(log, self.expected) if got != want))


def counters(bench):
    stats = bench.model.stats
    return tuple(stats[name] for name in ("COPIES_LATE", "COPIES_DUPLICATE", "COPIES_MISMATCH",
                                          "SLOTS_EVICTED", "SLOTS_TIMEOUT"))


async def combine_setup(bench, profiles, timeout=0, screen=None):
    await standard_setup(bench, profiles, screen=screen)
    await set_comb_timeout(bench, timeout)


async def wait_cycles(bench, count):
    """An idle wait that the bench's no-progress bound does not count."""
    for _ in range(count):
        await RisingEdge(bench.dut.clk)
    bench.monitor.last_progress = max(bench.monitor.last_progress, bench.cycle)


async def wait_accepted(bench):
    await bench.wait_for(lambda: bench.soft.empty() and not bench.soft.active, "the soft input to drain")


# Rescue by combining

async def rescue_run(dut, copies):
    bench = await start_bench(dut)
    await combine_setup(bench, {1: RESCUE})
    rng = bench.rng
    sigma = COPY_SIGMA[copies]
    sent = []
    for tag in range(6):
        codewords = random_codewords(rng, RESCUE)
        frames = [noisy_copy(rng, codewords, sigma) for _ in range(copies)]
        for copy, llrs in enumerate(frames):
            bench.send_beats(copy_beats(llrs, tag, copy, int(copy == copies - 1), 1))
        sent.append((tag, codewords, frames))
    await bench.drain()

    profile = bench.model.table.snapshot(1)
    failed_alone = rescued = 0
    words = iter(bench.model.words)
    for tag, codewords, frames in sent:
        for cw, codeword in enumerate(codewords):
            word = next(words)
            bench.check(word.tag == tag and word.record.copies == copies and word.record.flags & FLAG_COMBINED,
                        f"model word {word.seq}: {word.record}")
            alone = [hard_decoder.decode(profile, hard_decoder.hard_decisions(llrs[cw]),
                                         hard_decoder.reliabilities(llrs[cw]), bench.model.screen_threshold)
                     for llrs in frames]
            if all(result.status == STATUS_OK and result.word == codeword for result in alone):
                continue
            failed_alone += 1
            record = bench.records[word.seq] if word.seq < len(bench.records) else None
            if record is not None and record.status == STATUS_OK:
                rescued += 1
                bench.check(word.slot == codeword[:RESCUE.k], f"word {word.seq}: OK with a wrong message")
    fraction = rescued / failed_alone if failed_alone else 0.0
    dut._log.info("COMBINE_RESCUE %d copies, sigma %.2f: %d of %d words that fail alone in some copy are OK "
                  "combined (%.3f)", copies, sigma, rescued, failed_alone, fraction)
    bench.check(failed_alone >= 12, f"only {failed_alone} words fail alone: the noise is too low for the test")
    bench.check(rescued > 0, "combining rescued no word")
    await bench.finish()


@cocotb.test()
async def test_combine_two_copies(dut):
    await rescue_run(dut, 2)


@cocotb.test()
async def test_combine_three_copies(dut):
    await rescue_run(dut, 3)


@cocotb.test()
async def test_combine_four_copies(dut):
    await rescue_run(dut, 4)


# Late, duplicate and mismatched copies

@cocotb.test()
async def test_late_duplicate_mismatch(dut):
    bench = await start_bench(dut, soft_pause=0.05)
    profiles = {2: SMALL, 3: OTHER}
    await combine_setup(bench, profiles)
    plan = Plan(bench, profiles)

    # late after the release, and a second copy 0
    plan.send(0xA0, 0, 0, OPENED)
    plan.send(0xA0, 1, 1, RELEASED)
    plan.send(0xA0, 1, 1, LATE)
    plan.send(0xA0, 0, 0, LATE)
    plan.send(0xA0, 0, 1, SINGLE)

    # 16 further slot releases push the tag out of the table
    for tag in range(16):
        plan.send(0x100 + tag, 0, 0, OPENED)
        plan.send(0x100 + tag, 1, 1, RELEASED)
    plan.send(0xA0, 1, 1, LATE)
    plan.send(0xA0, 0, 0, OPENED)
    plan.send(0xA0, 1, 1, RELEASED)

    # copy 1 before copy 0
    plan.send(0xC0, 1, 0, LATE)
    plan.send(0xC0, 0, 0, OPENED)
    plan.send(0xC0, 2, 1, RELEASED)

    # duplicates
    plan.send(0xE0, 0, 0, OPENED)
    plan.send(0xE0, 0, 0, DUPLICATE)
    plan.send(0xE0, 1, 0, ADDED)
    plan.send(0xE0, 1, 1, DUPLICATE)
    plan.send(0xE0, 0, 1, DUPLICATE)
    plan.send(0xE0, 2, 1, RELEASED)

    # profile mismatch, and a duplicate number judged before the profile
    plan.send(0xF0, 0, 0, OPENED)
    plan.send(0xF0, 1, 0, MISMATCH, profile=3)
    plan.send(0xF0, 0, 1, DUPLICATE, profile=3)
    plan.send(0xF0, 1, 1, RELEASED)

    # copy 3 releases without LAST_COPY
    plan.send(0x30, 0, 0, OPENED)
    plan.send(0x30, 3, 0, RELEASED)
    plan.send(0x30, 2, 1, LATE)

    await bench.drain()
    plan.check()
    bench.check(counters(bench) == (5, 4, 1, 0, 0), f"model counters {counters(bench)}")
    copies = [(w.tag, w.record.copies) for w in bench.model.words if w.record.cw == 0]
    bench.check(copies[:2] == [(0xA0, 2), (0xA0, 1)] and copies[-5:] ==
                [(0xA0, 2), (0xC0, 2), (0xE0, 3), (0xF0, 2), (0x30, 2)], f"model releases {copies}")
    await bench.finish()


# Eviction, timeout and the sums' range

@cocotb.test()
async def test_eviction_five_tags(dut):
    bench = await start_bench(dut)
    await combine_setup(bench, {2: SMALL})
    plan = Plan(bench, {2: SMALL})
    plan.send(1, 0, 0, OPENED)
    plan.send(2, 0, 0, OPENED)
    plan.send(1, 1, 0, ADDED)
    plan.send(3, 0, 0, OPENED)
    plan.send(4, 0, 0, OPENED)
    plan.send(5, 0, 0, OPENED)
    plan.send(2, 1, 0, ADDED)
    plan.send(7, 0, 1, SINGLE)
    plan.send(6, 0, 0, OPENED)
    plan.send(1, 2, 1, LATE)
    plan.send(1, 0, 0, LATE)
    for tag in (3, 4, 5, 6):
        plan.send(tag, 1, 1, RELEASED)
    await bench.drain()
    plan.check()
    order = [(w.tag, w.record.copies) for w in bench.model.words if w.record.cw == 0]
    bench.check(order == [(1, 2), (7, 1), (2, 2), (3, 2), (4, 2), (5, 2), (6, 2)], f"model releases {order}")
    bench.check(counters(bench) == (2, 0, 0, 2, 0), f"model counters {counters(bench)}")
    await bench.finish()


@cocotb.test()
async def test_residency_timeout(dut):
    limit = 3000
    bench = await start_bench(dut)
    clock = CombineClock(bench, margin=800)
    await combine_setup(bench, {2: SMALL}, timeout=limit)
    plan = Plan(bench, {2: SMALL})

    async def idle_past_limit(tag):
        await wait_accepted(bench)
        closed = bench.model.combining.resident(tag).opened
        before = len(bench.model.words)
        await wait_cycles(bench, limit + 1500)
        bench.check(len(bench.model.words) > before, f"model: tag {tag:#x} not timed out")
        await bench.drain()
        first = bench.model.words[before].seq
        written = bench.writes.get(first, [])
        if written:
            delay = written[0].aw_cycle - closed
            dut._log.info("COMB_TIMEOUT %d: tag %#x released, first data write %d cycles after copy 0 closed",
                          limit, tag, delay)
            bench.check(delay > limit, f"tag {tag:#x} released {delay} cycles after its copy 0, within the limit")
            # the frame latency target of 600 cycles, plus the read-out of copy 0 before the slot opens
            latest = limit + 600 + SMALL.depth * SMALL.n
            bench.check(delay <= latest, f"tag {tag:#x} released {delay} cycles after its copy 0, over {latest}")

    # copy 0 alone, then a late copy 1
    plan.send(0x10, 0, 0, OPENED)
    await idle_past_limit(0x10)
    plan.send(0x10, 1, 1, LATE)

    # two copies added, released as they stand
    plan.send(0x20, 0, 0, OPENED)
    plan.send(0x20, 1, 0, ADDED)
    await idle_past_limit(0x20)

    # completed in time
    plan.send(0x30, 0, 0, OPENED)
    await wait_accepted(bench)
    await wait_cycles(bench, limit // 3)
    plan.send(0x30, 1, 1, RELEASED)
    await bench.drain()

    # the timeout off: resident far beyond the old limit
    await set_comb_timeout(bench, 0)
    plan.send(0x40, 0, 0, OPENED)
    await wait_accepted(bench)
    await wait_cycles(bench, 3 * limit)
    bench.check(len(bench.model.combining.slots) == 1, "model: slot released with the timeout off")
    plan.send(0x40, 1, 1, RELEASED)
    await bench.drain()

    plan.check()
    clock.check_separated()
    order = [(w.tag, w.record.copies) for w in bench.model.words if w.record.cw == 0]
    bench.check(order == [(0x10, 1), (0x20, 2), (0x30, 2), (0x40, 2)], f"model releases {order}")
    bench.check(counters(bench) == (1, 0, 0, 0, 2), f"model counters {counters(bench)}")
    await bench.finish()


def extreme_llrs(codeword, wrong):
    """+31 for a 0 bit and -32 for a 1 bit, with the symbols at ``wrong`` replaced by the given values."""
    symbols = list(codeword)
    for position, value in wrong.items():
        symbols[position] = value
    return np.where(channel.symbol_bits(symbols) == 1, -32, 31).astype(np.int64)


@cocotb.test()
async def test_sum_range(dut):
    """Four copies of +31 sum to +124 and four of -32 to -128, seen through the screen's reliability."""
    bench = await start_bench(dut)
    await combine_setup(bench, {2: SMALL})
    rng = bench.rng
    outcomes = []
    for tag, threshold in enumerate((124, 125, 128, 129)):
        await bench.write(SCREEN_THR, threshold)
        bench.model.screen_threshold = threshold
        codewords = random_codewords(rng, SMALL)
        # codeword 0 corrected at all-ones symbols (reliability 128), codeword 1 at zero symbols (124)
        ones = {p: 0xFF for p in (2, 17) if codewords[0][p] != 0xFF}
        zeros = {p: 0x00 for p in (5, 30) if codewords[1][p] != 0x00}
        llrs = [extreme_llrs(codewords[0], ones), extreme_llrs(codewords[1], zeros), extreme_llrs(codewords[2], {})]
        for copy in range(4):
            bench.send_beats(copy_beats(llrs, 0x50 + tag, copy, int(copy == 3), 2))
        await bench.drain()
        words = bench.model.words[-3:]
        bench.check(all(np.array_equal(np.unique(w.llrs), [-128, 124]) for w in words), "model: sums not -128, 124")
        outcomes.append(tuple((w.record.status, bool(w.record.flags & FLAG_SCREENED)) for w in words[:2]))
    # the screen fires when every corrected position's reliability is at or above SCREEN_THR
    bench.check([o[0] for o in outcomes] == [(STATUS_FAILED, True)] * 3 + [(STATUS_OK, False)],
                f"model at reliability 128: {outcomes}")
    bench.check([o[1] for o in outcomes] == [(STATUS_FAILED, True)] + [(STATUS_OK, False)] * 3,
                f"model at reliability 124: {outcomes}")
    await bench.finish()


# Parity in a combining slot

# Slot RAMs as design.rst gives them: sum number j = c n + i of a slot is in
# pair word j div 2, sub-bank (j div 2) div 256, row (j div 2) mod 256, in bits
# [64:0] for an even j and [129:65] for an odd one, with the parity in bit 130
SLOTS = 4
SUB_BANKS = 4
ROWS = 256
HALF_BITS = 65
PARITY_BIT = 130


def slot_location(dut, slot, fields, cw, symbol):
    number = cw * fields.n + symbol
    pair = number // 2
    array = dut.u_combine.g_slot[slot].g_sub[pair // ROWS].u_ram.mem
    return array, pair % ROWS, HALF_BITS * (number % 2)


def sums_word(llrs):
    return sum((int(v) & 0xFF) << (8 * bit) for bit, v in enumerate(llrs))


async def find_slot_word(bench, fields, cw, symbol, llrs, bound=1500):
    """Slot RAM word that holds the sums of codeword ``cw``, symbol ``symbol`` once copy 0 is written."""
    value = sums_word(llrs)
    for _ in range(bound):
        await RisingEdge(bench.dut.clk)
        for slot in range(SLOTS):
            array, row, offset = slot_location(bench.dut, slot, fields, cw, symbol)
            if int(array[row].value) >> offset & ((1 << 64) - 1) == value:
                return array, row
    raise CheckError(f"no slot took {value:#018x} at codeword {cw}, symbol {symbol}")


def flip_parity(array, row):
    array[row].value = int(array[row].value) ^ (1 << PARITY_BIT)


@cocotb.test()
async def test_parity_slot(dut):
    """A flipped parity bit in a slot word meets the add of copy 1 and its re-read: the word is poisoned."""
    bench = await start_bench(dut)
    await combine_setup(bench, {2: SMALL})
    rng = bench.rng
    codewords = random_codewords(rng, SMALL)
    first = planted_copy(rng, SMALL, codewords, errors=0)
    # sums no other symbol of the slot holds: codeword 1, symbol 7
    first[1][7] = [23, -5, 17, -29, 11, -2, 9, -13]
    bench.send_beats(copy_beats(first, 0x77, 0, 0, 2))
    array, row = await find_slot_word(bench, SMALL, 1, 7, first[1][7])
    flip_parity(array, row)
    dut._log.info("parity flipped in %s[%d], bit %d", array._path, row, PARITY_BIT)
    bench.model.combining.poison(0x77, 1)

    second = planted_copy(rng, SMALL, codewords, errors=1)
    bench.send_beats(copy_beats(second, 0x77, 1, 1, 2))
    await bench.drain()
    words = bench.model.words
    bench.check(words[1].record.status == STATUS_FAILED and words[1].record.path == PATH_HARD
                and words[1].record.flags == FLAG_POISONED | FLAG_COMBINED, f"model: {words[1].record}")
    await bench.finish(skip_stats=("PARITY_ERRORS",))
    count = await bench.read(PARITY_ERRORS)
    bench.check(count == 2, f"PARITY_ERRORS {count}, expected 2 (the read and its re-read)")
    if bench.errors:
        raise CheckError(bench.errors[0])


@cocotb.test()
async def test_parity_slot_incomplete(dut):
    """A poisoned word that is incomplete in every copy completes with path none."""
    bench = await start_bench(dut)
    await combine_setup(bench, {2: SMALL})
    rng = bench.rng
    codewords = random_codewords(rng, SMALL)
    # 94 of 96 beats: codeword 1 and 2 miss their last symbol in both copies
    cut = SMALL.depth * (SMALL.n - 1) + 1
    first = planted_copy(rng, SMALL, codewords, errors=0)
    first[2][3] = [-23, 5, -17, 29, -11, 2, -9, 13]
    bench.send_beats(copy_beats(first, 0x78, 0, 0, 2, cut=cut))
    array, row = await find_slot_word(bench, SMALL, 2, 3, first[2][3])
    flip_parity(array, row)
    dut._log.info("parity flipped in %s[%d], bit %d", array._path, row, PARITY_BIT)
    bench.model.combining.poison(0x78, 2)
    bench.send_beats(copy_beats(planted_copy(rng, SMALL, codewords, errors=0), 0x78, 1, 1, 2, cut=cut))
    await bench.drain()
    record = bench.model.words[2].record
    bench.check(record.status == STATUS_FAILED and record.path == PATH_NONE
                and record.flags == FLAG_POISONED | FLAG_LENGTH_ERROR | FLAG_COMBINED, f"model: {record}")
    await bench.finish(skip_stats=("PARITY_ERRORS",))
    count = await bench.read(PARITY_ERRORS)
    bench.check(count == 2, f"PARITY_ERRORS {count}, expected 2 (the read and its re-read)")
    if bench.errors:
        raise CheckError(bench.errors[0])


# Reset

@cocotb.test()
async def test_reset_with_slots_resident(dut):
    bench = await start_bench(dut, soft_pause=0.05)
    await combine_setup(bench, {2: SMALL})
    rng = bench.rng
    plan = Plan(bench, {2: SMALL})
    plan.send(0xA, 0, 0, OPENED)
    plan.send(0xA, 1, 1, RELEASED)
    plan.send(0xB, 0, 0, OPENED)
    plan.send(0xC, 0, 0, OPENED)
    plan.send(0xB, 1, 0, ADDED)
    await bench.drain()
    plan.check()

    # reset while copies of B and C arrive
    plan.send(0xB, 2, 1, RELEASED)
    plan.send(0xC, 1, 1, RELEASED)
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= 5 * 96 + 40, "copies under way")
    bench.consumer.kill()
    message = random_message(rng, SMALL.k)

    def offer():
        plan.expected = []
        plan.send(0xB, 1, 1, LATE)
        plan.send(0xA, 0, 0, OPENED)
        bench.send_message(2, message)
    await bench.reset(mid_cycle=True, before_release=offer)
    bench.monitor.enc_out.clear()
    rdata, error, waits = await bench.apb(ID, setup_now=True)
    bench.check(rdata == 0x43520100 and not error, f"ID read in the first cycle gave {rdata:#x}, {waits} wait states")
    await wait_cycles(bench, 20)
    bench.check(not bench.monitor.soft_cycles or bench.monitor.soft_cycles[-1] < bench.release_cycle,
                "beats taken before the enable")

    await standard_setup(bench, {2: SMALL}, enc=True)
    await set_comb_timeout(bench, 0)
    await wait_accepted(bench)
    plan.send(0xA, 1, 1, RELEASED)
    await bench.drain()
    await bench.wait_for(lambda: any(b[1] for b in bench.monitor.enc_out), "the codeword")
    plan.check()
    got = [data for data, _, _ in bench.monitor.enc_out]
    bench.check(got == encode(SMALL, message), "codeword wrong after the reset")
    order = [(w.tag, w.record.copies) for w in bench.model.words if w.record.cw == 0]
    bench.check(order == [(0xA, 2)], f"model releases after the reset {order}")
    await bench.finish()


# Throughput

@cocotb.test()
async def test_copies_line_rate(dut):
    """RS(255,223) at depth 8: copies, singles, evictions and a timeout back to back keep the input at line rate."""
    target = 0.98
    frame = LINE.depth * LINE.n
    bench = await start_bench(dut, b_latency=1)
    clock = CombineClock(bench, margin=700)
    # a slot opened at a frame's end times out half way through a later frame
    await combine_setup(bench, {0: LINE}, timeout=12 * frame + frame // 2)
    plan = Plan(bench, {0: LINE})

    plan.send(0x1, 0, 0, OPENED, profile=0)
    plan.send(0x1, 1, 1, RELEASED, profile=0)
    plan.send(0x2, 0, 1, SINGLE, profile=0)
    plan.send(0x99, 0, 0, OPENED, profile=0)
    for copy in range(3):
        plan.send(0x3, copy, int(copy == 2), OPENED if copy == 0 else RELEASED if copy == 2 else ADDED, profile=0)
    plan.send(0x4, 0, 1, SINGLE, profile=0)
    for copy in range(4):
        plan.send(0x5, copy, int(copy == 3), OPENED if copy == 0 else RELEASED if copy == 3 else ADDED, profile=0)
    plan.send(0x6, 0, 1, SINGLE, profile=0)
    # tag 0x99 times out here; then four slots open and the fifth evicts the first
    for tag in (0x10, 0x11, 0x12, 0x13, 0x14):
        plan.send(tag, 0, 0, OPENED, profile=0)
    plan.send(0x7, 0, 1, SINGLE, profile=0)
    for tag in (0x11, 0x12, 0x13, 0x14):
        plan.send(tag, 1, 1, RELEASED, profile=0)
    plan.send(0x10, 1, 1, LATE, profile=0)
    plan.send(0x8, 0, 1, SINGLE, profile=0)
    await bench.drain(bound=6000)

    cycles = bench.monitor.soft_cycles
    span = cycles[-1] - cycles[0] + 1
    fraction = len(cycles) / span
    dut._log.info("COMBINE_LINE_RATE accept fraction %.4f (%d beats in %d cycles, target >= %.2f)",
                  fraction, len(cycles), span, target)
    plan.check()
    clock.check_separated()
    bench.check(counters(bench) == (1, 0, 0, 1, 1), f"model counters {counters(bench)}")
    bench.check(fraction >= target, f"accept fraction {fraction:.4f} under {target}")
    await bench.finish()
