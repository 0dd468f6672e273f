"""Test-pattern release stage against the model: data bytes, extrinsic symbols, results,
restarts, the collector bank's release, parity, flush and back-pressure."""

import re
from collections import deque
from dataclasses import dataclass, field
from functools import cached_property

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from model import encoder, extrinsic, profiles
from model import hard as hard_decoder
from model.records import FLAG_COMBINED, FLAG_POISONED, FLAG_RETRIED, FLAG_SCREENED, FLAG_TIMEOUT
from model.test_pattern import OUTCOME_NO_PATTERN, OUTCOME_OK, OUTCOME_SCREENED, tp_decode
from sizes import scaled
from unit.tp_common import label, pack, red_constants, seeded, unpack

CLOCK_NS = 10
BITS = 8
ETA_MAX = 4
KEEP = 5
DIFF_MAX = 36
METRIC_W = 18
PATTERN_W = 4
LENGTH_W = 6
RET_SLOTS = 22
ROB_DEPTH = 64
SCREEN_THR = 24

STATUS_OK = hard_decoder.STATUS_OK
STATUS_FAILED = hard_decoder.STATUS_FAILED
STATUS_ABORTED = hard_decoder.STATUS_ABORTED
PATH_SOFT = hard_decoder.PATH_SOFT

# The fallback takes a word at least every 680 cycles at RS(255,223) with eta 4
# (interface, Parity, flush and timing), so the release stage must hold a word
# for less than that when the streams are not held up.
TAKE_INTERVAL_MAX = 680

RS255 = (0x11D, 0, 255, 223)
RS40 = (0x11D, 0, 40, 32)
RS24 = (0x11D, 0, 24, 12)
RS60 = (0x12B, 112, 60, 44)


def profile_of(entry, ext_en=0, beta=0, erase_en=0, erase_max=0):
    poly, fcr, n, k = entry
    fields = profiles.ProfileFields(poly=poly & 0xFF, fcr=fcr, n=n, k=k, depth=1, ext_en=ext_en,
                                    beta=beta, erase_en=erase_en, erase_max=erase_max)
    return profiles.CompiledProfile(fields)


def sums_of(symbols, magnitudes):
    return [[-int(m) if symbol >> bit & 1 else int(m) for bit, m in enumerate(row)]
            for symbol, row in zip(symbols, magnitudes)]


def planted_sums(rng, profile, eta, repair=0, whole=0, erasures=0, strong=(16, 100)):
    """A codeword's sums with ``repair`` wrong symbols that one weak bit repairs,
    ``whole`` wrong symbols with strong bits, weak decoys filling the other test
    positions and ``erasures`` positions with all-zero sums."""
    n = profile.n
    symbols = list(encoder.encode(profile, [rng.randrange(256) for _ in range(profile.k)]))
    magnitudes = [[rng.randint(*strong) for _ in range(BITS)] for _ in range(n)]
    decoys = min(max(0, eta - repair), n - erasures - repair - whole)
    order = rng.sample(range(n), erasures + repair + whole + decoys)
    erased = order[:erasures]
    for j in order[erasures:erasures + repair]:
        bit = rng.randrange(BITS)
        symbols[j] ^= 1 << bit
        magnitudes[j][bit] = rng.randint(1, 6)
    for j in order[erasures + repair:erasures + repair + whole]:
        symbols[j] ^= rng.randint(1, 255)
    for j in order[erasures + repair + whole:]:
        magnitudes[j][rng.randrange(BITS)] = rng.randint(7, strong[0] - 4)
    sums = sums_of(symbols, magnitudes)
    for j in erased:
        sums[j] = [0] * BITS
    return sums


@dataclass
class Word:
    profile: object
    eta: int
    sums: list
    name: str = ""
    seq: int = 0
    rob_idx: int = 0
    ret_slot: int = 0
    flags: int = 0
    route: int = 1
    list_size: int = 0
    passes: int = 0
    # faults
    select_parity: bool = False
    check_bad: set = field(default_factory=set)
    stream_bad: set = field(default_factory=set)
    stream_flip: set = field(default_factory=set)
    wrong_entry: tuple = None
    abort: str = None
    # what the bench saw
    take: int = None
    stream_start: int = None
    finish: int = None
    list_done: list = field(default_factory=list)
    bytes: list = field(default_factory=list)
    ext: list = field(default_factory=list)
    result: dict = None
    restarted: int = None
    parity_seen: int = 0
    parity_expected: int = 0

    @cached_property
    def model(self):
        return tp_decode(self.profile, self.sums, self.eta, SCREEN_THR)

    def describe(self):
        return f"{self.name or 'word'} {label(self.profile)} eta {self.eta} seq {self.seq:#x}"

    @cached_property
    def lists(self):
        hard = self.model.positions.hard
        return [[(j, c.word[j] ^ hard[j]) for j in range(self.profile.n) if c.word[j] != hard[j]]
                for c in self.model.candidates]

    def served_lists(self):
        lists = [list(entries) for entries in self.lists]
        if self.wrong_entry is not None:
            cand, entry, diff = self.wrong_entry
            lists[cand][entry] = (lists[cand][entry][0], diff)
        return lists

    def streamed_sums(self):
        """The sums as the stream reads them: two bits of each flipped position's
        LLR bytes inverted (bit 7 of bits 0 and 1), which parity does not see."""
        sums = [list(row) for row in self.sums]
        for j in self.stream_flip:
            for b in (0, 1):
                sums[j][b] = ((sums[j][b] & 0xFF) ^ 0x80) - (0x100 if (sums[j][b] & 0xFF) ^ 0x80 >= 0x80 else 0)
        return sums


