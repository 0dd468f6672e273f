"""Copies of one tag around a recommit of their profile, judged by copy 0's snapshot."""

import cocotb

from model.combining import ADDED, DUPLICATE, MISMATCH, OPENED, RELEASED, SINGLE
from model.profiles import ProfileFields

from combine_bench import copy_beats, planted_copy, random_codewords, set_comb_timeout
from sizes import scaled
from tb import start_bench, standard_setup

# max list size 0 keeps every word on the hard path
BASE = ProfileFields(poly=0x2B, fcr=1, n=32, k=24, depth=3)
RESHAPED = BASE.with_(n=40, k=32, depth=2)
DEEPER = BASE.with_(depth=4)
OTHER_FIELD = BASE.with_(poly=0x1D)
OTHER_ROOT = BASE.with_(fcr=9)
INDEX = 2


class Copies:
    """Copies sent on one profile index whose values change between them, with the outcome the model must give."""

    def __init__(self, bench):
        self.bench = bench
        self.fields = None
        self.codewords = {}
        self.expected = []

    async def commit(self, fields):
        await self.bench.program_profile(INDEX, fields)
        self.fields = fields

    def send(self, tag, copy, last_copy, outcome):
        fields = self.fields
        key = (tag, fields.n, fields.k, fields.depth, fields.poly, fields.fcr)
        if key not in self.codewords:
            self.codewords[key] = random_codewords(self.bench.rng, fields)
        llrs = planted_copy(self.bench.rng, fields, self.codewords[key])
        beats = copy_beats(llrs, tag, copy, last_copy, INDEX)
        self.bench.send_beats(beats)
        self.expected.append((tag, copy, last_copy, outcome))
        return len(beats)

    async def accepted(self):
        bench = self.bench
        await bench.wait_for(lambda: bench.soft.empty() and not bench.soft.active, "the soft input to drain")

    def check(self):
        log = self.bench.model.combining.log
        differences = [f"{got} for {want}" for got, want in zip(log, self.expected) if got != want]
        if len(log) != len(self.expected):
            differences.append(f"{len(log)} judged, {len(self.expected)} sent")
        self.bench.check(not differences, "model judged the copies otherwise: " + "; ".join(differences))


def releases(bench):
    return [(w.tag, w.record.copies, w.profile.fields) for w in bench.model.words if w.record.cw == 0]


def mismatch_count(bench):
    return bench.model.stats["COPIES_MISMATCH"], bench.model.stats["COPIES_DUPLICATE"]


@cocotb.test()
async def test_recommit_between_copies(dut):
    """Another n, depth, field polynomial or FCR between two copies drops the later copy; equal values add."""
    bench = await start_bench(dut)
    await standard_setup(bench, {INDEX: BASE})
    await set_comb_timeout(bench, 0)
    copies = Copies(bench)
    copies.fields = BASE

    # other n and depth: copy 1 is a whole frame of the new shape, dropped even with LAST_COPY
    copies.send(0x10, 0, 0, OPENED)
    await copies.accepted()
    await copies.commit(RESHAPED)
    copies.send(0x10, 1, 1, MISMATCH)
    await copies.accepted()
    await copies.commit(BASE)
    copies.send(0x10, 2, 1, RELEASED)

    # a recommit with equal values
    copies.send(0x20, 0, 0, OPENED)
    await copies.accepted()
    await copies.commit(BASE)
    copies.send(0x20, 1, 1, RELEASED)

    # another field polynomial, a duplicate number judged before the snapshot, copy 3 mismatched
    copies.send(0x30, 0, 0, OPENED)
    await copies.accepted()
    await copies.commit(OTHER_FIELD)
    copies.send(0x30, 1, 0, MISMATCH)
    copies.send(0x30, 0, 1, DUPLICATE)
    copies.send(0x30, 3, 0, MISMATCH)
    await copies.accepted()
    await copies.commit(BASE)
    copies.send(0x30, 1, 0, ADDED)
    copies.send(0x30, 3, 0, RELEASED)

    # recommitted while copy 0 streams in: copy 0 keeps the snapshot of its SOF beat
    await copies.accepted()
    start = len(bench.monitor.soft_cycles)
    beats = copies.send(0x40, 0, 0, OPENED)
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= start + beats // 3, "copy 0 under way")
    await copies.commit(OTHER_ROOT)
    copies.send(0x40, 1, 1, MISMATCH)
    await copies.accepted()
    await copies.commit(BASE)
    copies.send(0x40, 1, 1, RELEASED)

    # copy 1 offered while the recommit compiles: its SOF waits and takes the new snapshot
    copies.send(0x45, 0, 0, OPENED)
    await copies.accepted()
    await bench.program_profile(INDEX, OTHER_ROOT, wait=False)
    bench.model.commit(INDEX)
    copies.fields = OTHER_ROOT
    copies.send(0x45, 1, 1, MISMATCH)
    await bench.wait_compile(INDEX)
    await copies.accepted()
    await copies.commit(BASE)
    copies.send(0x45, 1, 1, RELEASED)

    # another k only
    copies.send(0x48, 0, 0, OPENED)
    await copies.accepted()
    await copies.commit(BASE.with_(k=20))
    copies.send(0x48, 1, 1, MISMATCH)
    await copies.accepted()
    await copies.commit(BASE)
    copies.send(0x48, 2, 1, RELEASED)

    # another depth only, with n kept
    copies.send(0x50, 0, 0, OPENED)
    await copies.accepted()
    await copies.commit(DEEPER)
    copies.send(0x50, 1, 0, MISMATCH)
    copies.send(0x60, 0, 1, SINGLE)
    await copies.accepted()
    await copies.commit(BASE)
    copies.send(0x50, 1, 1, RELEASED)

    await bench.drain()
    copies.check()
    order = [(tag, count) for tag, count, _ in releases(bench)]
    bench.check(order == [(0x10, 2), (0x20, 2), (0x30, 3), (0x40, 2), (0x45, 2), (0x48, 2), (0x60, 1), (0x50, 2)],
                f"model releases {order}")
    bench.check(all(fields == BASE for tag, _, fields in releases(bench) if tag != 0x60),
                "model: a slot left copy 0's snapshot")
    bench.check(mismatch_count(bench) == (7, 1), f"model COPIES_MISMATCH, COPIES_DUPLICATE {mismatch_count(bench)}")
    await bench.finish()


