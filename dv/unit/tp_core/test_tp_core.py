"""Test-pattern load, deltas, patterns and collector against the model: TP_FOUND, the
candidate set with its metrics, lowest patterns and difference lists, the parity flag
and the cycles from take to selection."""

import re
from collections import deque
from dataclasses import dataclass, field
from functools import cached_property

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from model import encoder, profiles
from sizes import scaled
from unit.tp_common import (beat_decoded, code, label, pack, red_constants, seeded,
                            tp_decode_guarded, unpack)

CLOCK_NS = 10
BITS = 8
ETA_MAX = 4
NK_MAX = 32
ERASE_POINTS = 32
RET_SLOTS = 16
RET_SLOT_DEPTH = 256
KEEP = 5
METRIC_W = 18
PATTERN_W = 4
LENGTH_W = 6
DIFF_MAX = NK_MAX + ETA_MAX
SCREEN_THR = 24

# Requirements at RS(255,223) with eta 4 (interface, Parity, flush and timing)
SELECTION_CYCLES_MAX = 1200
TAKE_INTERVAL_MAX = 680

FIELD_POLYS = [poly for poly in range(0x100, 0x200) if profiles.is_primitive(poly)]


# Codes

RS255 = (0x11D, 0, 255, 223)
RS40 = (0x11D, 0, 40, 32)
RS24 = (0x11D, 0, 24, 12)
# another field and FCR
RS60 = (0x12B, 112, 60, 44)
RS97 = (0x187, 120, 97, 75)


# Stimulus

def sums_of(symbols, magnitudes):
    """LLR sums that decide ``symbols``, bit b with magnitude magnitudes[j][b]."""
    return [[-int(m) if symbol >> bit & 1 else int(m) for bit, m in enumerate(row)]
            for symbol, row in zip(symbols, magnitudes)]


def message_codeword(rng, profile):
    return encoder.encode(profile, [rng.randrange(256) for _ in range(profile.k)])


def planted_word(rng, profile, eta, repair=0, whole=0, erasures=0, decoys=None, strong=(16, 100), name=""):
    """A codeword with wrong symbols, as sums.

    ``repair`` wrong symbols differ in one bit, their least reliable one, and
    are among the least reliable positions, so a pattern that flips them
    repairs them. ``whole`` wrong symbols are replaced by random values with
    strong bits. ``decoys`` correct positions (eta - repair unless given)
    carry one weak bit, less weak than the repaired ones, so they fill the
    other test positions. ``erasures`` positions get all-zero sums.
    """
    n = profile.n
    sent = message_codeword(rng, profile)
    symbols = list(sent)
    magnitudes = [[rng.randint(*strong) for _ in range(BITS)] for _ in range(n)]
    decoys = max(0, eta - repair) if decoys is None else decoys
    decoys = min(decoys, n - erasures - repair - whole)
    order = rng.sample(range(n), erasures + repair + whole + decoys)
    erased = order[:erasures]
    repaired = order[erasures:erasures + repair]
    wrong = order[erasures + repair:erasures + repair + whole]
    weak = order[erasures + repair + whole:]
    for j in repaired:
        bit = rng.randrange(BITS)
        symbols[j] ^= 1 << bit
        magnitudes[j][bit] = rng.randint(1, 6)
    for j in wrong:
        symbols[j] ^= rng.randint(1, 255)
    for j in weak:
        magnitudes[j][rng.randrange(BITS)] = rng.randint(7, strong[0] - 4)
    sums = sums_of(symbols, magnitudes)
    for j in erased:
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, name=name, sent=sent)


def between_word(rng, profile, eta, erasures=0, name="between"):
    """A word that pattern 0 decodes to one codeword and the flip of test position 0 to another.

    c2 = c1 + w with w of weight n - k + 1 and w(j0) a single bit. The word takes
    c2 at (n - k - f) / 2 positions of w's support and c1 elsewhere, the f
    erasures inside the rest of the support, and j0 is the least reliable
    position with w(j0)'s bit its least reliable one.
    """
    n, k, nk = profile.n, profile.k, profile.nk
    erasures -= erasures % 2
    while True:
        message = [0] * k
        message[rng.randrange(k)] = rng.randint(1, 255)
        w = encoder.encode(profile, message)
        support = [j for j in range(n) if w[j]]
        single = [j for j in support if bin(w[j]).count("1") == 1]
        if single:
            break
    j0 = rng.choice(single)
    rest = [j for j in support if j != j0]
    rng.shuffle(rest)
    taken = set(rest[:(nk - erasures) // 2])
    erased = rest[(nk - erasures) // 2:(nk - erasures) // 2 + erasures]
    c1 = message_codeword(rng, profile)
    c2 = [a ^ b for a, b in zip(c1, w)]
    symbols = [c2[j] if j in taken else c1[j] for j in range(n)]
    magnitudes = [[rng.randint(20, 63) for _ in range(BITS)] for _ in range(n)]
    magnitudes[j0] = [rng.randint(8, 63) for _ in range(BITS)]
    magnitudes[j0][w[j0].bit_length() - 1] = rng.randint(1, 2)
    others = [j for j in range(n) if j != j0 and j not in erased]
    for j in rng.sample(others, min(eta - 1, len(others))):
        magnitudes[j][rng.randrange(BITS)] = rng.randint(3, 7)
    sums = sums_of(symbols, magnitudes)
    for j in erased:
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, name=name)


def late_roots_word(rng, profile, eta, errors, erasures=0, name="late roots"):
    """Errors and erasures filling the last errors + erasures positions, the test positions
    among the wrong ones with a weak bit whose flip leaves the symbol wrong, so every pattern
    decodes with a root at each of those positions, all of them at the end of the scan."""
    n = profile.n
    sent = message_codeword(rng, profile)
    symbols = list(sent)
    magnitudes = [[rng.randint(16, 100) for _ in range(BITS)] for _ in range(n)]
    late = list(range(n - errors - erasures, n))
    rng.shuffle(late)
    erased, wrong = late[:erasures], late[erasures:]
    for j in wrong:
        symbols[j] ^= rng.randint(1, 255)
    for j in wrong[:eta]:
        bit = rng.randrange(BITS)
        while symbols[j] ^ (1 << bit) == sent[j]:
            symbols[j] = sent[j] ^ rng.randint(1, 255)
        magnitudes[j][bit] = rng.randint(1, 6)
    sums = sums_of(symbols, magnitudes)
    for j in erased:
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, name=name, sent=sent)


def random_small_word(rng, profile, eta, magnitude, erasures=0, name="random"):
    """Random sums of small magnitude: near many codewords of a high-rate code, with ties in M."""
    sums = [[rng.choice([-1, 1]) * rng.randint(1, magnitude) for _ in range(BITS)] for _ in range(profile.n)]
    for j in rng.sample(range(profile.n), erasures):
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, name=name)


