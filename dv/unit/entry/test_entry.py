"""Word entry against a cycle reference: resources, word context, fan-out,
credits, and the erased mark, erasure count and erasure events."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

CLOCK_NS = 10
BITS_PER_SYM = 8
HARD_SLOTS = 8
# HARD_RING_N and HARD_RING of cbt_pkg: words of n <= HARD_RING_N take n ring
# entries of the hard word buffer in place of a hard slot
HARD_RING_N = 8
HARD_RING = 128
SEQ_MASK = (1 << 32) - 1
ROB_ENTRIES = 64
RET_SLOTS = 22
MAX_LENGTH = 255

# Record flag bits that word entry sets, numbered as in the completion record
FLAG_LENGTH_ERROR = 1 << 4
FLAG_COMBINED = 1 << 6

# ERASE_EN and ERASE_MAX in word_hdr_t: above the 24 low header bits and the
# snapshot's roots, t, nk, alpha_top, alpha_1mfcr, alpha_fcr, red and index
ERASE_MAX_LSB = 24 + 256 + 5 + 6 + 8 + 8 + 8 + 56 + 4
ERASE_MAX_MASK = 0x3F
ERASE_EN_BIT = ERASE_MAX_LSB + 6
# n of the snapshot, above ERASE_EN, beta, ext_en, overload, stop_rule,
# max_list, budget, depth and k
N_LSB = ERASE_EN_BIT + 1 + 7 + 1 + 1 + 1 + 3 + 11 + 4 + 8
N_MASK = 0xFF


@dataclass
class Word:
    llrs: list
    poison: list
    hdr: int


@dataclass
class Context:
    hdr: int
    seq: int
    rob_idx: int
    ret_slot: int
    hard_slot: int = None
    busy_at_take: frozenset = frozenset()
    erase_en: int = 0
    erase_max: int = 0
    ring_base: int = None
    n: int = 0

    def fields(self):
        return (self.hdr, self.seq, self.rob_idx, self.ret_slot, self.hard_slot)


def pack_llr(values):
    return sum((value & 0xFF) << (8 * bit) for bit, value in enumerate(values))


def hard_symbol(values):
    return sum(int(value < 0) << bit for bit, value in enumerate(values))


def reliability(values):
    return min(abs(value) for value in values)


def erase_fields(hdr):
    return (hdr >> ERASE_EN_BIT) & 1, (hdr >> ERASE_MAX_LSB) & ERASE_MAX_MASK


def with_erase(hdr, erase_en, erase_max):
    hdr &= ~((1 << ERASE_EN_BIT) | (ERASE_MAX_MASK << ERASE_MAX_LSB))
    return hdr | (erase_en << ERASE_EN_BIT) | (erase_max << ERASE_MAX_LSB)


def n_field(hdr):
    return (hdr >> N_LSB) & N_MASK


def with_n(hdr, n):
    return (hdr & ~(N_MASK << N_LSB)) | (n << N_LSB)


def is_erased(erase_en, values):
    return int(bool(erase_en) and all(value == 0 for value in values))


def random_word(rng, hdr_width, length, pick_llr=None, poison_rate=0.1, zero_rate=None):
    """zero_rate is the share of symbols with eight zero LLRs, drawn when None."""
    pick = pick_llr or (lambda: rng.randint(-128, 127))
    if zero_rate is None:
        zero_rate = rng.choice([0.0, 0.05, 0.5])
    llrs = [[0] * BITS_PER_SYM if rng.random() < zero_rate
            else [pick() for _ in range(BITS_PER_SYM)] for _ in range(length)]
    poison = [int(rng.random() < poison_rate) for _ in range(length)]
    return Word(llrs, poison, with_n(rng.getrandbits(hdr_width), length))


def random_lengths(rng, count):
    lengths = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.2:
            lengths.append(1)
        elif roll < 0.3:
            lengths.append(MAX_LENGTH)
        else:
            lengths.append(rng.randint(2, 40))
    return lengths


class Bench:
    """Drives every input of the unit once a cycle and checks its outputs against
    a reference of the resources, the word contexts and the three write streams."""

    def __init__(self, dut, rng, words, in_rate=1.0, rob_rate=1.0, ret_rate=1.0, syn_rate=1.0,
                 credit_delay=(1, 3)):
        self.dut = dut
        self.rng = rng
        self.words = deque(words)
        self.in_rate = in_rate
        self.rob_rate = rob_rate
        self.ret_rate = ret_rate
        self.syn_rate = syn_rate
        self.credit_delay = credit_delay
        self.credit_hold = False
        self.hdr_width = len(dut.in_hdr)
        self.cycle = 0

        # resources as the other units present them. The unit may pick any free
        # credit, so a word's slot is learned from its first hard buffer write.
        self.held = {}
        self.pending = []
        self.seq = rng.getrandbits(32)
        self.rob_idx = rng.randrange(ROB_ENTRIES)
        self.ret_slot = rng.randrange(RET_SLOTS)
        self.returns = []
        self.return_now = deque()
        self.credit_returned = None
        self.ring_free = HARD_RING
        self.ring_next = 0
        self.ring_held = deque()
        self.ring_returned = None

        # input side
        self.word = None
        self.index = 0
        self.context = None
        self.holding = False

        # expected streams, checked in order
        self.ret_expected = deque()
        self.hbuf_expected = deque()
        self.syn_expected = deque()
        self.entered = []
        self.symbols_in = 0
        self.symbols_out = 0
        self.stall_cycles = 0

        # erasures: the count of the word being taken, the events due per
        # cycle, and the totals seen
        self.erased_count = 0
        self.events_due = {}
        self.event_totals = {"erased_symbol": 0, "word_erased": 0, "word_erase_limit": 0}
        self.word_counts = []

    @property
    def idle(self):
        return (self.word is None and not self.words and not self.ret_expected
                and not self.hbuf_expected and not self.syn_expected and not self.events_due)

    @property
    def credit_free(self):
        return len(self.held) + len(self.pending) < HARD_SLOTS

    def resource_free(self, hdr):
        """A hard slot, or for a word of n <= HARD_RING_N room in the ring for
        the longest such word."""
        if n_field(hdr) <= HARD_RING_N:
            return self.ring_free >= HARD_RING_N
        return self.credit_free

    def due_ring_return(self):
        """Ring entries come back in entry order, as the correction stream gives them."""
        if self.credit_hold or not self.ring_held:
            return None
        due, context = self.ring_held[0]
        if due is None or due > self.cycle:
            return None
        self.ring_held.popleft()
        return context

    def due_return(self):
        if self.return_now:
            return self.return_now.popleft()
        if self.credit_hold:
            return None
        for entry in sorted(self.returns, key=lambda entry: entry[0]):
            due, context = entry
            if due <= self.cycle and context.hard_slot is not None:
                self.returns.remove(entry)
                return context.hard_slot
        return None

    def drive(self):
        dut, rng = self.dut, self.rng

        # next symbol, held until taken
        if self.word is None and self.words:
            self.word = self.words.popleft()
            self.index = 0
        if self.word is not None and (self.holding or rng.random() < self.in_rate):
            self.holding = True
            word, index = self.word, self.index
            dut.in_valid.value = 1
            dut.in_llr.value = pack_llr(word.llrs[index])
            dut.in_first.value = int(index == 0)
            dut.in_last.value = int(index == len(word.llrs) - 1)
            dut.in_poison.value = word.poison[index]
            # Later symbols carry a junk header, the one of the first symbol must stay
            dut.in_hdr.value = word.hdr if index == 0 else rng.getrandbits(self.hdr_width)
        else:
            dut.in_valid.value = 0
            dut.in_first.value = rng.getrandbits(1)
            dut.in_last.value = rng.getrandbits(1)
            dut.in_llr.value = rng.getrandbits(64)
            dut.in_hdr.value = rng.getrandbits(self.hdr_width)

        # reorder buffer and retention slot, junk while not offered
        rob_ready = rng.random() < self.rob_rate
        dut.rob_ready.value = int(rob_ready)
        dut.rob_seq.value = self.seq
        dut.rob_idx.value = self.rob_idx if rob_ready else rng.randrange(ROB_ENTRIES)
        ret_valid = rng.random() < self.ret_rate
        dut.ret_slot_valid.value = int(ret_valid)
        dut.ret_slot.value = self.ret_slot if ret_valid else rng.randrange(RET_SLOTS)

        # one credit back a cycle
        slot = self.due_return()
        dut.credit_valid.value = int(slot is not None)
        dut.credit_slot.value = slot if slot is not None else rng.randrange(HARD_SLOTS)
        self.credit_returned = slot
        ring = self.due_ring_return()
        dut.ring_valid.value = int(ring is not None)
        dut.ring_count.value = ring.n if ring is not None else rng.randrange(HARD_RING_N + 1)
        self.ring_returned = ring

        dut.syn_ready.value = int(rng.random() < self.syn_rate)

    def sample(self):
        dut = self.dut
        valid = int(dut.in_valid.value)
        ready = int(dut.in_ready.value)
        first = int(dut.in_first.value)
        rob_ready = int(dut.rob_ready.value)
        ret_valid = int(dut.ret_slot_valid.value)
        accept = valid and ready
        accept_first = accept and first

        # resources
        if accept_first:
            assert rob_ready, f"cycle {self.cycle}: first symbol taken without a reorder buffer entry"
            assert ret_valid, f"cycle {self.cycle}: first symbol taken without a retention slot"
            assert self.resource_free(self.word.hdr), \
                f"cycle {self.cycle}: first symbol taken without a hard-path credit"
        if valid and self.syn_rate == 1.0 and (not first or (rob_ready and ret_valid
                                                             and self.resource_free(self.word.hdr))):
            assert ready, f"cycle {self.cycle}: bubble with every resource ready"
        for name in ("rob_alloc", "ret_alloc", "word_entered"):
            assert int(getattr(dut, name).value) == accept_first, \
                f"cycle {self.cycle}: {name} is {int(getattr(dut, name).value)}, first symbol taken {accept_first}"
        if valid and not ready:
            self.stall_cycles += 1

        # allocation
        if accept_first:
            copies = int(dut.in_hdr_copies.value)
            length_error = int(dut.in_hdr_length_error.value)
            for port, field in (("rob_tag", "in_hdr_tag"), ("rob_cw_index", "in_hdr_cw_index"),
                                ("rob_profile", "in_hdr_profile"), ("rob_k", "in_hdr_k")):
                got, want = int(getattr(dut, port).value), int(getattr(dut, field).value)
                assert got == want, f"cycle {self.cycle}: {port} {got:#x}, header holds {want:#x}"
            flags = int(dut.rob_flags.value) & (FLAG_LENGTH_ERROR | FLAG_COMBINED)
            want = (FLAG_LENGTH_ERROR if length_error else 0) | (FLAG_COMBINED if copies else 0)
            assert flags == want, f"cycle {self.cycle}: record flags {flags:#x}, want {want:#x}"
            record_copies = int(dut.rob_copies.value)
            assert record_copies == copies + 1, \
                f"cycle {self.cycle}: record copies {record_copies}, header copies field {copies}"
            erase_en, erase_max = erase_fields(self.word.hdr)
            got = (int(dut.in_hdr_erase_en.value), int(dut.in_hdr_erase_max.value))
            assert got == (erase_en, erase_max), \
                f"bench header layout: ERASE_EN and ERASE_MAX {got}, want {(erase_en, erase_max)}"
            assert int(dut.in_hdr_n.value) == n_field(self.word.hdr), "bench header layout: n"
            self.context = Context(self.word.hdr, self.seq, self.rob_idx, self.ret_slot,
                                   busy_at_take=frozenset(self.held), erase_en=erase_en,
                                   erase_max=erase_max, n=n_field(self.word.hdr))
            if self.context.n <= HARD_RING_N:
                self.context.hard_slot = 0
                self.context.ring_base = self.ring_next
                self.ring_next = (self.ring_next + self.context.n) % HARD_RING
                self.ring_free -= self.context.n
                self.ring_held.append([None, self.context])
            else:
                self.pending.append(self.context)
            self.entered.append(self.context)
            self.seq = (self.seq + 1) & SEQ_MASK
            self.rob_idx = self.rng.randrange(ROB_ENTRIES)
            self.ret_slot = self.rng.randrange(RET_SLOTS)
        if self.credit_returned is not None:
            assert self.credit_returned in self.held, f"returned credit {self.credit_returned} is not held"
            del self.held[self.credit_returned]
        if self.ring_returned is not None:
            self.ring_free += self.ring_returned.n

        # fan-out of the accepted symbol
        if accept:
            word, index, context = self.word, self.index, self.context
            values = word.llrs[index]
            last = index == len(word.llrs) - 1
            erased = is_erased(context.erase_en, values)
            self.erased_count = (0 if index == 0 else self.erased_count) + erased
            self.ret_expected.append((context.ret_slot, index, pack_llr(values)))
            self.hbuf_expected.append((context, index, hard_symbol(values), reliability(values), erased,
                                       last, self.erased_count))
            self.syn_expected.append((hard_symbol(values), erased, int(index == 0), int(last),
                                      word.poison[index], context))
            self.symbols_in += 1
            self.holding = False
            self.index += 1
            if last:
                self.word = None
                low, high = self.credit_delay
                due = self.cycle + self.rng.randint(low, high)
                if context.ring_base is None:
                    self.returns.append((due, context))
                else:
                    for entry in self.ring_held:
                        if entry[1] is context:
                            entry[0] = due

        # retention and hard buffer writes
        if int(dut.ret_wr_en.value):
            got = (int(dut.ret_wr_slot.value), int(dut.ret_wr_addr.value), int(dut.ret_wr_data.value))
            assert self.ret_expected, f"cycle {self.cycle}: retention write {got} without a symbol"
            want = self.ret_expected.popleft()
            assert got == want, f"cycle {self.cycle}: retention write (slot, address, LLRs) {got}, want {want}"
        if int(dut.hbuf_wr_en.value):
            got = (int(dut.hbuf_wr_slot.value), int(dut.hbuf_wr_addr.value), int(dut.hbuf_wr_hard.value),
                   int(dut.hbuf_wr_rel.value), int(dut.hbuf_wr_erased.value), int(dut.hbuf_wr_ring.value))
            assert self.hbuf_expected, f"cycle {self.cycle}: hard buffer write {got} without a symbol"
            context, index, hard, rel, erased, last, count = self.hbuf_expected.popleft()
            if context.hard_slot is None:
                self.resolve(context, got[0])
            if context.ring_base is None:
                want = (context.hard_slot, index, hard, rel, erased, 0)
            else:
                want = (0, (context.ring_base + index) % HARD_RING, hard, rel, erased, 1)
            assert got == want, \
                (f"cycle {self.cycle}: hard buffer write (slot, address, hard, reliability, erased, ring) "
                 f"{got}, want {want}")
            word_erased = int(last and count >= 1)
            limit = int(last and context.erase_en and count > context.erase_max)
            self.events_due[self.cycle + 1] = (erased, word_erased, limit)
            if last:
                self.word_counts.append((context.erase_en, context.erase_max, count))

        # erasure events, one cycle after the hard buffer write
        want = self.events_due.pop(self.cycle, (0, 0, 0))
        got = (int(dut.erased_symbol.value), int(dut.word_erased.value), int(dut.word_erase_limit.value))
        assert got == want, \
            f"cycle {self.cycle}: events (erased symbol, word erased, erase limit) {got}, want {want}"
        for name, pulse in zip(("erased_symbol", "word_erased", "word_erase_limit"), got):
            self.event_totals[name] += pulse

        # syndrome stream
        if int(dut.syn_valid.value) and int(dut.syn_ready.value):
            context = Context(int(dut.syn_hdr.value), int(dut.syn_seq.value), int(dut.syn_rob_idx.value),
                              int(dut.syn_ret_slot.value), int(dut.syn_hard_slot.value))
            got = (int(dut.syn_sym.value), int(dut.syn_erased.value), int(dut.syn_first.value),
                   int(dut.syn_last.value), int(dut.syn_poison.value), context)
            assert self.syn_expected, f"cycle {self.cycle}: syndrome symbol {got[:5]} without a symbol"
            want = self.syn_expected.popleft()
            assert got[:5] == want[:5], \
                (f"cycle {self.cycle}: syndrome symbol (hard, erased, first, last, poison) {got[:5]}, "
                 f"want {want[:5]}")
            assert got[5].fields() == want[5].fields(), \
                f"cycle {self.cycle}: syndrome context {got[5].fields()}, want {want[5].fields()}"
            self.symbols_out += 1

    def resolve(self, context, slot):
        assert slot not in context.busy_at_take and slot not in self.held, \
            f"cycle {self.cycle}: word {context.seq:#x} got hard slot {slot}, which was not free"
        context.hard_slot = slot
        self.pending.remove(context)
        self.held[slot] = context

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run(self, limit=None):
        total = sum(len(word.llrs) for word in self.words) + self.symbols_in
        limit = limit or 40 * total + 2000
        while not self.idle:
            assert self.cycle < limit, \
                (f"time-out: {self.symbols_in} of {total} symbols in, {self.symbols_out} out "
                 f"after {self.cycle} cycles")
            await self.step()


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("in_valid", "in_llr", "in_first", "in_last", "in_poison", "in_hdr", "rob_ready",
                 "rob_seq", "rob_idx", "ret_slot_valid", "ret_slot", "credit_valid", "credit_slot",
                 "ring_valid", "ring_count", "syn_ready"):
        getattr(dut, name).value = 0
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def make_words(dut, rng, count, **options):
    width = len(dut.in_hdr)
    return [random_word(rng, width, length, **options) for length in random_lengths(rng, count)]


@cocotb.test()
async def test_back_to_back(dut):
    """Every resource ready: one symbol a cycle with no gap between words."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = make_words(dut, rng, 60)
    bench = Bench(dut, rng, words)
    await bench.run()
    assert len(bench.entered) == 60
    assert bench.stall_cycles == 0, f"{bench.stall_cycles} stalled cycles with every resource ready"