def expected(word):
    """Status, flags, TP_FOUND, CORRECTED, pulse, bytes and extrinsic symbols from the model.

    A clean release takes d, its CORRECTED and its extrinsic values from tp_decode.
    With a fault after the check (a list entry served wrong or two bits of the copy
    inverted without a parity error), the stream computes from what it reads: the
    symbols of C rebuilt from those sums and lists, the syndromes by the hard model
    and the extrinsic values position by position by the extrinsic model, with the
    metrics of the selection.
    """
    model, profile = word.model, word.profile
    n, k = profile.n, profile.k
    hard = model.positions.hard
    flags = word.flags & ~FLAG_TIMEOUT
    out = dict(status=STATUS_FAILED, flags=flags, found=model.found, corrected=0, pulse="failed",
               bytes=list(hard[:k]), ext=None)
    if word.abort == "check":
        return dict(status=STATUS_ABORTED, flags=flags, found=0, corrected=0, pulse=None, bytes=[], ext=None)
    if word.select_parity or word.check_bad:
        # TP_FOUND is 0 only when the word was poisoned before its selection
        out.update(flags=flags | FLAG_POISONED | FLAG_RETRIED,
                   found=0 if word.select_parity else model.found)
        return out
    if model.outcome == OUTCOME_SCREENED:
        out.update(flags=flags | FLAG_SCREENED, pulse="screened")
    elif model.outcome == OUTCOME_NO_PATTERN:
        out.update(found=0)
    else:
        assert model.outcome == OUTCOME_OK, f"{word.describe()}: model outcome {model.outcome}"
        out.update(status=STATUS_OK, corrected=model.corrected, pulse="ok", bytes=list(model.slot))
        if profile.ext_en:
            out["ext"] = [[int(v) for v in row] for row in model.extrinsic]
        if word.wrong_entry is not None or word.stream_flip:
            sums = word.streamed_sums()
            read_hard = [int(v) for v in hard_decoder.hard_decisions(sums)]
            symbols = [list(read_hard) for _ in model.candidates]
            for cand, entries in enumerate(word.served_lists()):
                for j, diff in entries:
                    symbols[cand][j] ^= diff
            d = symbols[0]
            out.update(bytes=d[:k])
            if any(hard_decoder.syndromes(profile, d)):
                out.update(status=STATUS_FAILED, corrected=0, pulse="failed")
            if profile.ext_en:
                metrics = [c.metric for c in model.candidates]
                out["ext"] = [extrinsic.extrinsic_symbol(sums[j], [s[j] for s in symbols],
                                                         [1] * len(symbols), metrics, 0, profile.beta)
                              for j in range(n)]
    if word.stream_bad:
        # poisoned after its selection: TP_FOUND stays
        out.update(status=STATUS_FAILED, flags=out["flags"] | FLAG_POISONED, corrected=0,
                   pulse="failed")
    if word.abort == "stream":
        out.update(status=STATUS_ABORTED, flags=flags, found=0, corrected=0, pulse=None)
    return out


