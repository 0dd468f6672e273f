"""Test-pattern load and deltas against the model: test positions, erasures, the
copy, the parity flag and the syndrome changes, under backpressure and clear."""

import re
from collections import deque
from dataclasses import dataclass, field
from functools import cached_property

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from model import profiles
from model.test_pattern import tp_rebuild, tp_syndrome_deltas, tp_test_positions
from sizes import scaled
from unit.tp_common import code, label, pack, red_constants, seeded, unpack

CLOCK_NS = 10
BITS = 8
ETA_MAX = 4
NK_MAX = 32
ERASE_POINTS = 32
RET_SLOTS = 22
RET_SLOT_DEPTH = 256

# Budgets of the design's Timing section at RS(255,223) with eta 4: the load
# takes n cycles "plus a few", read here as at most 8, and the deltas "about
# 40", read here as at most 44
LOAD_EXTRA_MAX = 8
DELTA_CYCLES_MAX = 44

FIELD_POLYS = [poly for poly in range(0x100, 0x200) if profiles.is_primitive(poly)]


@dataclass
class Word:
    profile: object
    eta: int
    sums: list
    bad: set = field(default_factory=set)
    name: str = ""
    slot: int = None
    fill: int = None
    req: int = None
    take: int = None
    next_read: int = 0
    mid_offer: int = None
    mid_take: int = None
    mid_payload: tuple = None
    out_offer: int = None
    out_take: int = None
    out_payload: tuple = None

    @cached_property
    def rebuilt(self):
        return tp_rebuild(self.sums, self.profile.erase_en)

    @cached_property
    def tests(self):
        rebuilt = self.rebuilt
        return tp_test_positions(rebuilt.reliability, rebuilt.erased, self.eta)

    def point(self, index):
        return int(self.profile.gf.alpha_pow(self.profile.n - 1 - index))

    @cached_property
    def expected_word(self):
        """eta, the four test fields packed, f and the 32 points packed, from the model."""
        rebuilt = self.rebuilt
        pad = [0] * (ETA_MAX - self.eta)
        index = [j for j in self.tests] + pad
        flip = [rebuilt.flip[j] for j in self.tests] + pad
        point = [self.point(j) for j in self.tests] + pad
        hard = [rebuilt.hard[j] for j in self.tests] + pad
        erased = [j for j, mark in enumerate(rebuilt.erased) if mark]
        points = [self.point(j) for j in erased[:ERASE_POINTS]]
        return (self.eta, pack(index), pack(flip), pack(point), pack(hard), len(erased), pack(points))

    @cached_property
    def expected_deltas(self):
        tests = [(j, self.rebuilt.flip[j]) for j in self.tests]
        rows = tp_syndrome_deltas(self.profile, tests)
        rows = [list(row) + [0] * (NK_MAX - len(row)) for row in rows]
        rows += [[0] * NK_MAX] * (ETA_MAX - len(rows))
        return pack([pack(row) for row in rows], NK_MAX * 8)

    def stored(self, address):
        return pack(self.sums[address])

    def describe(self):
        return f"{self.name or 'word'} {label(self.profile)} eta {self.eta}"


WORD_FIELDS = ("eta", "test index", "test flip", "test point", "test hard", "erasure count",
               "erasure points")


def random_sums(rng, n, style=None):
    style = style or rng.choice(["uniform", "small", "noisy", "mixed"])
    if style == "uniform":
        return [[rng.randint(-128, 127) for _ in range(BITS)] for _ in range(n)]
    if style == "small":
        return [[rng.randint(-6, 6) for _ in range(BITS)] for _ in range(n)]
    if style == "noisy":
        return [[max(-128, min(127, rng.choice([-1, 1]) * 40 + int(rng.gauss(0, 30))))
                 for _ in range(BITS)] for _ in range(n)]
    sums = random_sums(rng, n, "uniform")
    for position in rng.sample(range(n), min(n, 8)):
        sums[position] = [rng.choice([-128, 127, 0, 1, -1, rng.randint(-3, 3)]) for _ in range(BITS)]
    return sums


def random_word(rng, profile, eta=None, style=None, name=""):
    eta = eta if eta is not None else rng.randint(1, min(ETA_MAX, profile.n))
    return Word(profile, eta, random_sums(rng, profile.n, style), name=name)