def equal_word(rng, profile, eta, magnitude, repair, whole, name="all equal"):
    """Every bit of every position with one magnitude: the test positions are 0 to eta - 1
    and each flips bit 0. The first ``repair`` positions are wrong in bit 0."""
    sent = message_codeword(rng, profile)
    symbols = list(sent)
    for j in range(repair):
        symbols[j] ^= 1
    for j in rng.sample(range(eta, profile.n), whole):
        symbols[j] ^= rng.randint(1, 255)
    sums = sums_of(symbols, [[magnitude] * BITS for _ in range(profile.n)])
    return Word(profile, eta, sums, name=name, sent=sent)


# A word and what the model expects of it

@dataclass
class Word:
    profile: object
    eta: int
    sums: list
    name: str = ""
    sent: list = None
    # retention reads with a parity error, and collector reads of the copy with one
    ret_bad: set = field(default_factory=set)
    copy_bad: set = field(default_factory=set)
    # None when the collector's reads of copy_bad are not pinned by the specification
    copy_flag: bool = False
    slot: int = None
    fill: int = None
    req: int = None
    take: int = None
    load_handoff: int = None
    delta_handoff: int = None
    first_beat: int = None
    last_beat: int = None
    offer: int = None
    release_take: int = None
    offer_payload: tuple = None
    beats: list = field(default_factory=list)
    pattern_start: int = 0
    beat_gaps: int = 0
    beat_stalls: int = 0

    @cached_property
    def result(self):
        return tp_decode_guarded(self.profile, self.sums, self.eta, SCREEN_THR)

    def describe(self):
        return f"{self.name or 'word'} {label(self.profile)} eta {self.eta}"

    def point(self, index):
        return int(self.profile.gf.alpha_pow(self.profile.n - 1 - index))

    @cached_property
    def expected_word(self):
        """tp_word_t packed: eta, test[3..0] (index, flip, point, hard), f and 32 points."""
        result = self.result
        tests = 0
        for i, j in enumerate(result.tests):
            entry = (j << 24 | result.positions.flip[j] << 16 | self.point(j) << 8
                     | result.positions.hard[j])
            tests |= entry << (32 * i)
        points = pack([self.point(j) for j in result.erased[:ERASE_POINTS]])
        return (self.eta << (32 * ETA_MAX + 8 + 8 * ERASE_POINTS) | tests << (8 + 8 * ERASE_POINTS)
                | len(result.erased) << (8 * ERASE_POINTS) | points)

    @cached_property
    def expected_lists(self):
        """Difference list of each member of C: (index, c(j) XOR h(j)) where not 0, ascending."""
        hard = self.result.positions.hard
        return [[(j, c.word[j] ^ hard[j]) for j in range(self.profile.n) if c.word[j] != hard[j]]
                for c in self.result.candidates]

    @property
    def expected_parity(self):
        """Flag of the load, the deltas and the collector's copy reads; None when not pinned."""
        if self.ret_bad:
            return True
        if not self.copy_bad:
            return False
        return self.copy_flag

    def stored(self, address):
        return pack(self.sums[address])

    def pattern_roots(self, outcome):
        """Roots of a decoded pattern in stream order with their values: the erasures and the
        positions where the codeword differs from the pattern."""
        erased = set(self.result.erased)
        return [(j, outcome.codeword[j] ^ outcome.word[j]) for j in range(self.profile.n)
                if j in erased or outcome.codeword[j] != outcome.word[j]]


# Bench