@cocotb.test()
async def test_recommit_soft_fields_between_copies(dut):
    """A recommit of BUDGET, MAX_LIST, STOP_RULE or OVERLOAD alone also gives the later copy another snapshot."""
    bench = await start_bench(dut)
    await standard_setup(bench, {INDEX: BASE})
    await set_comb_timeout(bench, 0)
    copies = Copies(bench)
    copies.fields = BASE

    for tag, changed in ((0x70, BASE.with_(budget=300)), (0x71, BASE.with_(stop_rule=1)),
                         (0x72, BASE.with_(overload=1)), (0x73, BASE.with_(max_list=2, budget=640))):
        copies.send(tag, 0, 0, OPENED)
        await copies.accepted()
        await copies.commit(changed)
        copies.send(tag, 1, 1, MISMATCH)
        await copies.accepted()
        await copies.commit(BASE)
        copies.send(tag, 1, 1, RELEASED)

    await bench.drain()
    copies.check()
    order = [(tag, count) for tag, count, _ in releases(bench)]
    bench.check(order == [(0x70, 2), (0x71, 2), (0x72, 2), (0x73, 2)], f"model releases {order}")
    bench.check(mismatch_count(bench) == (4, 0), f"model COPIES_MISMATCH, COPIES_DUPLICATE {mismatch_count(bench)}")
    await bench.finish()


VARIANTS = (BASE, RESHAPED, DEEPER, OTHER_FIELD, OTHER_ROOT, BASE.with_(k=20), BASE.with_(budget=300))
SECOND = 3


@cocotb.test()
async def test_recommit_random_copies(dut):
    """Copies of several tags on two profile indices, with recommits of equal or other values between them."""
    bench = await start_bench(dut, soft_pause=0.03)
    await standard_setup(bench, {INDEX: BASE, SECOND: BASE})
    await set_comb_timeout(bench, 0)
    rng = bench.rng
    committed = {INDEX: BASE, SECOND: BASE}
    codewords = {}
    active = {}
    next_tag = 0x200
    frames = 0
    recommits = 0

    def send(tag, copy, last_copy, index):
        fields = committed[index]
        key = (tag, fields)
        if key not in codewords:
            codewords[key] = random_codewords(rng, fields)
        bench.send_beats(copy_beats(planted_copy(rng, fields, codewords[key]), tag, copy, last_copy, index))

    # 40 frames in CI, 90 in make regress
    while frames < scaled(90, 40):
        if rng.random() < 0.15:
            index = rng.choice((INDEX, SECOND))
            fields = rng.choice(VARIANTS)
            await bench.wait_for(lambda: bench.soft.empty() and not bench.soft.active, "the soft input to drain")
            await bench.program_profile(index, fields)
            committed[index] = fields
            recommits += 1
            continue
        if not active or (len(active) < 6 and rng.random() < 0.3):
            tag = next_tag
            next_tag += 1
            index = rng.choice((INDEX, SECOND))
            single = rng.random() < 0.2
            send(tag, 0, int(single), index)
            if not single:
                active[tag] = [index, 0]
        else:
            tag = rng.choice(sorted(active))
            index, copy = active[tag]
            copy = min(3, copy + rng.choice((0, 1, 1, 1, 2)))
            last_copy = int(copy == 3 or rng.random() < 0.35)
            send(tag, copy, last_copy, SECOND if index == INDEX and rng.random() < 0.08 else index)
            active[tag][1] = copy
            if last_copy:
                del active[tag]
        frames += 1

    for tag, (index, copy) in sorted(active.items()):
        send(tag, min(3, copy + 1), 1, index)
    await bench.drain()
    log = bench.model.combining.log
    outcomes = {outcome: sum(1 for entry in log if entry[3] == outcome) for outcome in {entry[3] for entry in log}}
    stats = bench.model.stats
    dut._log.info("RECOMMIT_RANDOM %d frames, %d recommits, outcomes %s, COPIES_MISMATCH %d, SLOTS_EVICTED %d",
                  len(log), recommits, outcomes, stats["COPIES_MISMATCH"], stats["SLOTS_EVICTED"])
    bench.check(outcomes.get(MISMATCH, 0) >= 5 and outcomes.get(ADDED, 0) + outcomes.get(RELEASED, 0) >= 10,
                f"the run judged too few mismatched or added copies: {outcomes}")
    await bench.finish()