@cocotb.test()
async def test_resource_gating(dut):
    """Reorder buffer entries, retention slots and credits come and go at random."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = make_words(dut, rng, 120)
    bench = Bench(dut, rng, words, in_rate=0.8, rob_rate=0.4, ret_rate=0.5, credit_delay=(0, 60))
    await bench.run()
    assert len(bench.entered) == 120
    assert bench.stall_cycles > 0


@cocotb.test()
async def test_syndrome_backpressure(dut):
    """The syndrome unit takes symbols at random, so entry must hold the input back."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = make_words(dut, rng, 80)
    bench = Bench(dut, rng, words, in_rate=0.9, syn_rate=0.3, credit_delay=(0, 10))
    await bench.run()
    assert len(bench.entered) == 80
    assert bench.stall_cycles > 0


@cocotb.test()
async def test_llr_extremes(dut):
    """Hard decisions and reliabilities at the ends of the LLR range."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    corners = [-128, -127, -2, -1, 0, 1, 2, 126, 127]
    width = len(dut.in_hdr)
    words = [random_word(rng, width, rng.randint(1, 30), pick_llr=lambda: rng.choice(corners))
             for _ in range(20)]
    words.append(Word([[-128] * 8, [0] * 8, [127] * 8, [-128, 127, -127, 126, -2, 1, -1, 2]],
                      [0, 0, 0, 0], rng.getrandbits(width)))
    bench = Bench(dut, rng, words, in_rate=0.7, syn_rate=0.8)
    await bench.run()
    assert reliability([-128] * 8) == 128 and hard_symbol([-128] * 8) == 0xFF


@cocotb.test()
async def test_credit_return(dut):
    """With no credit back, HARD_SLOTS words enter and the next waits for the lowest returned slot."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    width = len(dut.in_hdr)
    words = [random_word(rng, width, rng.randint(HARD_RING_N + 1, HARD_RING_N + 6)) for _ in range(HARD_SLOTS + 4)]
    bench = Bench(dut, rng, words)
    bench.credit_hold = True
    for _ in range(200):
        await bench.step()
    assert len(bench.entered) == HARD_SLOTS
    assert sorted(context.hard_slot for context in bench.entered) == list(range(HARD_SLOTS))
    assert int(dut.in_valid.value) and int(dut.in_first.value) and not int(dut.in_ready.value), \
        "the word after the last free credit is not held at its first symbol"

    # The one slot given back is the only one the next word can take
    back = bench.entered[2].hard_slot
    bench.return_now.append(back)
    for _ in range(50):
        await bench.step()
    assert [context.hard_slot for context in bench.entered[HARD_SLOTS:]] == [back]
    pair = [bench.entered[0].hard_slot, bench.entered[3].hard_slot]
    bench.return_now.extend(pair)
    for _ in range(50):
        await bench.step()
    assert sorted(context.hard_slot for context in bench.entered[HARD_SLOTS + 1:]) == sorted(pair)
    bench.credit_hold = False
    bench.returns = [(0, context) for context in bench.held.values()]
    await bench.run()
    assert len(bench.entered) == len(words)