class Bench:
    """Drives both units a cycle at a time from the falling edge and checks the
    reads, the copy writes and both handshakes against the model. As from a
    queue, the request lines carry junk from the cycle after a take and the next
    word is offered at once."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.problems = []
        self.fill_width = len(dut.in_req_fill)
        self.slot = rng.randrange(RET_SLOTS)
        self.done = []
        self.load_word = None
        self.delta_words = deque()
        self.writes = {}
        self.optional_writes = {}
        self.mid_held = False
        self.out_held = False
        self.drive_junk_request()

    # stimulus helpers

    def drive_junk_request(self):
        dut, rng = self.dut, self.rng
        dut.in_req_fill.value = rng.getrandbits(self.fill_width)
        for name, width in (("prof_poly", 8), ("prof_fcr", 8), ("prof_n", 8), ("prof_k", 8),
                            ("prof_erase_en", 1), ("prof_erase_max", 6), ("prof_red", 56),
                            ("prof_alpha_fcr", 8), ("prof_alpha_1mfcr", 8), ("prof_alpha_top", 8),
                            ("prof_nk", 6), ("prof_t", 5), ("prof_roots", 256),
                            ("word_ret_slot", 5), ("word_eta", 3)):
            getattr(dut, name).value = rng.getrandbits(width)

    def drive_request(self, word):
        dut, profile = self.dut, word.profile
        gf = profile.gf
        dut.in_req_fill.value = word.fill
        dut.prof_poly.value = profile.poly & 0xFF
        dut.prof_fcr.value = profile.fcr
        dut.prof_n.value = profile.n
        dut.prof_k.value = profile.k
        dut.prof_erase_en.value = profile.erase_en
        dut.prof_erase_max.value = profile.erase_max
        dut.prof_red.value = pack(red_constants(profile.poly))
        dut.prof_alpha_fcr.value = profile.alpha_fcr
        dut.prof_alpha_1mfcr.value = int(gf.alpha_pow(1 - profile.fcr))
        dut.prof_alpha_top.value = profile.alpha_top
        dut.prof_nk.value = profile.nk
        dut.prof_t.value = profile.t
        dut.prof_roots.value = pack(profile.roots)
        dut.word_ret_slot.value = word.slot
        dut.word_eta.value = word.eta

    def store(self, word):
        """The word's sums and parity marks into a retention slot the load is not reading."""
        self.slot = (self.slot + self.rng.randint(1, RET_SLOTS - 1)) % RET_SLOTS
        word.slot = self.slot
        word.fill = self.rng.getrandbits(self.fill_width)
        base = word.slot * RET_SLOT_DEPTH
        for address in range(word.profile.n):
            self.dut.ret_mem[base + address].value = word.stored(address)
            self.dut.ret_bad[base + address].value = int(address in word.bad)

    def problem(self, text):
        self.problems.append(f"cycle {self.cycle}: {text}")

    # monitors

    def read_word_payload(self, prefix):
        dut = self.dut
        return tuple(int(getattr(dut, f"{prefix}_{name}").value) for name in
                     ("eta", "test_index", "test_flip", "test_point", "test_hard",
                      "erase_count", "erase_points"))

    def compare_word(self, word, where, got):
        for name, have, want in zip(WORD_FIELDS, got, word.expected_word):
            if have != want:
                if name in ("test index", "test flip", "test point", "test hard"):
                    have, want = unpack(have, ETA_MAX), unpack(want, ETA_MAX)
                elif name == "erasure points":
                    have, want = unpack(have, ERASE_POINTS), unpack(want, ERASE_POINTS)
                self.problem(f"{word.describe()}: {where} {name} {have}, model {want}")

    def check_load_side(self, take):
        dut, cycle = self.dut, self.cycle
        if take is not None:
            if self.load_word is not None:
                self.problem(f"took {take.describe()} while holding {self.load_word.describe()}")
            take.take = cycle
            self.load_word = take

        # retention reads in stream order from the word's slot
        if int(dut.ret_rd_en.value):
            word = self.load_word
            slot, address = int(dut.ret_rd_slot.value), int(dut.ret_rd_addr.value)
            if word is None:
                self.problem(f"read of slot {slot} address {address} with no word in the load")
            else:
                if slot != word.slot or address != word.next_read:
                    self.problem(f"{word.describe()}: read slot {slot} address {address}, "
                                 f"expected slot {word.slot} address {word.next_read}")
                if word.next_read >= word.profile.n:
                    self.problem(f"{word.describe()}: read past n")
                else:
                    self.writes[cycle + 2] = (word, address)
                word.next_read += 1

        # copy writes in the cycle after each symbol arrives
        expected = self.writes.pop(cycle, None)
        optional = self.optional_writes.pop(cycle, None)
        if int(dut.copy_wr_en.value):
            address, data = int(dut.copy_wr_addr.value), int(dut.copy_wr_data.value)
            want = expected or optional
            if want is None:
                self.problem(f"copy write at address {address} with no symbol arrived")
            else:
                word, want_address = want
                if (address, data) != (want_address, word.stored(want_address)):
                    self.problem(f"{word.describe()}: copy write address {address} data {data:#x}, "
                                 f"expected address {want_address} data {word.stored(want_address):#x}")
        elif expected is not None:
            word, address = expected
            self.problem(f"{word.describe()}: no copy write of address {address} the cycle after it arrived")

    def check_middle(self):
        dut, cycle = self.dut, self.cycle
        valid = int(dut.mid_valid.value)
        if not valid:
            if self.mid_held:
                self.problem("load offer withdrawn before the deltas took it")
            self.mid_held = False
            return
        word = self.load_word
        if word is None:
            self.problem("load offers a word it does not hold")
            self.mid_held = False
            return
        payload = ((int(dut.mid_req.value),) + self.read_word_payload("mid")
                   + (int(dut.mid_parity_error.value),))
        if word.mid_offer is None:
            word.mid_offer = cycle
            if word.next_read != word.profile.n:
                self.problem(f"{word.describe()}: offered after {word.next_read} of {word.profile.n} reads")
            word.mid_payload = payload
        elif payload != word.mid_payload:
            self.problem(f"{word.describe()}: load offer changed while held")
            word.mid_payload = payload
        ready = int(dut.mid_ready.value)
        self.mid_held = not ready
        if ready:
            req, *fields, parity = payload
            if req != word.req:
                self.problem(f"{word.describe()}: load request {req:#x}, sent {word.req:#x}")
            self.compare_word(word, "load", tuple(fields))
            if parity != int(bool(word.bad)):
                self.problem(f"{word.describe()}: parity error {parity} with {len(word.bad)} bad reads")
            word.mid_take = cycle
            self.load_word = None
            self.delta_words.append(word)

    def check_output(self, ready):
        dut, cycle = self.dut, self.cycle
        valid = int(dut.out_valid.value)
        if not valid:
            if self.out_held:
                self.problem("deltas offer withdrawn before it was taken")
            self.out_held = False
            return None
        if not self.delta_words:
            self.problem("deltas offer a word they do not hold")
            self.out_held = False
            return None
        word = self.delta_words[0]
        payload = ((int(dut.out_req.value),) + self.read_word_payload("out")
                   + (int(dut.out_deltas.value), int(dut.out_parity_error.value)))
        if word.out_offer is None:
            word.out_offer = cycle
            if cycle <= word.mid_take:
                self.problem(f"{word.describe()}: deltas offered in the cycle they were taken")
            word.out_payload = payload
        elif payload != word.out_payload:
            self.problem(f"{word.describe()}: deltas offer changed while held")
            word.out_payload = payload
        self.out_held = not ready
        if not ready:
            return None
        req, *fields, deltas, parity = payload
        if req != word.req:
            self.problem(f"{word.describe()}: deltas request {req:#x}, sent {word.req:#x}")
        if parity != int(bool(word.bad)):
            self.problem(f"{word.describe()}: deltas parity error {parity} with {len(word.bad)} bad reads")
        self.compare_word(word, "deltas", tuple(fields))
        if deltas != word.expected_deltas:
            have = [unpack(row, NK_MAX) for row in unpack(deltas, ETA_MAX, NK_MAX * 8)]
            want = [unpack(row, NK_MAX) for row in unpack(word.expected_deltas, ETA_MAX, NK_MAX * 8)]
            for test, (got_row, want_row) in enumerate(zip(have, want)):
                if got_row != want_row:
                    self.problem(f"{word.describe()}: deltas[{test}] {got_row}, model {want_row}")
        word.out_take = cycle
        self.delta_words.popleft()
        self.done.append(word)
        return word

    def drop_all(self):
        """A clear drops every word in hand; its symbols still in flight may be written."""
        for when in list(self.writes):
            self.optional_writes[when] = self.writes.pop(when)
        self.load_word = None
        self.delta_words.clear()
        self.mid_held = False
        self.out_held = False

    # main loop

    async def run(self, words, out_ready_rate=1.0, stall_burst=0, serial=False,
                  readback=False, clear_at=None):
        """Send the words and check every one. serial waits for each word to
        leave the deltas before the next, readback then reads the copy RAM,
        clear_at(bench) returns True in a cycle that asserts clear."""
        dut, rng = self.dut, self.rng
        pending = deque(words)
        presented = None
        stall_left = 0
        readback_word = None
        readback_address = 0
        junk_due = False
        # cycle watchdog
        slack = 4 if stall_burst or out_ready_rate < 1 else 2
        limit = self.cycle + sum(word.profile.n + 120 for word in words) * slack + 500

        while pending or presented or self.load_word or self.delta_words or readback_word:
            if self.cycle >= limit:
                self.problem(f"watchdog: {len(pending)} words unsent, load holds "
                             f"{self.load_word.describe() if self.load_word else 'nothing'}, "
                             f"{len(self.delta_words)} in the deltas")
                break
            if junk_due:
                self.drive_junk_request()
                junk_due = False
            clear = bool(clear_at and clear_at(self))
            dut.clear.value = int(clear)

            # input
            if presented is None and pending and not clear:
                if not serial or not (self.load_word or self.delta_words or readback_word):
                    presented = pending.popleft()
                    self.store(presented)
                    self.drive_request(presented)
            dut.in_valid.value = int(presented is not None and not clear)

            # output
            if stall_left > 0:
                stall_left -= 1
                ready = 0
            else:
                ready = int(rng.random() < out_ready_rate)
                if not ready and stall_burst:
                    stall_left = rng.randint(0, stall_burst)
            if clear:
                ready = 0
            dut.out_ready.value = ready
            dut.ret_junk.value = rng.getrandbits(64)
            if readback_word is not None:
                dut.copy_rd_addr.value = readback_address

            await Timer(1, unit="ns")

            take = None
            if presented is not None and not clear:
                if presented.req is None:
                    presented.req = int(dut.in_req.value)
                if int(dut.in_ready.value):
                    take = presented
                    presented = None
            self.check_load_side(take)
            self.check_middle()
            finished = self.check_output(ready)

            if readback_word is not None:
                data = int(dut.copy_rd_data.value)
                if data != readback_word.stored(readback_address):
                    self.problem(f"{readback_word.describe()}: copy RAM address {readback_address} "
                                 f"holds {data:#x}, expected {readback_word.stored(readback_address):#x}")
                readback_address += 1
                if readback_address == readback_word.profile.n:
                    readback_word = None
            if finished is not None and readback:
                readback_word, readback_address = finished, 0

            if clear:
                self.drop_all()
            # junk from the next cycle on, once the take has been clocked
            junk_due = take is not None

            await FallingEdge(dut.clk)
            self.cycle += 1

        dut.clear.value = 0
        dut.in_valid.value = 0
        self.report()

    def report(self):
        for line in self.problems[:12]:
            self.dut._log.error(line)
        # one line per kind of problem, numbers left out
        kinds = {}
        for line in self.problems:
            kind = re.sub(r"0x[0-9a-f]+|\[[^]]*\]|\d+", "#", line.split(": ", 1)[1])
            kinds.setdefault(kind, line)
        for kind, line in list(kinds.items())[:20]:
            self.dut._log.error(f"kind: {line}")
        assert not self.problems, f"{len(self.problems)} problems"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    for name in ("clear", "in_valid", "out_ready", "ret_junk", "copy_rd_addr"):
        getattr(dut, name).value = 0
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def cycle_log(dut, words, title):
    """Load (take to offer, less n) and deltas (take to offer) per code."""
    by_code = {}
    for word in words:
        if word.out_take is None:
            continue
        entry = by_code.setdefault(label(word.profile), ([], []))
        entry[0].append(word.mid_offer - word.take - word.profile.n)
        entry[1].append(word.out_offer - word.mid_take)
    for name, (load, delta) in by_code.items():
        dut._log.info(f"{title} {name}: load n + {min(load)}..{max(load)}, deltas {min(delta)}..{max(delta)} "
                      f"cycles over {len(load)} words")