class Bench:
    """Drives the chain a cycle at a time from the falling edge: the scheduler side,
    the retention store's contents and the release side. Checks every beat of the
    patterns, every offer of the collector and every list entry against the model."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.problems = []
        self.fill_width = len(dut.in_req_fill)
        self.slot = rng.randrange(RET_SLOTS)
        self.flight = deque()
        self.load_words = deque()
        self.delta_words = deque()
        self.beat_words = deque()
        self.release_words = deque()
        self.beat_held = None
        self.offer_held = False
        self.released = []
        self.reset_release()
        self.drive_junk_request()

    def reset_release(self):
        self.release_word = None
        self.reads = deque()
        self.read_issued = None
        self.read_due = None
        self.done_wait = None
        self.stall_left = 0

    # stimulus helpers

    def drive_junk_request(self):
        dut, rng = self.dut, self.rng
        dut.in_req_fill.value = rng.getrandbits(self.fill_width)
        for name, width in (("prof_poly", 8), ("prof_fcr", 8), ("prof_n", 8), ("prof_k", 8),
                            ("prof_erase_en", 1), ("prof_erase_max", 6), ("prof_red", 56),
                            ("prof_alpha_fcr", 8), ("prof_alpha_1mfcr", 8), ("prof_alpha_top", 8),
                            ("prof_nk", 6), ("prof_t", 5), ("prof_roots", 256),
                            ("word_ret_slot", 5), ("word_syndromes", 256), ("word_erasures", 8),
                            ("word_eta", 3)):
            getattr(dut, name).value = rng.getrandbits(width)

    def drive_request(self, word):
        dut, profile = self.dut, word.profile
        dut.in_req_fill.value = word.fill
        dut.prof_poly.value = profile.poly & 0xFF
        dut.prof_fcr.value = profile.fcr
        dut.prof_n.value = profile.n
        dut.prof_k.value = profile.k
        dut.prof_erase_en.value = profile.erase_en
        dut.prof_erase_max.value = profile.erase_max
        dut.prof_red.value = pack(red_constants(profile.poly))
        dut.prof_alpha_fcr.value = profile.alpha_fcr
        dut.prof_alpha_1mfcr.value = int(profile.gf.alpha_pow(1 - profile.fcr))
        dut.prof_alpha_top.value = profile.alpha_top
        dut.prof_nk.value = profile.nk
        dut.prof_t.value = profile.t
        dut.prof_roots.value = pack(profile.roots)
        dut.word_ret_slot.value = word.slot
        dut.word_syndromes.value = pack(word.result.syndromes)
        dut.word_erasures.value = len(word.result.erased)
        dut.word_eta.value = word.eta

    def store(self, word):
        """The word's sums and parity marks into a slot that no word in flight uses."""
        busy = {other.slot for other in self.flight}
        while True:
            self.slot = (self.slot + self.rng.randint(1, RET_SLOTS - 1)) % RET_SLOTS
            if self.slot not in busy:
                break
        word.slot = self.slot
        word.fill = self.rng.getrandbits(self.fill_width)
        base = word.slot * RET_SLOT_DEPTH
        for address in range(RET_SLOT_DEPTH):
            if address < word.profile.n:
                self.dut.ret_mem[base + address].value = word.stored(address)
            self.dut.ret_bad[base + address].value = int(address in word.ret_bad)
            self.dut.copy_bad[base + address].value = int(address in word.copy_bad)

    def problem(self, text):
        self.problems.append(f"cycle {self.cycle}: {text}")

    # monitors

    def check_handoffs(self):
        """Cycles at which each word leaves the load and the deltas, for the timing log."""
        dut = self.dut
        if int(dut.delta_handoff.value):
            if self.delta_words:
                self.delta_words.popleft().delta_handoff = self.cycle
            else:
                self.problem("deltas hand off a word they do not hold")
        if int(dut.load_handoff.value):
            if self.load_words:
                word = self.load_words.popleft()
                word.load_handoff = self.cycle
                self.delta_words.append(word)
            else:
                self.problem("load hands off a word it does not hold")

    def read_beat(self):
        return {name: int(getattr(self.dut, f"beat_{name}").value) for name in
                ("word_last", "first", "last", "pattern", "decoded", "root_valid", "index", "value")}

    def check_beat(self):
        dut = self.dut
        valid, ready = int(dut.beat_valid.value), int(dut.beat_ready.value)
        word = self.beat_words[0] if self.beat_words else None
        if word is not None and word.beats:
            # between the first and the last beat: cycles without a beat and with one held
            if not valid:
                word.beat_gaps += 1
            elif not ready:
                word.beat_stalls += 1
        held, self.beat_held = self.beat_held, None
        if held is not None and (not valid or self.read_beat() != held):
            self.problem("root beat changed or withdrawn before the collector took it")
        if valid and not ready:
            self.beat_held = self.read_beat()
        if not (valid and ready):
            return
        if not self.beat_words:
            self.problem("root beat taken with no word in the patterns")
            return
        word = self.beat_words[0]
        beat = self.read_beat()
        if not word.beats:
            word.first_beat = self.cycle
            req, packed, parity = (int(dut.beat_req.value), int(dut.beat_word.value),
                                   int(dut.beat_parity_error.value))
            if req != word.req:
                self.problem(f"{word.describe()}: patterns request {req:#x}, sent {word.req:#x}")
            if packed != word.expected_word:
                self.problem(f"{word.describe()}: patterns word {packed:#x}, model {word.expected_word:#x}")
            if parity != int(bool(word.ret_bad)):
                self.problem(f"{word.describe()}: patterns parity flag {parity} with "
                             f"{len(word.ret_bad)} bad retention reads")
            word.beat_side = (req, packed, parity)
        elif beat["first"] and beat["pattern"] == 0:
            self.problem(f"{word.describe()}: a second pattern 0 before word_last")
        else:
            side = (int(dut.beat_req.value), int(dut.beat_word.value), int(dut.beat_parity_error.value))
            if side != word.beat_side:
                self.problem(f"{word.describe()}: patterns request, word or flag changed within the word")
        word.beats.append(beat)
        if beat["last"]:
            self.check_pattern(word)
        if beat["word_last"]:
            word.last_beat = self.cycle
            self.check_patterns_done(word)
            self.beat_words.popleft()

    def check_pattern(self, word):
        """The beats of the pattern just ended against the model's decode of it."""
        beats = word.beats[word.pattern_start:]
        word.pattern_start = len(word.beats)
        number = sum(1 for beat in word.beats if beat["last"]) - 1
        where = f"{word.describe()} pattern {number}"
        if not beats[0]["first"]:
            self.problem(f"{where}: first beat without first")
        if any(beat["first"] for beat in beats[1:]):
            self.problem(f"{where}: first set inside the pattern")
        if any(beat["last"] for beat in beats[:-1]):
            self.problem(f"{where}: last set before the pattern's end")
        if any(beat["pattern"] != number for beat in beats):
            self.problem(f"{where}: beats carry patterns {[beat['pattern'] for beat in beats]}")
        if number >= 1 << word.eta:
            self.problem(f"{where}: more than 2^eta patterns")
            return
        word_last = [beat["word_last"] for beat in beats]
        if word_last != [0] * (len(beats) - 1) + [int(number == (1 << word.eta) - 1)]:
            self.problem(f"{where}: word_last {word_last}")
        decoded = {beat["decoded"] for beat in beats}
        outcome = word.result.patterns[number]
        if decoded != {int(beat_decoded(outcome))}:
            self.problem(f"{where}: decoded {sorted(decoded)}, model {int(beat_decoded(outcome))}")
        roots = [(beat["index"], beat["value"]) for beat in beats if beat["root_valid"]]
        if any(not beat["root_valid"] for beat in beats) and len(beats) != 1:
            self.problem(f"{where}: a beat without a root among {len(beats)} beats")
        indices = [index for index, _ in roots]
        if indices != sorted(set(indices)):
            self.problem(f"{where}: roots not in ascending stream order {indices}")
        if beat_decoded(outcome):
            want = word.pattern_roots(outcome)
            if roots != want:
                self.problem(f"{where}: roots {roots}, model {want}")

    def check_patterns_done(self, word):
        count = sum(1 for beat in word.beats if beat["last"])
        if count != 1 << word.eta:
            self.problem(f"{word.describe()}: word_last after {count} patterns, expected {1 << word.eta}")

    def read_offer(self):
        dut = self.dut
        return (int(dut.rel_req.value), int(dut.rel_word.value), int(dut.sel_found.value),
                int(dut.sel_kept.value), int(dut.sel_metric.value), int(dut.sel_pattern.value),
                int(dut.sel_length.value), int(dut.sel_parity_error.value))

    def check_offer(self, ready):
        dut = self.dut
        if not int(dut.rel_valid.value):
            if self.offer_held:
                self.problem("collector offer withdrawn before it was taken")
            self.offer_held = False
            return
        if not self.release_words:
            self.problem("collector offers a word it does not hold")
            self.offer_held = False
            return
        word = self.release_words[0]
        payload = self.read_offer()
        if word.offer is None:
            word.offer = self.cycle
            word.offer_payload = payload
            if word.last_beat is None:
                self.problem(f"{word.describe()}: offered before its last beat was taken")
        elif payload != word.offer_payload:
            self.problem(f"{word.describe()}: collector offer changed while held")
            word.offer_payload = payload
        self.offer_held = not ready
        if not ready:
            return
        if self.release_word is not None:
            self.problem("release side took an offer while reading lists")
        word.release_take = self.cycle
        self.release_words.popleft()
        self.flight.remove(word)
        self.compare_select(word, payload)
        self.release_word = word
        self.reads = deque((cand, entry) for cand, entries in enumerate(word.expected_lists)
                           for entry in range(min(len(entries), DIFF_MAX)))
        word.list_got = [[None] * len(entries) for entries in word.expected_lists]

    def compare_select(self, word, payload):
        req, packed, found, kept, metric, pattern, length, parity = payload
        result = word.result
        where = word.describe()
        if req != word.req:
            self.problem(f"{where}: collector request {req:#x}, sent {word.req:#x}")
        if packed != word.expected_word:
            self.problem(f"{where}: collector word {packed:#x}, model {word.expected_word:#x}")
        if found != result.found:
            self.problem(f"{where}: TP_FOUND {found}, model {result.found}")
        want_kept = len(result.candidates)
        if kept != want_kept:
            self.problem(f"{where}: kept {kept}, model {want_kept}")
        metrics = unpack(metric, KEEP, METRIC_W)
        patterns = unpack(pattern, KEEP, PATTERN_W)
        lengths = unpack(length, KEEP, LENGTH_W)
        for rank, (c, entries) in enumerate(zip(result.candidates, word.expected_lists)):
            got = (metrics[rank], patterns[rank], lengths[rank])
            want = (c.metric, c.pattern, len(entries))
            if got != want:
                self.problem(f"{where}: C[{rank}] metric, pattern, length {got}, model {want}")
        expected = word.expected_parity
        if expected is not None and parity != int(expected):
            self.problem(f"{where}: parity flag {parity}, expected {int(expected)} "
                         f"({len(word.ret_bad)} bad retention reads, copy errors at {sorted(word.copy_bad)})")
        word.parity_seen = parity

    def check_read(self):
        """The entry read in the cycle before."""
        if self.read_due is None:
            return
        word, cand, entry = self.read_due
        self.read_due = None
        got = (int(self.dut.rd_index.value), int(self.dut.rd_diff.value))
        want = word.expected_lists[cand][entry]
        word.list_got[cand][entry] = got
        if got != want:
            self.problem(f"{word.describe()}: C[{cand}] entry {entry} (index, diff) {got}, model {want}")

    def drive_release(self, clear, release_rate, stall_burst, read_rate, done_delay):
        """Ready for an offer, list reads and the done pulse, one cycle's worth."""
        dut, rng = self.dut, self.rng
        self.read_due, self.read_issued = self.read_issued, None
        dut.rd_en.value = 0
        dut.done.value = 0
        ready = 0
        if clear:
            dut.rel_ready.value = 0
            return 0
        if self.release_word is None:
            if self.stall_left > 0:
                self.stall_left -= 1
            else:
                ready = int(rng.random() < release_rate)
                if not ready and stall_burst:
                    self.stall_left = rng.randint(0, stall_burst)
        elif self.reads:
            if rng.random() < read_rate:
                cand, entry = self.reads.popleft()
                dut.rd_en.value = 1
                dut.rd_cand.value = cand
                dut.rd_addr.value = entry
                self.read_issued = (self.release_word, cand, entry)
            else:
                dut.rd_cand.value = rng.randrange(KEEP)
                dut.rd_addr.value = rng.randrange(DIFF_MAX)
        else:
            # done may come in the cycle that the last entry is read out
            if self.done_wait is None:
                self.done_wait = rng.randint(0, done_delay) if done_delay else 0
            if self.done_wait == 0:
                dut.done.value = 1
                self.released.append(self.release_word)
                self.release_word = None
                self.done_wait = None
            else:
                self.done_wait -= 1
        dut.rel_ready.value = ready
        return ready

    def drop_all(self):
        """A clear drops every word past the input."""
        self.flight.clear()
        self.load_words.clear()
        self.delta_words.clear()
        self.beat_words.clear()
        self.release_words.clear()
        self.beat_held = None
        self.offer_held = False
        self.reset_release()

    # main loop

    async def run(self, words, release_rate=1.0, stall_burst=0, read_rate=1.0, done_delay=0,
                  serial=False, clear_at=None):
        """Send the words and check every one. serial waits for each word to be
        released before the next; clear_at(bench) returns True in a cycle that
        asserts clear."""
        dut, rng = self.dut, self.rng
        pending = deque(words)
        presented = None
        junk_due = False
        slack = 1 if release_rate >= 1 and read_rate >= 1 and not stall_burst else 3
        limit = self.cycle + 600 + sum(
            (word.profile.n + 60 + (1 << word.eta) * (max(word.profile.nk + 2, -(-word.profile.n // 8) + 4) + 40)
             + KEEP * DIFF_MAX) * slack for word in words)

        while pending or presented or self.flight or self.release_word:
            if self.cycle >= limit:
                self.problem(f"watchdog: {len(pending)} words unsent, {len(self.flight)} in flight "
                             f"({len(self.beat_words)} before their last beat, {len(self.release_words)} "
                             f"before release), release side {'busy' if self.release_word else 'idle'}")
                break
            if junk_due:
                self.drive_junk_request()
                junk_due = False
            clear = bool(clear_at and clear_at(self))
            dut.clear.value = int(clear)

            if presented is None and pending and not clear:
                if not serial or not (self.flight or self.release_word):
                    presented = pending.popleft()
                    self.store(presented)
                    self.drive_request(presented)
            dut.in_valid.value = int(presented is not None and not clear)
            ready = self.drive_release(clear, release_rate, stall_burst, read_rate, done_delay)
            dut.ret_junk.value = rng.getrandbits(64)

            await Timer(1, unit="ns")

            take = None
            if presented is not None and not clear:
                if presented.req is None:
                    presented.req = int(dut.in_req.value)
                if int(dut.in_ready.value):
                    take = presented
                    presented = None
                    take.take = self.cycle
                    self.flight.append(take)
                    self.load_words.append(take)
                    self.beat_words.append(take)
                    self.release_words.append(take)
            self.check_handoffs()
            self.check_beat()
            self.check_offer(ready)
            self.check_read()

            if clear:
                self.drop_all()
            junk_due = take is not None

            await FallingEdge(dut.clk)
            self.cycle += 1

        dut.clear.value = 0
        dut.in_valid.value = 0
        dut.rel_ready.value = 0
        self.report()

    def report(self):
        for line in self.problems[:12]:
            self.dut._log.error(line)
        kinds = {}
        for line in self.problems:
            kind = re.sub(r"0x[0-9a-f]+|\[[^]]*\]|\([^)]*\)|\d+", "#", line.split(": ", 1)[1])
            kinds.setdefault(kind, line)
        for kind, line in list(kinds.items())[:20]:
            self.dut._log.error(f"kind: {line}")
        assert not self.problems, f"{len(self.problems)} problems"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    for name in ("clear", "in_valid", "rel_ready", "rd_en", "rd_cand", "rd_addr", "done", "ret_junk"):
        getattr(dut, name).value = 0
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def summary(dut, words, title):
    """What the words exercised: TP_FOUND, C sizes, decoded patterns, and take to offer."""
    done = [word for word in words if word.release_take is not None]
    found = sorted({word.result.found for word in done})
    kept = sorted({len(word.result.candidates) for word in done})
    latency = [word.offer - word.take for word in done]
    dut._log.info(f"{title}: {len(done)} of {len(words)} words released, TP_FOUND {found}, kept {kept}, "
                  f"take to offer {min(latency, default=0)}..{max(latency, default=0)} cycles")


def need(condition, text):
    """A property the stimulus must have, so that a case really is the case it names."""
    assert condition, f"stimulus: {text}"


# Tests

@cocotb.test()
async def test_codes(dut):
    """Codewords of RS(255,223), RS(40,32), RS(24,12) and two codes in other fields and
    FCRs with t + 1 to t + 4 errors, the extra ones at the least reliable positions,
    eta 1 to 4: TP_FOUND, C, metrics, lowest patterns and lists."""
    await start(dut)
    rng = seeded("codes")
    words = []
    per_code = scaled(8, 3)
    for entry in (RS255, RS40, RS24, RS60, RS97):
        profile = code(*entry)
        for number in range(per_code if entry != RS255 else scaled(4, 2)):
            eta = 1 + (number + rng.randrange(4)) % ETA_MAX
            extra = rng.randint(1, eta)
            repair = rng.randint(extra, eta)
            words.append(planted_word(rng, profile, eta, repair=repair, whole=profile.t + extra - repair,
                                      name=f"t+{extra}"))
    for word in words:
        need(word.result.found >= 1, f"{word.describe()} decodes")
        need(not word.result.patterns[0].decoded, f"{word.describe()} fails as the hard word")
    need({word.eta for word in words} == {1, 2, 3, 4}, "every eta")
    need(any(len(c.patterns) > 1 and c.pattern > 0 for word in words for c in word.result.codewords),
         "a codeword that several patterns give, none of them pattern 0")
    bench = Bench(dut, rng)
    await bench.run(words[:3], serial=True)
    await bench.run(words[3:], release_rate=0.7, stall_burst=5)
    summary(dut, words, "codes")


@cocotb.test()
async def test_seventeen_errors(dut):
    """The specification's example: RS(255,223) with 17 symbol errors, one of them at
    the least reliable position in its least reliable bit; pattern 1 decodes to the
    sent codeword."""
    await start(dut)
    rng = seeded("seventeen")
    profile = code(*RS255)
    words = [planted_word(rng, profile, eta, repair=1, whole=16, name="17 errors")
             for eta in range(1, ETA_MAX + 1)]
    for word in words:
        need(word.result.tests[0] in [j for j in range(255) if word.sent[j] != word.result.positions.hard[j]],
             "the least reliable position is wrong")
        need(word.result.patterns[1].decoded and word.result.patterns[1].codeword == word.sent,
             "pattern 1 gives the sent codeword")
        need(not word.result.patterns[0].decoded, "pattern 0 fails")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.8)
    summary(dut, words, "17 errors")


@cocotb.test()
async def test_erasures(dut):
    """ERASE_EN profiles: erasures and errors beyond 2e + f <= n - k, repaired by the
    flips; erased positions stay in every pattern and in the lists. f goes up to
    n - k - 3, the most that reaches the fallback, and a codeword that the erasure
    guard drops counts as not found."""
    await start(dut)
    rng = seeded("erasures")
    wide = code(*RS255, erase_en=1, erase_max=30)
    small = code(*RS40, erase_en=1, erase_max=6)
    other = code(*RS60, erase_en=1, erase_max=14)
    words = []
    for profile, count in ((wide, scaled(4, 2)), (small, scaled(8, 3)), (other, scaled(8, 3))):
        for number in range(count):
            eta = 1 + (number + rng.randrange(4)) % ETA_MAX
            f = rng.randint(1, profile.nk - 3)
            room = (profile.nk - f) // 2
            extra = rng.randint(1, eta)
            repair = rng.randint(extra, eta)
            whole = max(0, room + extra - repair)
            words.append(planted_word(rng, profile, eta, repair=repair, whole=whole, erasures=f,
                                      name=f"f {f}"))
        # a word at f = n - k - 2 never escalates, so the most here is n - k - 3
        words.append(planted_word(rng, profile, 4, repair=1, whole=0, erasures=profile.nk - 3,
                                  name="n - k - 3 erasures"))
    for word in words:
        need(word.result.erased, f"{word.describe()} has erasures")
        dropped = any(getattr(outcome, "guarded", False) for outcome in word.result.patterns)
        need(word.result.found >= 1 or dropped, f"{word.describe()} decodes")
    need(sum(word.result.found >= 1 for word in words) * 2 >= len(words), "most words decode")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.7, stall_burst=4)
    summary(dut, words, "erasures")


@cocotb.test()
async def test_erasure_guard(dut):
    """RS(40,32) with ERASE_MAX 6 and f = 2, 4 and 5: the sent codeword differs from h in
    g = n - k - 2 - f positions that are not erased, and in g + 1, with one or two of them
    repaired by a flip. At g the collector finds it and offers it first. At g + 1 every
    pattern that decodes to it is dropped as if it had not decoded: it is not counted in
    TP_FOUND and is not in C."""
    await start(dut)
    rng = seeded("erasure guard")
    profile = code(*RS40, erase_en=1, erase_max=6)
    words = []
    within, beyond = [], []
    for f, repair in ((2, 2), (4, 1), (5, 1)):
        limit = profile.nk - 2 - f
        for distance in (limit, limit + 1):
            word = planted_word(rng, profile, repair + 1, repair=repair, whole=distance - repair,
                                erasures=f, name=f"guard f {f} distance {distance}")
            (within if distance == limit else beyond).append(word)
            words.append(word)
    for word in within:
        need(word.result.found >= 1 and word.result.candidates[0].word == word.sent,
             f"{word.describe()}: the sent codeword wins")
    for word in beyond:
        sent = [c for outcome in word.result.patterns if getattr(outcome, "guarded", False)
                for c in [outcome.codeword] if c == word.sent]
        need(sent, f"{word.describe()}: a pattern decodes to the sent codeword")
        need(all(c.word != word.sent for c in word.result.codewords),
             f"{word.describe()}: the sent codeword is dropped")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.8)
    summary(dut, words, "erasure guard")