@cocotb.test()
async def test_ring_credit(dut):
    """Words of n <= 8 take n ring entries each. With none given back, words
    enter until fewer than eight entries are free, the next waits at its first
    symbol, and it enters once the oldest word gives its entries back."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    width = len(dut.in_hdr)
    words = [random_word(rng, width, rng.randint(3, HARD_RING_N)) for _ in range(60)]
    bench = Bench(dut, rng, words)
    bench.credit_hold = True
    for _ in range(400):
        await bench.step()
    taken = sum(context.n for context in bench.entered)
    assert taken <= HARD_RING < taken + HARD_RING_N, f"{taken} entries taken before the first wait"
    assert int(dut.in_valid.value) and int(dut.in_first.value) and not int(dut.in_ready.value), \
        "the word after the last free ring entries is not held at its first symbol"
    assert [context.hard_slot for context in bench.entered] == [0] * len(bench.entered)
    bench.credit_hold = False
    await bench.run()
    assert len(bench.entered) == len(words)
    assert bench.ring_free == HARD_RING


@cocotb.test()
async def test_mixed_ring_and_slots(dut):
    """Short and long words interleaved with credits coming back late: each
    kind waits only for its own resource."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    width = len(dut.in_hdr)
    words = [random_word(rng, width, rng.choice([3, 4, 7, 8, 9, 16, 40])) for _ in range(150)]
    bench = Bench(dut, rng, words, in_rate=0.9, credit_delay=(150, 400))
    await bench.run()
    assert len(bench.entered) == len(words)
    assert bench.stall_cycles > 0