class Bench:
    """Offers words as the collector does, serves its list reads and the copy, and takes
    both streams, restarts and results, a cycle at a time from the falling edge."""

    def __init__(self, dut, rng, dma_rate=1.0, ext_rate=1.0, done_rate=1.0, restart_rate=1.0):
        self.dut = dut
        self.rng = rng
        self.rates = dict(dma=dma_rate, ext=ext_rate, done=done_rate, restart=restart_rate)
        self.cycle = 0
        self.problems = []
        self.req_width = len(dut.in_req_fill)
        self.word_width = len(dut.in_word_fill)
        self.stage = None
        self.waiting = deque()
        self.finished = []
        self.restart_seen = None
        self.copy_bad = [0] * 256
        self.reads = 0
        self.flush = False
        self.clear_due = False

    def problem(self, text):
        self.problems.append(f"cycle {self.cycle}: {text}")

    # stimulus

    def drive_offer(self, word):
        dut, profile, model = self.dut, word.profile, word.model
        dut.in_req_fill.value = word.fill
        dut.in_word_fill.value = self.rng.getrandbits(self.word_width)
        dut.prof_n.value = profile.n
        dut.prof_k.value = profile.k
        dut.prof_ext_en.value = profile.ext_en
        dut.prof_beta.value = profile.beta
        dut.prof_erase_en.value = profile.erase_en
        dut.prof_nk.value = profile.nk
        dut.prof_red.value = pack(red_constants(profile.poly))
        dut.prof_roots.value = pack(profile.roots)
        dut.word_seq.value = word.seq
        dut.word_rob_idx.value = word.rob_idx
        dut.word_ret_slot.value = word.ret_slot
        dut.word_flags.value = word.flags
        dut.word_erasures.value = len(model.erased)
        dut.word_route.value = word.route
        dut.word_list_size.value = word.list_size
        dut.word_passes.value = word.passes
        cands = model.candidates
        dut.sel_found.value = model.found
        dut.sel_kept.value = len(cands)
        dut.sel_metric.value = pack([c.metric for c in cands], METRIC_W)
        dut.sel_pattern.value = pack([c.pattern for c in cands], PATTERN_W)
        dut.sel_length.value = pack([len(entries) for entries in word.lists], LENGTH_W)
        dut.sel_parity_error.value = int(word.select_parity)

    def drive_junk_offer(self):
        dut, rng = self.dut, self.rng
        for name in ("in_req_fill", "in_word_fill", "prof_n", "prof_k", "prof_ext_en", "prof_beta",
                     "prof_erase_en", "prof_nk", "prof_red", "prof_roots", "word_seq", "word_rob_idx",
                     "word_ret_slot", "word_flags", "word_erasures", "word_route", "word_list_size",
                     "word_passes", "sel_found", "sel_kept", "sel_metric", "sel_pattern", "sel_length",
                     "sel_parity_error"):
            getattr(dut, name).value = rng.getrandbits(len(getattr(dut, name)))

    def load(self, word):
        """The word's lists and copy into the bench memories, at its take."""
        dut = self.dut
        for cand, entries in enumerate(word.served_lists()):
            for entry, (index, diff) in enumerate(entries):
                dut.list_mem[cand * DIFF_MAX + entry].value = index << 8 | diff
        for j in range(256):
            dut.copy_mem[j].value = pack(word.sums[j], 8) if j < word.profile.n else self.rng.getrandbits(64)
            self.copy_bad[j] = int(j in word.check_bad)
            dut.copy_bad[j].value = self.copy_bad[j]
        self.reads = 0

    def stream_faults(self, word):
        """Parity errors and silent flips of the stream, from its first read on."""
        dut = self.dut
        for j in range(word.profile.n):
            bad = int(j in word.stream_bad)
            if bad != self.copy_bad[j]:
                self.copy_bad[j] = bad
                dut.copy_bad[j].value = bad
        if word.stream_flip:
            sums = word.streamed_sums()
            for j in word.stream_flip:
                dut.copy_mem[j].value = pack(sums[j], 8)

    # monitors

    def sample(self, word, readies):
        dut = self.dut
        if int(dut.list_done.value):
            if word is None or word.take is None or word.list_done:
                self.problem("collector bank freed with no word holding it")
            else:
                word.list_done.append(self.cycle)
        if int(dut.list_rd_en.value) and word is not None and word.list_done:
            self.problem(f"{word.describe()}: list read after the bank was freed")

        if int(dut.copy_rd_en.value):
            address = int(dut.copy_rd_addr.value)
            if word is None:
                self.problem("copy read with no word in the stage")
            else:
                n = word.profile.n
                if address >= n:
                    self.problem(f"{word.describe()}: copy read at {address}, n = {n}")
                if self.reads == n and word.stream_start is None:
                    if address != 0:
                        self.problem(f"{word.describe()}: stream starts at {address}")
                    word.stream_start = self.cycle
                    if word.list_done == []:
                        self.problem(f"{word.describe()}: stream starts before the bank was freed")
                    self.stream_faults(word)
                elif self.reads < n and address != self.reads:
                    self.problem(f"{word.describe()}: check read {self.reads} at address {address}")
                self.reads += 1
                word.parity_expected += self.copy_bad[address]
        if word is not None:
            word.parity_seen += int(dut.parity_errors.value)

        if int(dut.dma_valid.value) and readies["dma"]:
            if word is None or word.take is None:
                self.problem("data byte with no word in the stage")
            else:
                if (int(dut.dma_seq.value), int(dut.dma_rob_idx.value)) != (word.seq, word.rob_idx):
                    self.problem(f"{word.describe()}: byte with seq {int(dut.dma_seq.value):#x}")
                last = int(dut.dma_last.value)
                word.bytes.append(int(dut.dma_byte.value))
                if last != int(len(word.bytes) == word.profile.k):
                    self.problem(f"{word.describe()}: last {last} on byte {len(word.bytes) - 1}")
        if int(dut.ext_valid.value) and readies["ext"]:
            if word is None or word.take is None:
                self.problem("extrinsic symbol with no word in the stage")
            else:
                if (int(dut.ext_seq.value), int(dut.ext_rob_idx.value)) != (word.seq, word.rob_idx):
                    self.problem(f"{word.describe()}: extrinsic with seq {int(dut.ext_seq.value):#x}")
                value = int(dut.ext_data.value)
                word.ext.append([b - 256 if b >= 128 else b for b in unpack(value, BITS)])
                if int(dut.ext_last.value) != int(len(word.ext) == word.profile.n):
                    self.problem(f"{word.describe()}: ext last on symbol {len(word.ext) - 1}")

        if int(dut.restart_valid.value) and readies["restart"]:
            if word is None:
                self.problem("restart with no word in the stage")
            else:
                word.restarted = self.cycle
                self.restart_seen = (word, int(dut.restart_req.value))

        pulses = (int(dut.word_ok.value), int(dut.word_screened.value), int(dut.word_failed.value))
        fire = int(dut.done_valid.value) and readies["done"]
        if any(pulses) and not fire:
            self.problem(f"outcome pulse {pulses} without a result")
        if fire:
            self.take_result(pulses)

    def take_result(self, pulses):
        dut = self.dut
        fields = {name: int(getattr(dut, f"res_{name}").value) for name in
                  ("tp_route", "tp_found", "rob_idx", "ret_slot", "status", "path", "flags", "corrected",
                   "list_size", "passes", "erasures", "erase_limit")}
        fields["pulse"] = {(1, 0, 0): "ok", (0, 1, 0): "screened", (0, 0, 1): "failed"}.get(pulses)
        if pulses == (0, 0, 0):
            fields["pulse"] = None
        owner = [word for word in self.waiting if word.rob_idx == fields["rob_idx"]]
        if not owner:
            self.problem(f"result for rob index {fields['rob_idx']} that no word waits for")
            return
        word = owner[0]
        self.waiting.remove(word)
        word.result = fields
        word.finish = self.cycle
        self.finished.append(word)
        self.check_word(word)

    def check_word(self, word):
        where = word.describe()
        want = expected(word)
        got = word.result
        fixed = dict(tp_route=word.route, rob_idx=word.rob_idx, ret_slot=word.ret_slot, path=PATH_SOFT,
                     list_size=word.list_size, passes=word.passes, erasures=len(word.model.erased),
                     erase_limit=0)
        for name, value in fixed.items():
            if got[name] != value:
                self.problem(f"{where}: result {name} {got[name]}, expected {value}")
        for name in ("status", "flags", "corrected", "pulse"):
            if got[name] != want[name]:
                self.problem(f"{where}: result {name} {got[name]}, expected {want[name]}")
        if got["tp_found"] != want["found"]:
            self.problem(f"{where}: TP_FOUND {got['tp_found']}, expected {want['found']}")
        if word.bytes != want["bytes"]:
            wrong = [i for i, (a, b) in enumerate(zip(word.bytes, want["bytes"])) if a != b]
            self.problem(f"{where}: {len(word.bytes)} bytes, expected {len(want['bytes'])}, "
                         f"first differences at {wrong[:4]}")
        want_ext = want["ext"] or []
        if word.ext != want_ext:
            wrong = [j for j, (a, b) in enumerate(zip(word.ext, want_ext)) if a != b]
            self.problem(f"{where}: {len(word.ext)} extrinsic symbols, expected {len(want_ext)}, "
                         f"first differences at {wrong[:4]}"
                         + (f" {word.ext[wrong[0]]} vs {want_ext[wrong[0]]}" if wrong else ""))
        if len(word.list_done) != 1:
            self.problem(f"{where}: bank freed {len(word.list_done)} times")
        if word.parity_seen != word.parity_expected:
            self.problem(f"{where}: parity_errors counted {word.parity_seen}, "
                         f"reads with an error {word.parity_expected}")

    # main loop

    async def run(self, words, limit_per_word=3000, before=None):
        """Offer the words one after another and check each result. A restarted word is
        offered again with the retried flag and without its faults. before(bench, word)
        runs every cycle before the drive and may set self.flush."""
        dut, rng = self.dut, self.rng
        pending = deque(words)
        for word in words:
            word.fill = rng.getrandbits(self.req_width)
        offered = None
        limit = self.cycle + limit_per_word * (len(words) + 2)
        junk = True
        while pending or offered or self.stage or self.waiting:
            if self.cycle >= limit:
                self.problem(f"watchdog: {len(pending)} words unsent, stage "
                             f"{self.stage.describe() if self.stage else 'empty'}, {len(self.waiting)} waiting "
                             f"({', '.join(w.describe() for w in self.waiting)})")
                break
            if before is not None:
                before(self, self.stage)
            dut.flush_abort.value = int(self.flush)
            dut.clear.value = int(self.clear_due)
            if offered is None and pending and not self.flush and not self.clear_due:
                offered = pending.popleft()
                self.drive_offer(offered)
                junk = False
            elif offered is None and not junk:
                self.drive_junk_offer()
                junk = True
            # The collector offers nothing during a flush, and its clear drops the word
            dut.in_valid.value = int(offered is not None and not self.clear_due and not self.flush)
            readies = {name: int(rng.random() < rate) for name, rate in self.rates.items()}
            dut.dma_ready.value = readies["dma"]
            dut.ext_ready.value = readies["ext"]
            dut.done_ready.value = readies["done"]
            dut.restart_ready.value = readies["restart"]
            dut.list_junk.value = rng.getrandbits(16)
            dut.copy_junk.value = rng.getrandbits(64)

            await Timer(1, unit="ns")

            if self.clear_due:
                self.clear_due = False
                self.stage = None
            else:
                self.sample(self.stage, readies)
                if self.restart_seen is not None:
                    word, req = self.restart_seen
                    self.restart_seen = None
                    self.restart_again(word, req, pending)
                    self.stage = None
                if self.stage is not None and self.stage.result is not None:
                    self.stage = None
                # The previous word's result may still wait, but its streams are over
                if offered is not None and not self.flush and int(dut.in_ready.value):
                    if self.stage is not None and len(self.stage.bytes) not in (0, self.stage.profile.k):
                        self.problem(f"{offered.describe()} taken while {self.stage.describe()} streams")
                    if getattr(offered, "req_expected", None) is not None:
                        if int(dut.in_req.value) != offered.req_expected:
                            self.problem(f"{offered.describe()}: restart request differs from the word "
                                         "with the retried flag")
                    offered.take = self.cycle
                    self.load(offered)
                    self.stage = offered
                    self.waiting.append(offered)
                    offered = None

            await FallingEdge(dut.clk)
            self.cycle += 1

        for name in ("in_valid", "flush_abort", "clear", "dma_ready", "ext_ready", "done_ready",
                     "restart_ready"):
            getattr(dut, name).value = 0
        self.report()

    def restart_again(self, word, req, pending):
        if word in self.waiting:
            self.waiting.remove(word)
        if len(word.list_done) != 1:
            self.problem(f"{word.describe()}: bank freed {len(word.list_done)} times before the restart")
        if word.bytes or word.ext:
            self.problem(f"{word.describe()}: restarted after streaming")
        if word.flags & FLAG_RETRIED or not (word.select_parity or word.check_bad):
            self.problem(f"{word.describe()}: restarted without cause")
        again = Word(word.profile, word.eta, word.sums, name=word.name + " again", seq=word.seq,
                     rob_idx=word.rob_idx, ret_slot=word.ret_slot, flags=word.flags | FLAG_RETRIED,
                     route=word.route, list_size=word.list_size, passes=word.passes)
        again.fill = word.fill
        again.req_expected = req
        again.first = word
        word.again = again
        pending.appendleft(again)

    def report(self):
        for line in self.problems[:12]:
            self.dut._log.error(line)
        kinds = {}
        for line in self.problems:
            kind = re.sub(r"0x[0-9a-f]+|\[[^]]*\]|\([^)]*\)|\d+", "#", line.split(": ", 1)[-1])
            kinds.setdefault(kind, line)
        for kind, line in list(kinds.items())[:20]:
            self.dut._log.error(f"kind: {line}")
        assert not self.problems, f"{len(self.problems)} problems"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    for name in ("clear", "flush_abort", "in_valid", "dma_ready", "ext_ready", "done_ready",
                 "restart_ready", "list_junk", "copy_junk"):
        getattr(dut, name).value = 0
    dut.screen_thr.value = SCREEN_THR
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def need(condition, text):
    """A property the stimulus must have, so that a case really is the case it names."""
    assert condition, f"stimulus: {text}"