@cocotb.test()
async def test_equal_reliabilities(dut):
    """Every bit equally reliable: test positions 0 to eta - 1 flipping bit 0, ties in M
    broken by the lower pattern."""
    await start(dut)
    rng = seeded("equal")
    words = []
    for entry in (RS40, RS24, RS255):
        profile = code(*entry)
        for eta in range(1, ETA_MAX + 1):
            if entry == RS255 and eta % 2:
                continue
            repair = rng.randint(1, eta)
            words.append(equal_word(rng, profile, eta, rng.choice([1, 57, 127]), repair, profile.t,
                                    name=f"all equal, {repair} wrong in bit 0"))
        words.append(equal_word(rng, profile, 4, 20, 0, 0, name="all equal codeword"))
    for word in words:
        need(word.result.tests == list(range(word.eta)), "tests are the lowest indices")
        need(word.result.found >= 1, f"{word.describe()} decodes")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.8)
    summary(dut, words, "equal reliabilities")


@cocotb.test()
async def test_several_patterns(dut):
    """One codeword found by every pattern (TP_FOUND 1, lowest pattern 0), two codewords
    from neighbouring patterns, and high-rate codes with more than five codewords, ties
    in M and a full C."""
    await start(dut)
    rng = seeded("several")
    words = []
    for entry in (RS40, RS24, RS255):
        profile = code(*entry)
        words.append(planted_word(rng, profile, 4, repair=0, whole=profile.t - 4, name="all patterns agree"))
    for entry in (RS24, RS40, RS60):
        profile = code(*entry)
        for eta in (2, 4):
            words.append(between_word(rng, profile, eta))
    for entry, magnitude in (((0x11D, 0, 40, 38), 2), ((0x11D, 0, 40, 36), 2), ((0x12B, 3, 12, 8), 3),
                             ((0x11D, 0, 255, 253), 2)):
        profile = code(*entry)
        for _ in range(scaled(6, 2) if profile.n < 255 else 1):
            words.append(random_small_word(rng, profile, 4, magnitude))
    need(any(word.result.found == 1 and word.result.codewords[0].patterns == list(range(16)) for word in words),
         "a codeword found by every pattern")
    need(any(word.result.found >= 2 for word in words if word.name == "between"), "two codewords")
    need(any(word.result.found > KEEP for word in words), "more than five codewords")
    need(any(len({c.metric for c in word.result.candidates}) < len(word.result.candidates) for word in words),
         "a tie in M within C")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.6, stall_burst=6, read_rate=0.7, done_delay=5)
    summary(dut, words, "several patterns")