# Full, shortened and short codes, the last in another field and FCR
STANDARD_CODES = [
    (0x11D, 0, 255, 223),
    (0x11D, 0, 40, 32),
    (0x11D, 1, 24, 12),
    (0x12B, 120, 97, 75),
]


@cocotb.test()
async def test_random_codes(dut):
    """Random words at RS(255,223), RS(40,32), RS(24,12), a shortened code with
    another field and FCR and a random code, eta 1 to 4, some output stalls."""
    await start(dut)
    rng = seeded("codes")
    codes = [code(*entry) for entry in STANDARD_CODES]
    nk = 2 * rng.randint(1, 16)
    n = rng.randint(nk + 1, 255)
    codes.append(code(rng.choice(FIELD_POLYS), rng.randrange(256), n, n - nk))
    words = []
    per_code = scaled(40, 12)
    for profile in codes:
        for number in range(per_code):
            words.append(random_word(rng, profile, eta=1 + number % ETA_MAX))
    rng.shuffle(words)
    bench = Bench(dut, rng)
    # the first words one at a time with the copy read back, the rest streamed
    first = len(codes)
    await bench.run(words[:first], serial=True, readback=True)
    await bench.run(words[first:], out_ready_rate=0.8, stall_burst=6)
    cycle_log(dut, words, "random codes")