class Numbers:
    def __init__(self, rng):
        self.rng = rng
        self.rob = rng.randrange(ROB_DEPTH)

    def tag(self, word, flags=0):
        rng = self.rng
        self.rob = (self.rob + 1) % ROB_DEPTH
        word.seq = rng.getrandbits(32)
        word.rob_idx = self.rob
        word.ret_slot = rng.randrange(RET_SLOTS)
        word.route = rng.randint(1, 3)
        word.list_size = rng.randint(0, 4) if word.route == 3 else 0
        word.passes = rng.randint(0, 15) if word.route == 3 else 0
        word.flags = flags | (FLAG_COMBINED if rng.random() < 0.3 else 0) | (FLAG_TIMEOUT if rng.random() < 0.2 else 0)
        return word


def ok_word(rng, numbers, entry, ext_en=0, erasures=0, name="ok"):
    """A word that the hard path fails and a pattern with flips decodes, so d differs
    from h at weak positions and the screen passes."""
    erase_en = int(erasures > 0)
    profile = profile_of(entry, ext_en=ext_en, beta=rng.randint(0, 127), erase_en=erase_en,
                         erase_max=profile_of(entry).nk - 2 if erase_en else 0)
    for _ in range(50):
        eta = rng.randint(1, ETA_MAX)
        repair = rng.randint(1, eta)
        whole = (profile.nk - erasures) // 2 + 1 - repair
        if whole < 0:
            continue
        word = Word(profile, eta, planted_sums(rng, profile, eta, repair, whole, erasures), name=name)
        if word.model.outcome == OUTCOME_OK:
            return numbers.tag(word)
    raise AssertionError(f"stimulus: no OK word for {label(profile)}")


