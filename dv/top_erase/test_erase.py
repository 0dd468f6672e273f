"""Erasure flags through the whole block, against the model: bursts, limits, shapes, copies, the screen, soft passes."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import erase_stimulus  # noqa: F401  (puts dv/top on the path)
from erase_stimulus import FramePlan, counts_by_symbols, miscorrection_with_erasures, reach
from model import channel
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_COMBINED, FLAG_SCREENED
from model.top_model import flag_beats, frame_beats

import cover_points
from codes import ENCODER_SHAPES, encode
from combine_bench import CombineClock, set_comb_timeout
from sizes import scaled
from tb import SCREEN_THR, start_bench, standard_setup

# hard path only, so a word out of reach completes FAILED on the hard path
BURST = ProfileFields(poly=0x1D, fcr=1, n=48, k=32, depth=8, erase_en=1, erase_max=10)
SMALL = ProfileFields(poly=0x2B, fcr=0, n=24, k=16, depth=4, erase_en=1, erase_max=6)


def outcome(word):
    record = word.record
    return record.status, record.path, record.erased, record.erase_limit


def expect(bench, words, condition, what):
    bad = [w.seq for w in words if not condition(w)]
    bench.check(not bad, f"stimulus: {what} does not hold for words {bad[:8]} in the model")


def model_words(bench, start):
    return bench.model.words[start:]


async def wait_cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)


# Lock-loss bursts

@cocotb.test()
async def test_erase_bursts_depth8(dut):
    """f = 0, 1, ERASE_MAX and ERASE_MAX + 1 per word with 2e + f at n - k and one past, in depth-8 frames."""
    fields = BURST
    bench = await start_bench(dut)
    await standard_setup(bench, {3: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    top = fields.erase_max
    plans = []
    for frame in range(4):
        counts = [[0, 1, top, top + 1][(cw + frame) % 4] for cw in range(8)]
        plan = FramePlan(fields, rng)
        counts_by_symbols(plan, counts)
        for cw, count in enumerate(counts):
            # words 0 to 3 at reach, 4 to 7 one error past it
            past = cw >= 4
            plan.plant(cw, reach(fields, count) + int(past))
        plans.append((plan, counts))
        plan.send(bench, tag=0x100 + frame, index=3)

    # one lock loss of 8 ERASE_MAX + 1 beats: one word over the limit, seven at it
    plan = FramePlan(fields, rng)
    plan.erase_burst(int(rng.integers(0, 8 * (fields.n - top - 1))), 8 * top + 1)
    for cw in range(8):
        plan.plant(cw, reach(fields, len(plan.erased_symbols(cw))))
    plans.append((plan, [len(plan.erased_symbols(cw)) for cw in range(8)]))
    plan.send(bench, tag=0x1FF, index=3)
    await bench.drain(bound=20000)

    words = bench.model.words
    for number, (plan, counts) in enumerate(plans):
        for cw, count in enumerate(counts):
            word = words[8 * number + cw]
            past = number < 4 and cw >= 4
            if count > top:
                want = (STATUS_FAILED, PATH_HARD, count, 1)
            elif past:
                want = (STATUS_FAILED, PATH_HARD, count, 0)
            else:
                want = (STATUS_OK, PATH_HARD, count, 0)
            bench.check(outcome(word) == want, f"stimulus: word {word.seq} model {outcome(word)}, planned {want}")
            if 1 <= count <= top:
                weight = cover_points.errata_weight(word, plan.codewords[cw])
                planned = 2 * len(plan.errors[cw]) + count
                bench.check(weight == planned, f"cover: word {word.seq} has 2e + f {weight}, planned {planned}")
            if count <= top and not past:
                bench.check(word.slot == plan.codewords[cw][:fields.k], f"stimulus: word {word.seq} not the sent word")
    limits = sum(1 for w in words if w.record.erase_limit)
    dut._log.info("ERASE_BURSTS %d words, %d OK, %d over ERASE_MAX, %d erased symbols", len(words),
                  sum(1 for w in words if w.record.status == STATUS_OK), limits, bench.model.stats["ERASED_SYMBOLS"])
    await bench.finish()


@cocotb.test()
async def test_erase_first_and_last_positions(dut):
    """Erasures at symbol 0 and n - 1, the flag on the SOF beat and on the tlast beat, depth 1 and 8."""
    single = SMALL.with_(depth=1, fcr=5)
    deep = BURST.with_(fcr=0)
    bench = await start_bench(dut)
    await standard_setup(bench, {1: single, 2: deep})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    cases = []

    # the SOF beat alone, the tlast beat alone, both
    for symbols in ([0], [single.n - 1], [0, single.n - 1], [0, 1, 2, single.n - 3, single.n - 2, single.n - 1]):
        plan = FramePlan(single, rng)
        plan.erase_symbols(0, symbols)
        plan.plant(0, reach(single, len(symbols)))
        cases.append(plan)
        plan.send(bench, tag=0x10 + len(cases), index=1)
    # the same on a frame of depth 8: codeword 0 at the SOF beat, codeword 7 at the tlast beat
    for beats in ([0], [8 * deep.n - 1], [0, 8 * deep.n - 1], list(range(8)) + list(range(8 * deep.n - 8, 8 * deep.n))):
        plan = FramePlan(deep, rng)
        for beat in beats:
            plan.erase_symbols(beat % 8, [beat // 8])
        for cw in range(8):
            plan.plant(cw, reach(deep, len(plan.erased_symbols(cw))))
        cases.append(plan)
        plan.send(bench, tag=0x20 + len(cases), index=2)
    await bench.drain(bound=20000)

    words = bench.model.words
    expect(bench, words, lambda w: w.record.status == STATUS_OK, "OK")
    for index in (1, 2):
        first = [w for w in words if w.profile.index == index and 0 in w.erased]
        last = [w for w in words if w.profile.index == index and w.profile.n - 1 in w.erased]
        bench.check(first and last, f"stimulus: profile {index} has no word erased at 0 or at n - 1")
    await bench.finish()


@cocotb.test()
async def test_erase_shapes_and_fcr(dut):
    """Every field polynomial and fcr of the encoder profiles: shortened, odd, small and full-length n."""
    bench = await start_bench(dut)
    profiles = {}
    for index, (poly, fcr, n, k) in enumerate(ENCODER_SHAPES):
        profiles[index] = ProfileFields(poly=poly, fcr=fcr, n=n, k=k, depth=1, erase_en=1, erase_max=n - k - 2)
    await standard_setup(bench, profiles)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    planned = []
    for index, fields in profiles.items():
        top = fields.erase_max
        for count, errors in ((top, reach(fields, top)), (int(rng.integers(0, top + 1)), None), (top + 1, 0)):
            if count > fields.n:
                continue
            plan = FramePlan(fields, rng)
            start = int(rng.integers(0, fields.n - count + 1))
            plan.erase_symbols(0, range(start, start + count))
            plan.plant(0, reach(fields, count) if errors is None else errors)
            planned.append((index, count))
            plan.send(bench, tag=len(planned), index=index)
    await bench.drain(bound=20000)

    for word, (index, count) in zip(bench.model.words, planned):
        fields = profiles[index]
        want = (STATUS_FAILED, PATH_HARD, count, 1) if count > fields.erase_max else (STATUS_OK, PATH_HARD, count, 0)
        bench.check(outcome(word) == want, f"stimulus: word {word.seq} of profile {index} model {outcome(word)}")
    dut._log.info("ERASE_SHAPES fcr %s, n %s", sorted({f.fcr for f in profiles.values()}),
                  sorted({f.n for f in profiles.values()}))
    await bench.finish()


@cocotb.test()
async def test_erase_en_off_and_mixed(dut):
    """Profiles with and without ERASE_EN in one stream: without it a flagged beat is decoded as received."""
    on = SMALL
    off = SMALL.with_(erase_en=0)
    other = ProfileFields(poly=0x4D, fcr=7, n=40, k=32, depth=2, erase_en=1, erase_max=3)
    bench = await start_bench(dut)
    await standard_setup(bench, {4: on, 5: off, 6: other})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    kinds = []
    for frame in range(9):
        index = (4, 5, 6)[frame % 3]
        fields = {4: on, 5: off, 6: other}[index]
        plan = FramePlan(fields, rng)
        # flagged beats with their LLRs intact on every other frame, garbage on the rest
        noise = frame % 2 == 0
        for cw in range(fields.depth):
            count = int(rng.integers(1, fields.erase_max + 1))
            start = int(rng.integers(0, fields.n - count + 1))
            plan.erase_symbols(cw, range(start, start + count), noise=noise)
            plan.plant(cw, int(rng.integers(0, reach(fields, count) + 1)) if noise else 0)
        kinds.append((index, noise))
        plan.send(bench, tag=0x40 + frame, index=index)
    await bench.drain(bound=20000)

    for word in bench.model.words:
        if word.profile.index == 5:
            bench.check(word.record.erased == 0 and not word.erased, f"stimulus: word {word.seq} erased without ERASE_EN")
        else:
            bench.check(word.record.erased >= 1, f"stimulus: word {word.seq} not erased with ERASE_EN")
    clean_off = [w for w in bench.model.words if w.profile.index == 5 and w.record.corrected == 0
                 and w.record.status == STATUS_OK]
    bench.check(clean_off, "stimulus: no word without ERASE_EN decoded its flagged beats as clean symbols")
    await bench.finish()


# Copies

@cocotb.test()
async def test_erase_combined_copies(dut):
    """A symbol is erased only when every copy was flagged there; eviction and timeout release flagged copies."""
    fields = SMALL
    limit = 4000
    bench = await start_bench(dut)
    clock = CombineClock(bench, margin=800)
    await standard_setup(bench, {2: fields})
    await set_comb_timeout(bench, limit)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    codewords = [encode(fields, [int(v) for v in rng.integers(0, 256, fields.k)]) for _ in range(fields.depth)]
    llrs = [channel.clean_llrs(c, 9) for c in codewords]

    def copy(tag, number, last, flagged):
        bench.note_sent(tag, codewords)
        return flag_beats(frame_beats(llrs, tag=tag, profile=2, copy=number, last_copy=last), flagged)

    # two copies: flagged apart and together
    bench.send_beats(copy(1, 0, 0, range(0, 12)))
    bench.send_beats(copy(1, 1, 1, range(8, 20)))
    # three copies all flagged on the same beats, over the limit for two codewords
    for number in range(3):
        bench.send_beats(copy(2, number, int(number == 2), range(40, 67)))
    # copy 0 flagged in one copy only
    bench.send_beats(copy(3, 0, 0, range(0, 96, 3)))
    bench.send_beats(copy(3, 1, 1, []))
    # five tags of copy 0: the fifth evicts tag 4, released with its own flags
    for tag in range(4, 9):
        bench.send_beats(copy(tag, 0, 0, range(tag, tag + 10)))
    await bench.drain(bound=20000)
    bench.check(bench.model.stats["SLOTS_EVICTED"] == 1, "stimulus: no eviction in the model")

    # the other four time out with their flags
    await wait_cycles(bench, limit + 2000)
    await bench.drain(bound=20000)
    bench.check(bench.model.stats["SLOTS_TIMEOUT"] == 4 and len(bench.model.words) == 32,
                f"stimulus: {bench.model.stats['SLOTS_TIMEOUT']} timeouts, {len(bench.model.words)} words")

    words = bench.model.words
    tag1 = [w.record.erased for w in words if w.tag == 1]
    bench.check(tag1 == [1, 1, 1, 1], f"stimulus: tag 1 erased {tag1}")
    tag2 = [(w.record.erased, w.record.erase_limit) for w in words if w.tag == 2]
    bench.check(tag2 == [(7, 1), (7, 1), (7, 1), (6, 0)], f"stimulus: tag 2 {tag2}")
    bench.check(all(w.record.erased == 0 and w.record.flags & FLAG_COMBINED for w in words if w.tag == 3),
                "stimulus: tag 3 erased where one copy only was flagged")
    clock.check_separated()
    await bench.finish()


@cocotb.test()
async def test_erase_in_lock_zero_llrs(dut):
    """Unflagged symbols with eight zero LLRs are erased on ERASE_EN profiles; one zero LLR is not an erasure."""
    on = SMALL
    off = SMALL.with_(erase_en=0)
    bench = await start_bench(dut)
    await standard_setup(bench, {1: on, 2: off})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    for frame in range(6):
        index = 1 + frame % 2
        fields = on if index == 1 else off
        plan = FramePlan(fields, rng)
        for cw in range(fields.depth):
            zeros = [int(s) for s in rng.choice(fields.n, int(rng.integers(1, 4)), replace=False)]
            for s in zeros:
                plan.llrs[cw][s] = 0
            # a reliability-0 symbol that carries information
            other = int(rng.choice([s for s in range(fields.n) if s not in zeros]))
            plan.llrs[cw][other][int(rng.integers(0, 8))] = 0
        plan.send(bench, tag=0x60 + frame, index=index)
    await bench.drain(bound=20000)
    expect(bench, [w for w in bench.model.words if w.profile.index == 1], lambda w: w.record.erased >= 1, "erased")
    expect(bench, [w for w in bench.model.words if w.profile.index == 2], lambda w: w.record.erased == 0, "not erased")
    await bench.finish()


# Screen

@cocotb.test()
async def test_erase_screen(dut):
    """Planted miscorrections with erasures fire the screen; corrections at erased positions or on in-lock
    symbols of reliability 0 do not, the first even at SCREEN_THR 0."""
    fields = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=1, erase_en=1, erase_max=6)
    bench = await start_bench(dut)
    await standard_setup(bench, {2: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    kinds = []
    for f in (0, 1, 2, 4, 5, 6):
        for weak in (False, True):
            sent, other, llrs, erased = miscorrection_with_erasures(fields, rng, f, screen_weak=weak)
            bench.note_sent(len(kinds), [sent])
            bench.send_beats(flag_beats(frame_beats([llrs], profile=2, tag=len(kinds)), erased))
            kinds.append(("weak" if weak else "reliable", f, other))
    await bench.drain(bound=20000)
    for word, (kind, f, other) in zip(bench.model.words, kinds):
        if f == fields.erase_max:
            # the erasure guard: one correction outside the erasures is too many at f = n - k - 2
            bench.check((word.record.status, word.record.path, word.record.flags & FLAG_SCREENED) ==
                        (STATUS_FAILED, PATH_HARD, 0) and not word.escalated,
                        f"stimulus: word {word.seq} (f {f}) not stopped by the erasure guard in the model")
        elif kind == "reliable":
            bench.check(bool(word.record.flags & FLAG_SCREENED) and word.record.status == STATUS_FAILED,
                        f"stimulus: word {word.seq} (f {f}) not screened in the model")
        else:
            bench.check(word.record.status == STATUS_OK and word.slot == other[:fields.k],
                        f"stimulus: word {word.seq} (f {f}) with reliability-0 corrections not OK as c'")

    # at SCREEN_THR 0 every correction outside the erasures fires it, and erasure corrections never do
    await bench.write(SCREEN_THR, 0)
    bench.model.screen_threshold = 0
    start = len(bench.model.words)
    for f in (1, 3, 6):
        plan = FramePlan(fields, rng)
        plan.erase_symbols(0, range(10, 10 + f))
        plan.send(bench, tag=0x80 + f, index=2)
        plan = FramePlan(fields, rng)
        plan.erase_symbols(0, range(10, 10 + f))
        plan.plant(0, 1)
        plan.send(bench, tag=0x90 + f, index=2)
    await bench.drain(bound=20000)
    for position, word in enumerate(model_words(bench, start)):
        screened = bool(word.record.flags & FLAG_SCREENED)
        # at f = 6 the guard refuses the one correction before the screen sees it
        expected = position % 2 == 1 and word.record.erased < fields.erase_max
        bench.check(screened == expected, f"stimulus: word {word.seq} screened {screened} in the model")
        bench.check(word.record.status == (STATUS_OK if position % 2 == 0 else STATUS_FAILED),
                    f"stimulus: word {word.seq} {word.record} in the model")
    await bench.finish()


# Soft path

def soft_words(fields, rng, count):
    """Words past the hard decoder's reach with erasures, f from 1 to n - k - 3 (a word at n - k - 2 never
    escalates). From f = n - k - 4 on, the sent codeword is beyond the erasure guard of the engine."""
    out = []
    for _ in range(count):
        plan = FramePlan(fields.with_(depth=1), rng)
        f = int(rng.integers(1, min(fields.erase_max, fields.n - fields.k - 3) + 1))
        start = int(rng.integers(0, fields.n - f + 1))
        plan.erase_symbols(0, range(start, start + f))
        plan.plant(0, reach(fields, f) + 1, magnitude=int(rng.integers(1, 3)))
        out.append(plan)
    return out


@cocotb.test()
async def test_erase_soft_rules(dut):
    """Escalated words with erasures under rules A and B at list sizes 1 to 4: list size and passes as the model."""
    base = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, budget=640, stop_rule=0, overload=0,
                         erase_en=1, erase_max=6)
    profiles = {2 * (size - 1) + rule: base.with_(max_list=size, stop_rule=rule)
                for size in range(1, 5) for rule in (0, 1)}
    bench = await start_bench(dut)
    await standard_setup(bench, profiles)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    for index, fields in profiles.items():
        # the first 2 of the 3 words of each profile in CI
        for number, plan in enumerate(soft_words(fields, rng, 3)[:scaled(3, 2)]):
            plan.send(bench, tag=0x10 * index + number, index=index)
    await bench.drain(bound=40000)

    words = bench.model.words
    expect(bench, words, lambda w: w.escalated and w.record.erased >= 1, "escalated with erasures")
    soft_ok = [w for w in words if w.record.path == PATH_SOFT and w.record.status == STATUS_OK]
    sizes = sorted({(w.profile.max_list, w.profile.fields.stop_rule, w.record.list_size) for w in words})
    dut._log.info("ERASE_SOFT %d words, %d released OK by an engine, (max list, rule, list size) %s",
                  len(words), len(soft_ok), sizes)
    bench.check(len(soft_ok) >= 4, f"stimulus: {len(soft_ok)} words released OK on the soft path")
    bench.check(any(w.record.list_size >= 2 for w in words), "stimulus: no word went past list size 1")
    await bench.finish()


@cocotb.test()
async def test_erase_extrinsic(dut):
    """Extrinsic output on an ERASE_EN profile: hard words with erasures and escalated ones."""
    fields = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=2, budget=640, max_list=2, stop_rule=0, overload=0,
                           ext_en=1, beta=50, erase_en=1, erase_max=6)
    bench = await start_bench(dut)
    await standard_setup(bench, {7: fields})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    # 4 frames with 3 escalations in CI, 8 in make regress
    for frame in range(scaled(8, 4)):
        plan = FramePlan(fields, rng)
        for cw in range(2):
            f = int(rng.integers(0, fields.erase_max + 1))
            start = int(rng.integers(0, fields.n - f + 1))
            plan.erase_symbols(cw, range(start, start + f))
            escalate = (frame + cw) % 3 == 0
            plan.plant(cw, reach(fields, f) + int(escalate), magnitude=1 if escalate else 2)
        plan.send(bench, tag=0x70 + frame, index=7)
    await bench.drain(bound=40000)
    words = bench.model.words
    hard_ok = [w for w in words if w.record.status == STATUS_OK and w.record.path == PATH_HARD and w.record.erased]
    soft_ok = [w for w in words if w.record.status == STATUS_OK and w.record.path == PATH_SOFT and w.record.erased]
    dut._log.info("ERASE_EXT %d words, %d hard OK and %d soft OK with erasures, %d slots checked",
                  len(words), len(hard_ok), len(soft_ok), bench.ext_checked)
    bench.check(hard_ok and soft_ok, "stimulus: no hard or no soft OK word with erasures")
    await bench.finish()