@cocotb.test()
async def test_erasures(dut):
    """ERASE_EN profiles: the count f, the first 32 points, zeros past the last,
    erased positions never test positions, partly zero positions not erased,
    and all-zero positions not erased without ERASE_EN."""
    await start(dut)
    rng = seeded("erasures")
    wide = code(0x11D, 0, 255, 223, erase_en=1, erase_max=30)
    small = code(0x187, 7, 40, 32, erase_en=1, erase_max=6)
    odd = code(0x163, 120, 150, 130, erase_en=1, erase_max=18)
    plain = code(0x11D, 0, 60, 44, erase_en=0, erase_max=14)
    words = []

    def erased_word(profile, indices, eta, name):
        word = random_word(rng, profile, eta=eta, name=name)
        for index in indices:
            word.sums[index] = [0] * BITS
        return word

    for profile in (wide, small, odd):
        n = profile.n
        sets = {
            "none": [],
            "first": [0],
            "last": [n - 1],
            "ends": [0, n - 1],
            "erase_max": rng.sample(range(n), profile.erase_max),
            "32": rng.sample(range(n), min(32, n - ETA_MAX)),
            "33": rng.sample(range(n), min(33, n - ETA_MAX)),
            "most": rng.sample(range(n), n - ETA_MAX),
            "leading": list(range(min(40, n - ETA_MAX))),
        }
        for name, indices in sets.items():
            for eta in ((1, 4) if name in ("most", "32", "33") else (rng.randint(1, 4),)):
                words.append(erased_word(profile, indices, eta, name))
    # partly zero positions carry a zero reliability but are not erased
    word = erased_word(wide, rng.sample(range(255), 10), 4, "partly zero")
    for index in rng.sample([j for j in range(255) if any(word.sums[j])], 6):
        word.sums[index][rng.randrange(BITS)] = 0
    words.append(word)
    # without ERASE_EN all-zero positions are ordinary and can be test positions
    unmarked = erased_word(plain, rng.sample(range(60), 5), 4, "no erase_en")
    words.append(unmarked)
    words += [erased_word(profile, rng.sample(range(profile.n), rng.randint(0, profile.n - ETA_MAX)),
                          rng.randint(1, 4), "random")
              for profile in (wide, small, odd) for _ in range(scaled(8, 3))]

    for word in words:
        erased = set(j for j, mark in enumerate(word.rebuilt.erased) if mark)
        assert not erased & set(word.tests), "model chose an erased test position"
    assert any(sum(w.rebuilt.erased) > ERASE_POINTS for w in words)
    assert not any(unmarked.rebuilt.erased)

    bench = Bench(dut, rng)
    await bench.run(words, out_ready_rate=0.7, stall_burst=4)
    for word in words:
        erased = [j for j, mark in enumerate(word.rebuilt.erased) if mark]
        shown = unpack(word.mid_payload[2], ETA_MAX)[:word.eta]
        assert not set(shown) & set(erased), f"{word.describe()}: erased position among tests {shown}"