def rich_word(rng, numbers, entry, magnitude, ext_en=0, minimum=2):
    """Random sums of small magnitude in a high-rate code: many codewords near the word,
    ties in M and a full C, and no position reaches SCREEN_THR."""
    profile = profile_of(entry, ext_en=ext_en, beta=rng.randint(0, 127))
    for _ in range(400):
        sums = [[rng.choice([-1, 1]) * rng.randint(1, magnitude) for _ in range(BITS)] for _ in range(profile.n)]
        word = Word(profile, ETA_MAX, sums, name="many codewords")
        if word.model.outcome == OUTCOME_OK and len(word.model.candidates) >= minimum:
            return numbers.tag(word)
    raise AssertionError(f"stimulus: no word with several codewords for {label(profile)}")


def codeword_word(rng, numbers, entry, ext_en=0):
    """A codeword as received: d = h, an empty winner list, CORRECTED 0."""
    profile = profile_of(entry, ext_en=ext_en, beta=rng.randint(0, 127))
    word = Word(profile, rng.randint(1, ETA_MAX), planted_sums(rng, profile, ETA_MAX), name="codeword")
    return numbers.tag(word)


RICH = (((0x11D, 0, 40, 38), 2), ((0x12B, 3, 30, 28), 2), ((0x11D, 0, 60, 58), 2))