@cocotb.test()
async def test_no_pattern(dut):
    """No pattern decodes: TP_FOUND 0 and an empty C."""
    await start(dut)
    rng = seeded("none")
    words = []
    for entry in (RS255, RS40, RS24, RS60):
        profile = code(*entry)
        for eta in (1, 4):
            words.append(planted_word(rng, profile, eta, repair=0, whole=profile.nk - 2, name="far from any"))
    for word in words:
        need(word.result.found == 0, f"{word.describe()} decodes nothing")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.8)
    summary(dut, words, "no pattern")


@cocotb.test()
async def test_codeword(dut):
    """A word that is already a codeword: pattern 0 without roots, metric 0 and an empty list."""
    await start(dut)
    rng = seeded("codeword")
    words = []
    for entry in (RS255, RS40, RS24, RS97, (0x11D, 0, 3, 1)):
        profile = code(*entry)
        for eta in (1, min(3, profile.n), 4 if profile.n > 3 else 2):
            words.append(planted_word(rng, profile, eta, name="codeword"))
    for word in words:
        need(word.result.candidates[0].metric == 0 and word.result.candidates[0].pattern == 0, "winner is h")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.8)
    summary(dut, words, "codeword")


@cocotb.test()
async def test_rs3_1(dut):
    """RS(3,1) with eta 3, every position a test position, in several fields and FCRs."""
    await start(dut)
    rng = seeded("rs3")
    words = []
    for poly, fcr in ((0x11D, 0), (0x11D, 1), (0x12B, 120), (rng.choice(FIELD_POLYS), 255)):
        profile = code(poly, fcr, 3, 1)
        for number in range(scaled(8, 4)):
            kind = number % 4
            if kind == 0:
                word = planted_word(rng, profile, 3, repair=2, whole=0, decoys=1, name="two bit errors")
            elif kind == 1:
                word = planted_word(rng, profile, 3, repair=1, whole=1, decoys=1, name="bit and symbol errors")
            elif kind == 2:
                word = between_word(rng, profile, 3)
            else:
                word = random_small_word(rng, profile, 3, 127, name="random")
            words.append(word)
    for word in words:
        need(sorted(word.result.tests) == [0, 1, 2], "every position tested")
    need(any(word.result.found >= 2 for word in words), "several codewords")
    need(any(word.result.found == 0 for word in words), "no codeword")
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.7, stall_burst=3)
    summary(dut, words, "RS(3,1)")