@cocotb.test()
async def test_equal_reliabilities(dut):
    """Ties: every position equally reliable takes the lowest indices, and a tie
    of bits flips the lowest one."""
    await start(dut)
    rng = seeded("ties")
    words = []
    for profile in (code(0x11D, 0, 255, 223), code(0x12B, 3, 40, 32), code(0x11D, 0, 24, 12)):
        for magnitude in (0, 1, 57, 127, 128):
            sums = [[rng.choice([-1, 1]) * magnitude if magnitude < 128 else -128
                     for _ in range(BITS)] for _ in range(profile.n)]
            words.append(Word(profile, rng.randint(1, 4), sums, name=f"all |{magnitude}|"))
        # equal r, one chosen minimum bit per position, ties left at the higher indices
        sums = []
        for _ in range(profile.n):
            row = [rng.choice([-1, 1]) * rng.randint(21, 127) for _ in range(BITS)]
            for bit in rng.sample(range(BITS), rng.randint(1, 3)):
                row[bit] = rng.choice([-20, 20])
            sums.append(row)
        words.append(Word(profile, 4, sums, name="equal r, bit ties"))
        # a few tied minima spread over the word
        sums = random_sums(rng, profile.n, "uniform")
        for row in sums:
            for bit in range(BITS):
                if abs(row[bit]) < 9:
                    row[bit] = 9 if row[bit] >= 0 else -9
        for index in rng.sample(range(profile.n), 6):
            sums[index] = [rng.choice([-8, 8]) if bit in (2, 5) else 100 for bit in range(BITS)]
        words.append(Word(profile, 4, sums, name="six tied positions"))

    for word in words:
        if word.name.startswith("all"):
            assert word.tests == list(range(word.eta)), "model breaks an all-equal tie"
            assert all(word.rebuilt.flip[j] == 1 for j in word.tests)
    bench = Bench(dut, rng)
    await bench.run(words, out_ready_rate=0.9)