def screened_word(rng, numbers, entry, ext_en=0, erasures=0):
    """Strong wrong symbols that pattern 0 corrects, so the winner changes only
    positions at or above SCREEN_THR, and erased ones, which the screen passes over."""
    erase_en = int(erasures > 0)
    profile = profile_of(entry, ext_en=ext_en, beta=rng.randint(0, 127), erase_en=erase_en,
                         erase_max=profile_of(entry).nk - 2 if erase_en else 0)
    for _ in range(50):
        eta = rng.randint(1, ETA_MAX)
        whole = rng.randint(1, max(1, (profile.nk - erasures) // 2))
        word = Word(profile, eta, planted_sums(rng, profile, eta, 0, whole, erasures,
                                               strong=(SCREEN_THR + 6, 100)), name="screened")
        if word.model.outcome == OUTCOME_SCREENED:
            return numbers.tag(word, FLAG_SCREENED if rng.random() < 0.5 else 0)
    raise AssertionError(f"stimulus: no screened word for {label(profile)}")


def failing_word(rng, numbers, entry, ext_en=0):
    profile = profile_of(entry, ext_en=ext_en, beta=rng.randint(0, 127))
    for _ in range(200):
        eta = rng.randint(1, ETA_MAX)
        word = Word(profile, eta, planted_sums(rng, profile, eta, 0, profile.nk + rng.randint(0, 4)),
                    name="none decoded")
        if word.model.outcome == OUTCOME_NO_PATTERN:
            return numbers.tag(word)
    raise AssertionError(f"stimulus: no undecodable word for {label(profile)}")


def summary(dut, words, title):
    done = [word for word in words if word.result is not None]
    hold = [word.finish - word.take for word in done if word.take is not None]
    dut._log.info(f"{title}: {len(done)} results, outcomes "
                  f"{sorted({(w.result['status'], w.result['pulse'] or '-') for w in done})}, "
                  f"take to result {min(hold, default=0)}..{max(hold, default=0)} cycles")
    excess = sorted({(w.profile.ext_en, w.finish - w.take - 2 * w.profile.n, sum(len(e) for e in w.lists))
                     for w in done if w.result["status"] == STATUS_OK and w.take is not None})
    dut._log.info(f"{title}: (EXT_EN, take to result - 2n, list entries) of OK words {excess}")


# Tests

@cocotb.test()
async def test_ok_release(dut):
    """Words released OK without EXT_EN: every byte, CORRECTED, TP_FOUND and the result fields."""
    await start(dut)
    rng = seeded("ok")
    numbers = Numbers(rng)
    words = [ok_word(rng, numbers, entry) for entry in (RS40, RS60, RS24) for _ in range(scaled(4, 2))]
    words += [rich_word(rng, numbers, entry, magnitude) for entry, magnitude in RICH]
    words += [codeword_word(rng, numbers, entry) for entry in (RS40, RS24)]
    need(any(len(w.model.candidates) > 1 for w in words), "a word with more than one codeword")
    need(any(not w.lists[0] for w in words), "a winner equal to h")
    need(any(w.model.winner.pattern > 0 for w in words), "a winner other than pattern 0")
    bench = Bench(dut, rng)
    await bench.run(words)
    summary(dut, words, "ok release")


@cocotb.test()
async def test_ok_extrinsic(dut):
    """Words released OK on an EXT_EN profile: every byte and all n extrinsic symbols
    against the model's values for d and C."""
    await start(dut)
    rng = seeded("extrinsic")
    numbers = Numbers(rng)
    words = [ok_word(rng, numbers, entry, ext_en=1) for entry in (RS40, RS60, RS24) for _ in range(scaled(4, 2))]
    words += [rich_word(rng, numbers, entry, magnitude, ext_en=1) for entry, magnitude in RICH
              for _ in range(scaled(3, 2))]
    words += [codeword_word(rng, numbers, RS40, ext_en=1)]
    words += [rich_word(rng, numbers, *RICH[0], ext_en=1, minimum=KEEP)]
    rng.shuffle(words)
    need(any(len(w.model.candidates) == KEEP for w in words), "a full C")
    need(any(len({c.metric for c in w.model.candidates}) < len(w.model.candidates) for w in words),
         "a tie in M within C")
    bench = Bench(dut, rng)
    await bench.run(words)
    summary(dut, words, "ok extrinsic")


@cocotb.test()
async def test_screen_and_none(dut):
    """Winners refused by the screen (pattern 0 among them) and words with no decoded
    pattern: FAILED, hard decisions, no extrinsic even on an EXT_EN profile."""
    await start(dut)
    rng = seeded("screen")
    numbers = Numbers(rng)
    words = []
    for entry in (RS40, RS60):
        words += [screened_word(rng, numbers, entry, ext_en=1), screened_word(rng, numbers, entry)]
        words += [failing_word(rng, numbers, entry, ext_en=1)]
    need(any(w.model.screened and w.model.winner.pattern == 0 for w in words), "pattern 0 winning the screen")
    bench = Bench(dut, rng)
    await bench.run(words)
    summary(dut, words, "screen and none decoded")


@cocotb.test()
async def test_erasures(dut):
    """ERASE_EN words with erased positions, with and without EXT_EN: CORRECTED counts
    the erased positions that d changes."""
    await start(dut)
    rng = seeded("erasures")
    numbers = Numbers(rng)
    # Under the erasure guard the fallback releases a word that the hard path
    # fails only while f <= n - k - 5
    words = [ok_word(rng, numbers, entry, ext_en=ext, erasures=rng.randint(1, min(5, profile_of(entry).nk - 5)),
                     name="erased")
             for entry in (RS40, RS60) for ext in (0, 1) for _ in range(scaled(2, 1))]
    words += [screened_word(rng, numbers, entry, ext_en=1, erasures=rng.randint(1, 3)) for entry in (RS40, RS60)]
    need(all(w.model.erased for w in words), "erased positions in every word")
    need(any(w.model.screened and any(w.model.winner.word[j] != w.model.positions.hard[j]
                                      for j in w.model.erased) for w in words),
         "a screened winner that also changes erased positions")
    bench = Bench(dut, rng)
    await bench.run(words)
    summary(dut, words, "erasures")


@cocotb.test()
async def test_recheck(dut):
    """Faults after the check that parity cannot see: two bits of one copy word inverted
    before the stream, and a list entry served wrong. The streamed word is then no
    codeword, so the word completes FAILED without the screened flag."""
    await start(dut)
    rng = seeded("recheck")
    numbers = Numbers(rng)
    words = []
    for ext in (0, 1):
        word = ok_word(rng, numbers, RS40, ext_en=ext, name="copy flipped")
        word.stream_flip = {rng.randrange(word.profile.n)}
        words.append(word)
        word = ok_word(rng, numbers, RS60, ext_en=ext, name="entry wrong")
        entries = word.lists[0]
        need(entries, "a winner that differs from h")
        entry = rng.randrange(len(entries))
        diff = entries[entry][1] ^ rng.randint(1, 255)
        word.wrong_entry = (0, entry, diff if diff else 1)
        words.append(word)
    for word in words:
        need(expected(word)["status"] == STATUS_FAILED, f"{word.describe()} fails the recheck")
    bench = Bench(dut, rng)
    await bench.run(words)
    summary(dut, words, "recheck")


@cocotb.test()
async def test_parity_restart(dut):
    """A parity flag in the selection and a parity error in the release check restart a
    word once; the restart carries the retried flag and the word released next time."""
    await start(dut)
    rng = seeded("restart")
    numbers = Numbers(rng)
    first = ok_word(rng, numbers, RS40, ext_en=1, name="select parity")
    first.select_parity = True
    second = ok_word(rng, numbers, RS60, ext_en=1, name="check parity")
    second.check_bad = {rng.randrange(second.profile.n)}
    third = screened_word(rng, numbers, RS40)
    third.check_bad = {rng.randrange(third.profile.n), rng.randrange(third.profile.n)}
    third.name = "check parity screened"
    words = [first, second, third]
    bench = Bench(dut, rng, restart_rate=0.4)
    await bench.run(words)
    for word in words:
        assert word.restarted is not None, f"{word.describe()}: not restarted"
        assert word.again.result is not None, f"{word.describe()}: no result after the restart"
    summary(dut, [w.again for w in words], "parity restart")


@cocotb.test()
async def test_parity_poison(dut):
    """A retried word with a parity flag in its selection or an error in the check
    completes FAILED, poisoned and retried, TP_FOUND 0, hard decisions and no
    extrinsic. An error in the stream poisons without a restart and the stream still
    sends every byte and symbol."""
    await start(dut)
    rng = seeded("poison")
    numbers = Numbers(rng)
    words = []
    word = ok_word(rng, numbers, RS40, ext_en=1, name="retried select parity")
    word.flags |= FLAG_RETRIED
    word.select_parity = True
    words.append(word)
    word = ok_word(rng, numbers, RS60, ext_en=1, name="retried check parity")
    word.flags |= FLAG_RETRIED
    word.check_bad = {rng.randrange(word.profile.n)}
    words.append(word)
    for ext in (0, 1):
        word = ok_word(rng, numbers, RS40, ext_en=ext, name="stream parity")
        word.stream_bad = {rng.randrange(word.profile.n), rng.randrange(word.profile.n)}
        words.append(word)
    word = screened_word(rng, numbers, RS60)
    word.stream_bad = {rng.randrange(word.profile.k)}
    word.name = "stream parity screened"
    words.append(word)
    bench = Bench(dut, rng)
    await bench.run(words)
    for word in words:
        assert word.restarted is None, f"{word.describe()}: restarted"
    summary(dut, words, "parity poison")


@cocotb.test()
async def test_back_pressure(dut):
    """A mix of outcomes with both streams, the result and the restart held up at random,
    independently of each other."""
    await start(dut)
    rng = seeded("pressure")
    numbers = Numbers(rng)
    words = []
    for _ in range(scaled(6, 3)):
        words.append(ok_word(rng, numbers, rng.choice((RS40, RS60, RS24)), ext_en=1))
        words.append(rich_word(rng, numbers, *rng.choice(RICH), ext_en=1))
        words.append(ok_word(rng, numbers, rng.choice((RS40, RS24)), ext_en=0))
    words.append(screened_word(rng, numbers, RS40, ext_en=1))
    word = ok_word(rng, numbers, RS24, ext_en=1, name="check parity")
    word.check_bad = {3}
    words.append(word)
    rng.shuffle(words)
    bench = Bench(dut, rng, dma_rate=0.5, ext_rate=0.3, done_rate=0.4, restart_rate=0.5)
    await bench.run(words)
    summary(dut, words, "back-pressure")


def flush_control(bench, word):
    """flush_abort from the word's chosen point until its result, then a clear."""
    if word is None or word.take is None:
        return
    if not bench.flush and word.result is None:
        if word.abort == "check" and bench.cycle >= word.take + word.abort_delay:
            bench.flush = True
        if word.abort == "stream" and word.bytes:
            bench.flush = True


def flush_end(bench):
    """Drop flush_abort once the aborted word's result is in and clear for a cycle."""
    if bench.flush and bench.finished and bench.finished[-1].abort and not bench.finished[-1].cleared:
        bench.finished[-1].cleared = True
        bench.flush = False
        bench.clear_due = True


@cocotb.test()
async def test_flush(dut):
    """flush_abort before the stream (the word completes ABORTED at once, without bytes)
    and during it (every byte and symbol, then ABORTED), with the clear that ends a flush,
    and a word released after it."""
    await start(dut)
    rng = seeded("flush")
    numbers = Numbers(rng)
    words = []
    for delay in (1, 5, 40):
        word = ok_word(rng, numbers, RS40, ext_en=1, name=f"flush in check +{delay}")
        word.abort, word.abort_delay = "check", delay
        words.append(word)
    for ext in (0, 1):
        word = ok_word(rng, numbers, RS60, ext_en=ext, name="flush in stream")
        word.abort = "stream"
        words.append(word)
    words.append(ok_word(rng, numbers, RS24, ext_en=1, name="after the flush"))
    for word in words:
        word.cleared = False

    def before(bench, stage):
        flush_end(bench)
        flush_control(bench, stage)

    bench = Bench(dut, rng, dma_rate=0.7, ext_rate=0.7)
    await bench.run(words, before=before)
    for word in words:
        if word.abort == "stream":
            assert word.stream_start is not None, f"{word.describe()}: stream never started"
    summary(dut, words, "flush")


@cocotb.test()
async def test_timing_rs255(dut):
    """RS(255,223) words with EXT_EN and no back-pressure: the cycles from the take to the
    result and to the bank's release, against the take interval of the fallback."""
    await start(dut)
    rng = seeded("timing")
    numbers = Numbers(rng)
    words = [ok_word(rng, numbers, RS255, ext_en=1, name="rs255") for _ in range(scaled(3, 2))]
    bench = Bench(dut, rng)
    await bench.run(words)
    hold = [word.finish - word.take for word in words]
    bank = [word.list_done[0] - word.take for word in words]
    entries = [sum(len(entries) for entries in word.lists) for word in words]
    dut._log.info(f"RS(255,223): take to result {hold} cycles, take to bank release {bank} cycles, "
                  f"list entries {entries}")
    assert max(hold) < TAKE_INTERVAL_MAX, f"release holds a word {max(hold)} cycles"