@cocotb.test()
async def test_parity_errors(dut):
    """Parity errors on the load's retention reads and on the collector's copy reads at
    the winner's differences set the flag; a copy error where no pattern differs and
    clean words after flagged ones leave it clear."""
    await start(dut)
    rng = seeded("parity")
    words = []
    for entry in (RS255, RS40, RS24):
        profile = code(*entry)
        n = profile.n
        for bad in ({0}, {n - 1} | set(rng.sample(range(n), 2))):
            word = planted_word(rng, profile, 4, repair=2, whole=profile.t - 1, name="retention error")
            word.ret_bad = bad
            words.append(word)
        # copy errors at one difference of the winner, which its metric needs
        word = planted_word(rng, profile, 4, repair=2, whole=profile.t - 1, name="copy error on a difference")
        differences = [j for j, _ in word.expected_lists[0]]
        word.copy_bad = {rng.choice(differences)}
        word.copy_flag = True
        words.append(word)
        # every pattern decodes, so every position that a pattern can list is known
        word = planted_word(rng, profile, 4, repair=0, whole=max(0, profile.t - 4), name="copy error elsewhere")
        listed = set(word.result.tests) | {j for outcome in word.result.patterns for j, _ in
                                           word.pattern_roots(outcome)}
        need(all(outcome.decoded for outcome in word.result.patterns), "every pattern decodes")
        word.copy_bad = set(rng.sample([j for j in range(n) if j not in listed], 2))
        word.copy_flag = False
        words.append(word)
        if profile.n < 255:
            words.append(planted_word(rng, profile, 3, repair=1, whole=profile.t, name="clean"))
    bench = Bench(dut, rng)
    await bench.run(words, serial=True)
    # streamed, flagged and clean words alternating
    stream = []
    for number in range(scaled(12, 6)):
        profile = code(*(RS40, RS24, RS60)[number % 3])
        word = planted_word(rng, profile, rng.randint(1, 4), repair=1, whole=profile.t, name="streamed")
        if number % 2 == 0:
            word.ret_bad = set(rng.sample(range(profile.n), rng.randint(1, 3)))
        stream.append(word)
    await bench.run(stream, release_rate=0.6, stall_burst=5)
    summary(dut, words + stream, "parity")