def ranked_sums(rng, reliabilities):
    """Sums whose smallest magnitude at each position is the given reliability."""
    sums = []
    for rel in reliabilities:
        row = [rng.choice([-1, 1]) * rng.randint(rel, 127) if rel < 128 else -128 for _ in range(BITS)]
        row[rng.randrange(BITS)] = -rel if rel == 128 or rng.random() < 0.5 else rel
        sums.append(row)
    return sums


@cocotb.test()
async def test_sort_order(dut):
    """The sorted register under every insertion order: reliabilities falling
    with the index (each symbol takes the head), rising, the least reliable
    symbols last, and ties between the first and the last index."""
    await start(dut)
    rng = seeded("sort")
    words = []
    for profile in (code(0x11D, 0, 255, 223), code(0x1F5, 77, 30, 20), code(0x11D, 0, 5, 1)):
        n = profile.n
        for eta in range(1, min(ETA_MAX, n) + 1):
            words.append(Word(profile, eta, ranked_sums(rng, [max(0, 127 - j // 2) for j in range(n)]),
                              name="falling"))
            words.append(Word(profile, eta, ranked_sums(rng, [min(128, j // 2) for j in range(n)]),
                              name="rising"))
        rels = [rng.randint(60, 128) for _ in range(n)]
        for offset, index in enumerate(range(n - min(n, ETA_MAX), n)):
            rels[index] = 10 + offset
        words.append(Word(profile, 4 if n >= 4 else n, ranked_sums(rng, rels), name="least at the end"))
        rels = [rng.randint(60, 128) for _ in range(n)]
        rels[0] = rels[n - 1] = 5
        rels[n // 2] = 6
        words.append(Word(profile, min(3, n), ranked_sums(rng, rels), name="first and last tied"))
    for word in words:
        lowest = sorted(word.rebuilt.reliability)[:word.eta]
        assert [word.rebuilt.reliability[j] for j in word.tests] == lowest
    bench = Bench(dut, rng)
    await bench.run(words, out_ready_rate=0.8)


@cocotb.test()
async def test_fields_and_fcr(dut):
    """Deltas in every primitive field and for FCR 0, 255 and each single bit,
    so that every step of the square-and-multiply is taken."""
    await start(dut)
    rng = seeded("fields")
    words = []
    for number, poly in enumerate(FIELD_POLYS):
        nk = 2 * rng.randint(1, 16)
        n = rng.randint(nk + 1, min(255, nk + 40))
        words.append(random_word(rng, code(poly, rng.randrange(256), n, n - nk), eta=1 + number % ETA_MAX))
    for fcr in [0, 255] + [1 << bit for bit in range(8)]:
        words.append(random_word(rng, code(rng.choice(FIELD_POLYS), fcr, 60, 28), eta=4))
    bench = Bench(dut, rng)
    await bench.run(words, out_ready_rate=0.8)


@cocotb.test()
async def test_reliability_128(dut):
    """Sums of -128, whose magnitude 128 is the largest reliability, against 127
    and mixed with random sums."""
    await start(dut)
    rng = seeded("128")
    words = []
    for profile in (code(0x11D, 0, 255, 223), code(0x163, 200, 40, 32)):
        n = profile.n
        words.append(Word(profile, 4, [[-128] * BITS for _ in range(n)], name="all -128"))
        sums = [[-128] * BITS for _ in range(n)]
        for index in rng.sample(range(n), 3):
            sums[index] = [-128] * BITS
            sums[index][rng.randrange(BITS)] = 127
        words.append(Word(profile, 4, sums, name="-128 and three 127"))
        sums = [[rng.choice([-128, 127, -127]) for _ in range(BITS)] for _ in range(n)]
        words.append(Word(profile, 4, sums, name="-128, -127 and 127"))
        sums = random_sums(rng, n, "uniform")
        for row in sums:
            for bit in rng.sample(range(BITS), 3):
                row[bit] = -128
        words.append(Word(profile, rng.randint(1, 4), sums, name="random with -128"))
    bench = Bench(dut, rng)
    await bench.run(words, out_ready_rate=0.8)


@cocotb.test()
async def test_k1(dut):
    """k = 1 with n = 2t + 1: RS(3,1) with every position a test position, in
    several fields and FCRs, and RS(33,1)."""
    await start(dut)
    rng = seeded("k1")
    words = []
    for poly, fcr in ((0x11D, 0), (0x11D, 1), (0x12B, 120), (rng.choice(FIELD_POLYS), 255)):
        profile = code(poly, fcr, 3, 1)
        for _ in range(scaled(6, 3)):
            words.append(random_word(rng, profile, eta=3, name="RS(3,1)"))
        words.append(random_word(rng, profile, eta=rng.randint(1, 2), name="RS(3,1)"))
    words.append(random_word(rng, code(0x11D, 0, 33, 1), eta=4, name="RS(33,1)"))
    for word in words:
        if word.profile.n == 3 and word.eta == 3:
            assert sorted(word.tests) == [0, 1, 2]
    bench = Bench(dut, rng)
    await bench.run(words, out_ready_rate=0.8, stall_burst=3)


@cocotb.test()
async def test_parity_errors(dut):
    """Parity errors on reads set the flag and every symbol is still copied; a
    clean word after one is not flagged."""
    await start(dut)
    rng = seeded("parity")
    words = []
    for profile in (code(0x11D, 0, 255, 223), code(0x11D, 1, 24, 12), code(0x12B, 120, 97, 75)):
        n = profile.n
        for bad in ({0}, {n - 1}, set(rng.sample(range(n), 5)), set(range(n)), set()):
            word = random_word(rng, profile, name=f"{len(bad)} bad reads")
            word.bad = bad
            words.append(word)
    assert any(not word.bad for word in words) and any(word.bad for word in words)
    bench = Bench(dut, rng)
    await bench.run(words, serial=True, readback=True)
    # streamed, flagged and clean words alternating
    words = []
    for number in range(scaled(16, 6)):
        word = random_word(rng, code(*STANDARD_CODES[number % 4]), name="streamed")
        if number % 2 == 0:
            word.bad = set(rng.sample(range(word.profile.n), rng.randint(1, 3)))
        words.append(word)
    await bench.run(words, out_ready_rate=0.6, stall_burst=5)


@cocotb.test()
async def test_backpressure(dut):
    """Output ready low for random stretches: both offers are held unchanged and
    nothing is lost or duplicated."""
    await start(dut)
    rng = seeded("backpressure")
    codes = [code(*entry) for entry in STANDARD_CODES[1:]] + [code(0x11D, 0, 3, 1)]
    words = [random_word(rng, rng.choice(codes)) for _ in range(scaled(120, 40))]
    words += [random_word(rng, code(*STANDARD_CODES[0])) for _ in range(scaled(6, 2))]
    rng.shuffle(words)
    bench = Bench(dut, rng)
    await bench.run(words, out_ready_rate=0.3, stall_burst=60)
    await bench.run([random_word(rng, rng.choice(codes)) for _ in range(scaled(30, 10))],
                    out_ready_rate=0.05, stall_burst=20)


async def clear_case(dut, rng, bench, victims, when, title, out_ready_rate=0.5):
    """Words cleared away in the cycle that when(bench) picks, then clean words."""
    cleared = []

    def clear_at(bench):
        if not cleared and when(bench):
            cleared.append(bench.cycle)
            return True
        return False

    await bench.run(victims, clear_at=clear_at, out_ready_rate=out_ready_rate)
    assert cleared, f"{title}: the clear never came"
    dut._log.info(f"{title}: clear in cycle {cleared[0]}")
    clean = [random_word(rng, code(*STANDARD_CODES[number % 4]), name=f"after {title}")
             for number in range(3)]
    await bench.run(clean[:1], serial=True, readback=True)
    await bench.run(clean[1:], out_ready_rate=0.7)
    for word in clean:
        assert word.out_take is not None


@cocotb.test()
async def test_clear(dut):
    """clear in the middle of a load, with the load's offer held, in the middle
    of the deltas and with their offer held, a clean word following each, and
    clears at random cycles of a stream."""
    await start(dut)
    rng = seeded("clear")
    bench = Bench(dut, rng)
    wide = code(*STANDARD_CODES[0])
    for _ in range(scaled(4, 2)):
        # mid load: parity errors in the victim so a stale flag would show
        victim = random_word(rng, wide, name="cleared in load")
        victim.bad = {rng.randrange(wide.n)}
        depth = rng.randint(1, wide.n - 1)
        await clear_case(dut, rng, bench, [victim],
                         lambda bench, victim=victim, depth=depth: victim.next_read >= depth, "mid load")

        # the load's offer held behind a busy deltas stage
        first, second = random_word(rng, wide), random_word(rng, wide, name="held at load")
        second.bad = {0}
        await clear_case(dut, rng, bench, [first, second],
                         lambda bench, second=second: second.mid_offer is not None
                         and bench.cycle > second.mid_offer + 1, "load offer held", 0.0)

        # mid deltas, the next word loading
        first = random_word(rng, wide, name="cleared in deltas")
        second = random_word(rng, code(*STANDARD_CODES[1]), name="loading beside")
        wait = rng.randint(1, 20)
        await clear_case(dut, rng, bench, [first, second],
                         lambda bench, first=first, wait=wait: first.mid_take is not None
                         and (bench.cycle == first.mid_take + wait or first.out_offer is not None),
                         "mid deltas")

        # the deltas' offer held
        first = random_word(rng, code(*STANDARD_CODES[2]), name="held at deltas")
        await clear_case(dut, rng, bench, [first],
                         lambda bench, first=first: first.out_offer is not None
                         and bench.cycle > first.out_offer + 2, "deltas offer held", 0.0)

    # clears at random cycles in a stream, every word not cleared checked
    codes = [code(*entry) for entry in STANDARD_CODES[1:]] + [code(0x11D, 0, 3, 1)]
    words = [random_word(rng, rng.choice(codes), name="stream") for _ in range(scaled(120, 40))]
    clears = []

    def random_clear(bench):
        if rng.random() < 0.01:
            clears.append(bench.cycle)
            return True
        return False

    await bench.run(words, out_ready_rate=0.6, stall_burst=6, clear_at=random_clear)
    finished = sum(word.out_take is not None for word in words)
    dut._log.info(f"random clears: {len(clears)} clears, {finished} of {len(words)} words through")
    assert clears and finished < len(words) and finished > len(words) // 3


@cocotb.test()
async def test_back_to_back(dut):
    """Words back to back with both sides always ready: short codes so the deltas
    and the load overlap, and every word checked."""
    await start(dut)
    rng = seeded("b2b")
    codes = [code(0x11D, 0, 3, 1), code(0x11D, 1, 24, 12), code(0x12B, 120, 40, 32),
             code(0x163, 9, 12, 2), code(0x11D, 0, 255, 223)]
    words = [random_word(rng, rng.choice(codes[:4])) for _ in range(scaled(300, 80))]
    words += [random_word(rng, codes[4]) for _ in range(scaled(6, 2))]
    bench = Bench(dut, rng)
    await bench.run(words)
    gaps = [later.take - earlier.mid_take for earlier, later in zip(words, words[1:])]
    dut._log.info(f"back to back: next take {min(gaps)}..{max(gaps)} cycles after the handoff")
    cycle_log(dut, words, "back to back")


@cocotb.test()
async def test_cycle_counts(dut):
    """Take to offer of the load at n = 255 and of the deltas, within the Timing
    budget at RS(255,223) with eta 4; other codes are logged."""
    await start(dut)
    rng = seeded("cycles")
    wide = code(*STANDARD_CODES[0])
    words = [random_word(rng, wide, eta=4, name="timing") for _ in range(scaled(6, 3))]
    others = [random_word(rng, code(*entry), eta=4) for entry in STANDARD_CODES[1:]]
    others.append(random_word(rng, code(0x11D, 200, 255, 253), eta=1))
    bench = Bench(dut, rng)
    await bench.run(words + others, serial=True)
    cycle_log(dut, words + others, "cycles")
    load = [word.mid_offer - word.take for word in words]
    delta = [word.out_offer - word.mid_take for word in words]
    dut._log.info(f"RS(255,223) eta 4: load {min(load)}..{max(load)} cycles (budget "
                  f"{255 + LOAD_EXTRA_MAX}), deltas {min(delta)}..{max(delta)} (budget {DELTA_CYCLES_MAX})")
    assert max(load) <= 255 + LOAD_EXTRA_MAX, f"load takes {max(load)} cycles at n = 255"
    assert max(delta) <= DELTA_CYCLES_MAX, f"deltas take {max(delta)} cycles at n - k = 32"