@cocotb.test()
async def test_erasure_marks(dut):
    """Zero-LLR symbols are erased only on ERASE_EN words, f and the limit
    events follow ERASE_MAX, and the marks reach the hard buffer and syndromes."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    width = len(dut.in_hdr)
    words = []
    for _ in range(60):
        word = random_word(rng, width, rng.choice([1, 2, rng.randint(3, 40), MAX_LENGTH]))
        word.hdr = with_erase(word.hdr, int(rng.random() < 0.7), rng.randrange(ERASE_MAX_MASK + 1))
        words.append(word)

    # Words around the limit: f equal to ERASE_MAX, one above, all erased, and
    # a zero symbol on a word without ERASE_EN
    for erase_max, zeros, length in ((5, 5, 20), (5, 6, 20), (0, 1, 3), (0, 0, 3), (63, 64, 70),
                                     (30, MAX_LENGTH, MAX_LENGTH)):
        word = random_word(rng, width, length, pick_llr=lambda: rng.choice([-3, -1, 1, 2]),
                           zero_rate=0.0)
        for index in rng.sample(range(length), zeros):
            word.llrs[index] = [0] * BITS_PER_SYM
        word.hdr = with_erase(word.hdr, 1, erase_max)
        words.append(word)
    off = random_word(rng, width, 10, zero_rate=1.0)
    off.hdr = with_erase(off.hdr, 0, 0)
    words.append(off)

    # A symbol with a single nonzero LLR is not erased
    near = random_word(rng, width, 8, zero_rate=1.0)
    for index in range(8):
        near.llrs[index][index] = rng.choice([-1, 1])
    near.hdr = with_erase(near.hdr, 1, 0)
    words.append(near)

    bench = Bench(dut, rng, words, in_rate=0.8, syn_rate=0.7, credit_delay=(0, 8))
    await bench.run()
    counts = bench.word_counts
    assert len(counts) == len(words)
    totals = bench.event_totals
    assert totals["erased_symbol"] == sum(count for _, _, count in counts)
    assert totals["word_erased"] == sum(1 for _, _, count in counts if count)
    assert totals["word_erase_limit"] == sum(1 for en, most, count in counts if en and count > most)
    assert counts[-2] == (0, 0, 0) and counts[-1] == (1, 0, 0), f"{counts[-2:]}"
    assert [count for _, _, count in counts[-8:-2]] == [5, 6, 1, 0, 64, MAX_LENGTH]
    assert totals["word_erase_limit"] >= 3 and totals["word_erased"] > totals["word_erase_limit"]
    dut._log.info(f"erasure events {totals} over {len(words)} words")


@cocotb.test()
async def test_erasures_back_to_back(dut):
    """Short erased words at full rate: no bubble while the resources are there
    (checked every cycle), and one word event per word."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    width = len(dut.in_hdr)
    words = []
    for _ in range(40):
        word = random_word(rng, width, rng.choice([1, 1, 2]), zero_rate=0.6)
        word.hdr = with_erase(word.hdr, 1, rng.choice([0, 1]))
        words.append(word)
    bench = Bench(dut, rng, words, credit_delay=(0, 1))
    await bench.run()
    assert bench.event_totals["word_erased"] == sum(1 for _, _, count in bench.word_counts if count)


@cocotb.test()
async def test_short_words_back_to_back(dut):
    """Words of 3, 4, 16 and 33 symbols back to back with every resource
    ready: word entry itself must take one symbol a cycle with no gap between
    words, so each word costs exactly n cycles."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = [random_word(rng, len(dut.in_hdr), n) for n in (3, 4, 16, 33) for _ in range(20)]
    bench = Bench(dut, rng, words)
    await bench.run()
    assert len(bench.entered) == len(words)
    dut._log.info(f"{len(words)} words of 3, 4, 16 and 33 symbols, {bench.stall_cycles} stalled cycles")
    assert bench.stall_cycles == 0, f"{bench.stall_cycles} stalled cycles with every resource ready"