@cocotb.test()
async def test_back_to_back(dut):
    """Words back to back with random backpressure on the release side: offers held,
    list reads with gaps, done late, nothing lost or duplicated."""
    await start(dut)
    rng = seeded("b2b")
    codes = [code(*entry) for entry in (RS40, RS24, RS60, (0x11D, 0, 3, 1), (0x163, 9, 12, 2))]
    words = []
    for _ in range(scaled(60, 20)):
        profile = rng.choice(codes)
        eta = rng.randint(1, min(ETA_MAX, profile.n))
        kind = rng.randrange(3)
        if kind == 0:
            extra = rng.randint(0, eta)
            words.append(planted_word(rng, profile, eta, repair=extra, whole=profile.t, name="near"))
        elif kind == 1 and profile.n > 3:
            words.append(between_word(rng, profile, eta))
        else:
            words.append(random_small_word(rng, profile, eta, rng.choice([2, 20, 127])))
    words += [planted_word(rng, code(*RS255), 4, repair=2, whole=17, name="wide") for _ in range(scaled(4, 2))]
    rng.shuffle(words)
    bench = Bench(dut, rng)
    await bench.run(words, release_rate=0.4, stall_burst=40, read_rate=0.6, done_delay=20)
    await bench.run([planted_word(rng, rng.choice(codes[:3]), 4, repair=1, whole=3, name="fast")
                                 for _ in range(scaled(20, 8))])
    summary(dut, words, "back to back")


async def clear_case(dut, rng, bench, victims, when, title, release_rate=0.5):
    """Words cleared away in the cycle that when(bench) picks, then clean words."""
    cleared = []

    def clear_at(bench):
        if not cleared and when(bench):
            cleared.append(bench.cycle)
            return True
        return False

    await bench.run(victims, clear_at=clear_at, release_rate=release_rate)
    assert cleared, f"{title}: the clear never came"
    dut._log.info(f"{title}: clear in cycle {cleared[0]}")
    clean = [planted_word(rng, code(*entry), rng.randint(1, 4), repair=1, whole=code(*entry).t,
                          name=f"after {title}") for entry in (RS24, RS40, RS60)]
    await bench.run(clean[:1], serial=True)
    await bench.run(clean[1:], release_rate=0.7)
    for word in clean:
        assert word.release_take is not None, f"{word.describe()} never came out"


@cocotb.test()
async def test_clear(dut):
    """clear in the load, in the deltas, in the middle of the patterns, with the
    collector's offer held and while the release side reads the lists, each followed
    by clean words, and clears at random cycles of a stream."""
    await start(dut)
    rng = seeded("clear")
    bench = Bench(dut, rng)
    wide = code(*RS255)
    for _ in range(scaled(3, 1)):
        # the victims carry parity errors, so a stale flag would show
        victim = planted_word(rng, wide, 4, repair=2, whole=16, name="cleared in load")
        victim.ret_bad = {rng.randrange(255)}
        depth = rng.randint(5, 250)
        await clear_case(dut, rng, bench, [victim],
                         lambda bench, victim=victim, depth=depth: victim.take is not None
                         and bench.cycle >= victim.take + depth, "mid load")

        victim = planted_word(rng, wide, 4, repair=2, whole=16, name="cleared in patterns")
        victim.ret_bad = {3}
        wait = rng.randint(1, 300)
        await clear_case(dut, rng, bench, [victim],
                         lambda bench, victim=victim, wait=wait: victim.first_beat is not None
                         and bench.cycle >= victim.first_beat + wait, "mid patterns")

        first = planted_word(rng, code(*RS40), 4, repair=2, whole=3, name="held at the collector")
        second = planted_word(rng, code(*RS24), 3, repair=1, whole=6, name="behind it")
        await clear_case(dut, rng, bench, [first, second],
                         lambda bench, first=first: first.offer is not None
                         and bench.cycle > first.offer + 3, "offer held", 0.0)

        first = planted_word(rng, code(*RS40), 4, repair=2, whole=3, name="lists being read")
        await clear_case(dut, rng, bench, [first],
                         lambda bench, first=first: first.release_take is not None
                         and bench.release_word is first, "lists being read")

    # clears at random cycles in a stream, every word not cleared checked
    codes = [code(*entry) for entry in (RS40, RS24, (0x11D, 0, 3, 1))]
    words = [planted_word(rng, rng.choice(codes), rng.randint(1, 3), repair=1, whole=1, name="stream")
             for _ in range(scaled(60, 20))]
    clears = []
    base = len(bench.released)

    def random_clear(bench):
        # at a random cycle once four more words have come out
        since = len(bench.released) - (clears[-1][1] if clears else base)
        if since >= 4 and rng.random() < 0.02:
            clears.append((bench.cycle, len(bench.released)))
            return True
        return False

    await bench.run(words, release_rate=0.6, stall_burst=6, clear_at=random_clear)
    finished = sum(word.release_take is not None for word in words)
    dut._log.info(f"random clears: {len(clears)} clears, {finished} of {len(words)} words through")
    assert clears and finished > len(words) // 3


def timeline(dut, words, title):
    """Take, then the cycles to the load's hand-off, the deltas' hand-off, the first and last
    beats and the collector's offer, per word."""
    for word in words:
        marks = [word.load_handoff, word.delta_handoff, word.first_beat, word.last_beat, word.offer]
        dut._log.info(f"{title} {word.name}: take {word.take}, then load {marks[0] - word.take}, "
                      f"deltas {marks[1] - word.take}, first beat {marks[2] - word.take}, "
                      f"last beat {marks[3] - word.take}, offer {marks[4] - word.take}; "
                      f"{len(word.beats)} beats, {word.beat_gaps} cycles without a beat and "
                      f"{word.beat_stalls} with a beat held by the collector; TP_FOUND {word.result.found}")


@cocotb.test()
async def test_cycles(dut):
    """Take to selection (the collector's offer) at RS(255,223) with eta 4 within 1,200
    cycles, each word taken by an idle chain."""
    await start(dut)
    rng = seeded("cycles")
    wide = code(*RS255)
    words = [planted_word(rng, wide, 4, repair=2, whole=17, name="t+3") for _ in range(scaled(4, 2))]
    words.append(planted_word(rng, wide, 4, repair=0, whole=0, name="codeword"))
    words.append(planted_word(rng, wide, 4, repair=0, whole=30, name="no pattern"))
    words.append(planted_word(rng, wide, 4, repair=0, whole=12, name="every pattern"))
    bench = Bench(dut, rng)
    await bench.run(words, serial=True)
    timeline(dut, words, "idle chain")
    latency = [word.offer - word.take for word in words]
    dut._log.info(f"RS(255,223) eta 4, idle chain: take to offer {min(latency)}..{max(latency)} cycles "
                  f"(requirement {SELECTION_CYCLES_MAX})")
    assert max(latency) <= SELECTION_CYCLES_MAX, f"take to selection {max(latency)} cycles"


@cocotb.test()
async def test_cycles_back_to_back(dut):
    """Words back to back at RS(255,223) with eta 4 and the release side always ready:
    a take at least every 680 cycles once the chain is full."""
    await start(dut)
    rng = seeded("interval")
    wide = code(*RS255)
    words = [planted_word(rng, wide, 4, repair=rng.randint(0, 4), whole=rng.randint(12, 18), name="stream")
             for _ in range(scaled(12, 6))]
    bench = Bench(dut, rng)
    await bench.run(words)
    timeline(dut, words, "back to back")
    latency = [word.offer - word.take for word in words]
    intervals = [later.take - earlier.take for earlier, later in zip(words, words[1:])]
    # The load and the deltas take the first two words while the patterns run,
    # so the intervals from the third on are set by the chain's rate. Take to
    # offer here includes the wait behind the word ahead and is only logged.
    steady = intervals[2:]
    dut._log.info(f"RS(255,223) eta 4, back to back: take intervals {intervals} (requirement "
                  f"{TAKE_INTERVAL_MAX} from the third on), take to offer {latency}")
    assert max(steady) <= TAKE_INTERVAL_MAX, f"take interval {max(steady)} cycles"


@cocotb.test()
async def test_cycles_late_roots(dut):
    """The pattern stage's slowest case at RS(255,223) with eta 4: every pattern decodes with
    16 roots in the last 16 positions, or with 28 roots (24 erasures and 4 errors) in the last
    28. Take to selection within 1,200 cycles from an idle chain, and back to back a take at
    least every 680 cycles once the chain is full."""
    await start(dut)
    rng = seeded("late")
    wide = code(*RS255)
    erasing = code(*RS255, erase_en=1, erase_max=30)
    groups = (("16 roots", 16, [late_roots_word(rng, wide, 4, 16, name="16 late roots")
                                for _ in range(scaled(14, 10))]),
              ("28 roots", 28, [late_roots_word(rng, erasing, 4, 4, erasures=24, name="28 late roots")
                                for _ in range(scaled(14, 10))]))
    worst = 0
    for title, roots, words in groups:
        for word in words:
            for outcome in word.result.patterns:
                need(outcome.decoded and outcome.codeword == word.sent, f"{word.describe()} every pattern decodes")
                indices = [j for j, _ in word.pattern_roots(outcome)]
                need(len(indices) == roots and min(indices) >= wide.n - roots,
                     f"{word.describe()} pattern {outcome.pattern} roots {indices}")
        bench = Bench(dut, rng)
        await bench.run(words[:2], serial=True)
        latency = [word.offer - word.take for word in words[:2]]
        await bench.run(words[2:])
        stream = words[2:]
        timeline(dut, words, f"late roots, {title}")
        intervals = [later.take - earlier.take for earlier, later in zip(stream, stream[1:])]
        steady = intervals[2:]
        spans = [(word.last_beat - word.first_beat) / (1 << word.eta) for word in words]
        dut._log.info(f"RS(255,223) eta 4, {title}: idle take to offer {latency} (requirement "
                      f"{SELECTION_CYCLES_MAX}), back to back take intervals {intervals} (requirement "
                      f"{TAKE_INTERVAL_MAX} from the third on), cycles per pattern first to last beat "
                      f"{min(spans):.1f}..{max(spans):.1f}")
        assert max(latency) <= SELECTION_CYCLES_MAX, f"{title}: take to selection {max(latency)} cycles"
        worst = max(worst, max(steady))
    assert worst <= TAKE_INTERVAL_MAX, f"take interval {worst} cycles"
