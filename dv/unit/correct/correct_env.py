"""Cycle-level environment around tb_correct: word entry, solver hand-over,
retention store, output DMA, reorder buffer and escalation port models, and a
scoreboard that predicts every word's bytes and outcome from rs_ref and its
extrinsic symbols from the model."""

from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import rs_ref
from model import extrinsic as ext_model

CLOCK_NS = 10
# HARD_SLOTS, HARD_RING_N and HARD_RING of cbt_pkg
HARD_SLOTS = 8
HARD_RING_N = 8
HARD_RING = 128
RET_SLOTS = 22
ROB_DEPTH = 64

STATUS_OK, STATUS_FAILED = 0, 1
PATH_HARD, PATH_NONE = 0, 3
ESC_LOCATOR, ESC_RECHECK, ESC_SCREEN = 0, 1, 2

FLAG_BITS = {"screened": 0, "retried": 1, "poisoned": 2, "timeout": 3,
             "length_error": 4, "bus_error": 5, "combined": 6}


def flags_value(**flags):
    return sum(1 << FLAG_BITS[name] for name, on in flags.items() if on)


@dataclass
class Word:
    code: rs_ref.Code
    seq: int
    received: list
    magnitudes: list
    lam: list
    omega: list
    length: int
    syndromes: list
    injected: dict
    incomplete: bool = False
    poisoned: bool = False
    length_error: bool = False
    copies: int = 0
    max_list: int = 1
    tp_eta: int = 0
    hbuf_flips: tuple = ()
    # Flip one bit of the word's entry in the Chien stage's header RAM, counted
    # from bit 0, or from the top when negative. A flip that is once is undone
    # before the entry is read again.
    header_flip: int = None
    header_flip_once: bool = False
    ret_errors: tuple = ()
    ret_first_errors: tuple = ()
    ext_en: bool = False
    beta: int = 0
    erase_en: bool = False
    erase_max: int = 0
    hard_slot: int = None
    ring_base: int = None
    ret_slot: int = None
    # Filled by the environment
    thr: int = None
    entry_cycle: int = None
    kes_ready_cycle: int = None
    kes_cycle: int = None
    chien_cycle: int = None
    first_byte_cycle: int = None
    outcome_cycle: int = None
    data: list = field(default_factory=list)
    ext: list = field(default_factory=list)
    ext_cycles: list = field(default_factory=list)
    runs: int = 0
    early: list = field(default_factory=list)
    outcomes: list = field(default_factory=list)
    credits: list = field(default_factory=list)

    @property
    def rel(self):
        return [rs_ref.reliability(rs_ref.llrs_for(symbol, mags))
                for symbol, mags in zip(self.received, self.magnitudes)]

    @property
    def rob_idx(self):
        return self.seq % ROB_DEPTH

    @property
    def marks(self):
        """Erased positions as word entry marks them: ERASE_EN and eight zero LLRs."""
        if not self.erase_en:
            return []
        return [i for i, mags in enumerate(self.magnitudes) if not any(mags)]

    @property
    def erasures(self):
        return len(self.marks)

    @property
    def erase_limit(self):
        return self.erase_en and self.erasures > self.erase_max

    @property
    def llrs(self):
        return [rs_ref.llrs_for(symbol, mags)
                for symbol, mags in zip(self.received, self.magnitudes)]

    @property
    def retried(self):
        return bool(self.hbuf_flips)

    @property
    def parity_errors(self):
        """Parity errors the word meets: the first run's flip in the hard word
        buffer, then every one of the second run. The first run reads no LLR
        sums, so ret_first_errors never meet a read."""
        if not self.retried:
            return 0
        return 1 + len(self.ret_errors)


def build_word(code, rng, seq, errors=0, *, positions=None, low=1, high=128,
               error_magnitudes=None, scale=None, tamper=None, erased=(), zero_bits=None,
               **options):
    """A codeword with errors and lost symbols, its LLRs and the solver's
    outputs. An erased position gets eight zero LLRs, and a bit in zero_bits
    one zero LLR; either decides 0, as the channel's hard decision would."""
    message = [rng.randrange(256) for _ in range(code.k)]
    codeword = code.encode(message)
    if positions is None:
        free = [p for p in range(code.n) if p not in set(erased)]
        positions = rng.sample(free, errors)
    injected = {p: rng.randint(1, 255) for p in positions}
    received = list(codeword)
    for p, value in injected.items():
        received[p] ^= value
    magnitudes = [rs_ref.random_magnitudes(rng, low, high) for _ in range(code.n)]
    if error_magnitudes is not None:
        for p, mags in error_magnitudes.items():
            magnitudes[p] = list(mags)
    for p in erased:
        magnitudes[p] = [0] * rs_ref.SYM_W
        received[p] = 0
    for p, bits in (zero_bits or {}).items():
        for b in bits:
            magnitudes[p][b] = 0
            received[p] &= ~(1 << b)
    syndromes = code.syndromes(received)
    if scale is None:
        scale = rng.randint(1, 255)
    word = Word(code=code, seq=seq, received=received, magnitudes=magnitudes, lam=None,
                omega=None, length=None, syndromes=syndromes, injected=injected, **options)
    lam, omega, length = rs_ref.solver_outputs(code, syndromes, word.marks, scale)
    if tamper is not None:
        lam, omega, length = tamper(lam, omega, length)
    word.lam, word.omega, word.length = lam, omega, length
    word.codeword = codeword
    word.message = message
    return word


def decode(word):
    """(accepted, {stream index: value}) of the reference on the word's solver outputs."""
    return rs_ref.reference_decode(word.code, word.lam, word.omega, word.length, word.erasures,
                                   word.erase_en, word.erase_max)


def corrected_word(word):
    """The n symbols the stream sends on, with the corrections it applies."""
    accepted, errors = decode(word)
    fixes = {} if word.incomplete or not accepted else {i: v for i, v in errors.items() if v}
    out = list(word.received)
    for i, value in fixes.items():
        out[i] ^= value
    return out


def expected_ext(word):
    """n lists of eight extrinsic bytes, from the model with C = {d}."""
    values = ext_model.hard_extrinsic(word.llrs, corrected_word(word), word.beta)
    return [[int(v) & 0xFF for v in row] for row in values]


def expected(word):
    """(data bytes, outcome tuple) of a word under the unit's rules."""
    code = word.code
    accepted, errors = decode(word)
    fixes = {} if word.incomplete or not accepted else {i: v for i, v in errors.items() if v}
    out = list(word.received)
    for i, value in fixes.items():
        out[i] ^= value
    recheck_zero = not any(code.syndromes(out))
    rel = word.rel
    marks = set(word.marks)
    informative = [i for i in fixes if i not in marks]
    screen = bool(informative) and all(rel[i] >= word.thr for i in informative)
    f, limit = word.erasures, int(word.erase_limit)
    # Erasure guard: a word at f = n - k - 2 never escalates
    at_guard = word.erase_en and f >= 1 and f == code.nk - 2
    retried = word.retried
    poisoned = (word.poisoned or (retried and bool(word.ret_errors))
                or (word.header_flip is not None and not word.header_flip_once))
    flags = flags_value(combined=word.copies != 0,
                        length_error=word.length_error or word.incomplete,
                        retried=retried, poisoned=poisoned,
                        screened=screen and not word.incomplete and not poisoned)
    if word.incomplete:
        outcome = ("rob", STATUS_FAILED, PATH_NONE, flags, 0, f, limit)
    elif poisoned:
        outcome = ("rob", STATUS_FAILED, PATH_HARD, flags, 0, f, limit)
    elif accepted and recheck_zero and not screen:
        outcome = ("rob", STATUS_OK, PATH_HARD, flags, len(fixes), f, limit)
    elif (word.max_list >= 1 or word.tp_eta >= 1) and not limit and not at_guard:
        reason = ESC_LOCATOR if not accepted else (ESC_RECHECK if not recheck_zero else ESC_SCREEN)
        outcome = ("esc", reason, flags, len(fixes), f)
    else:
        outcome = ("rob", STATUS_FAILED, PATH_HARD, flags, 0, f, limit)
    return out[: code.k], outcome, accepted


class Env:
    def __init__(self, dut, rng, dma_ready_rate=1.0, esc_ready_rate=1.0, solver_delay=None,
                 ext_ready_rate=1.0, dma_last_stall=0, ext_last_stall=0):
        self.dut = dut
        self.rng = rng
        self.dma_ready_rate = dma_ready_rate
        self.ext_ready_rate = ext_ready_rate
        # Cycles each output keeps a word's last beat waiting before it takes it
        self.last_stall = {"dma": dma_last_stall, "ext": ext_last_stall}
        self.last_waited = {"dma": 0, "ext": 0}
        self.esc_ready_rate = esc_ready_rate
        self.solver_delay = solver_delay
        self.hold_kes = False
        self.cycle = 0
        self.thr = 255
        self.words = {}
        self.entry_queue = []
        self.kes_queue = []
        self.kes_word = None
        self.entry_word = None
        self.entry_index = 0
        self.free_slots = list(range(HARD_SLOTS))
        self.ring_free = HARD_RING
        self.ring_next = 0
        self.next_ret_slot = 0
        self.retention = {}
        self.ret_pending = None
        self.ret_reads = []
        self.flip_pending = []
        self.header_flip_pending = None
        self.header_unflip = None
        self.retry_active = {}
        self.chien_busy_word = None
        self.credit_cycles = []
        self.esc_waiting = None
        self.stats = {"parity_error": 0, "header_parity_error": 0, "word_escalated": 0,
                      "word_screened": 0}
        self.kes_wait_cycles = 0
        self.parity_events = []
        self.last_chien_valid = 0
        self.errors = []

    # Set-up

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for name in ("kes_valid", "hbuf_wr_en", "hbuf_wr_ring", "hbuf_wr_erased", "ret_rd_valid", "ret_rd_parity_error",
                     "dma_ready", "esc_ready", "ext_ready"):
            getattr(dut, name).value = 0
        dut.screen_thr.value = self.thr
        self.drive_word_fields(None)
        await Timer(3 * CLOCK_NS, unit="ns")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())

    def settings(self, thr=None):
        if thr is not None:
            self.thr = thr
            self.dut.screen_thr.value = thr

    def submit(self, word):
        word.thr = self.thr
        word.ret_slot = self.next_ret_slot
        self.next_ret_slot = (self.next_ret_slot + 1) % RET_SLOTS
        self.words[word.seq] = word
        self.entry_queue.append(word)

    async def drain(self, limit=20000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.idle():
                for _ in range(8):
                    await FallingEdge(self.dut.clk)
                return
        raise AssertionError(f"words still in flight after {limit} cycles")

    def idle(self):
        return (not self.entry_queue and self.entry_word is None and not self.kes_queue
                and self.kes_word is None
                and all(w.outcomes and w.credits for w in self.words.values()))

    # Drivers

    def drive_word_fields(self, word):
        dut = self.dut
        if word is None:
            dut.kes_locator.value = 0
            dut.kes_evaluator.value = 0
            dut.kes_length.value = 0
            dut.kes_erasures.value = 0
            dut.kes_syndromes.value = 0
            profile = {"poly": 0, "fcr": 0, "n": 0, "k": 0, "nk": 0, "t": 0,
                       "red": [0] * 7, "alpha_fcr": 0, "alpha_1mfcr": 0, "alpha_top": 0,
                       "roots": [0] * 32}
            max_list = tp_eta = tag = copies = length_error = incomplete = poisoned = 0
            ext_en = beta = erase_en = erase_max = 0
            seq = rob_idx = ret_slot = hard_slot = 0
        else:
            dut.kes_locator.value = rs_ref.pack(word.lam, 8)
            dut.kes_evaluator.value = rs_ref.pack(word.omega, 8)
            dut.kes_length.value = word.length
            dut.kes_erasures.value = word.erasures
            dut.kes_syndromes.value = rs_ref.pack(word.syndromes, 8)
            profile = word.code.profile()
            max_list, tag, copies = word.max_list, word.seq & 0xFFFF, word.copies
            tp_eta = word.tp_eta
            ext_en, beta = word.ext_en, word.beta
            erase_en, erase_max = word.erase_en, word.erase_max
            length_error, incomplete, poisoned = word.length_error, word.incomplete, word.poisoned
            seq, rob_idx, ret_slot, hard_slot = word.seq, word.rob_idx, word.ret_slot, word.hard_slot
        dut.prof_poly.value = profile["poly"]
        dut.prof_fcr.value = profile["fcr"]
        dut.prof_n.value = profile["n"]
        dut.prof_k.value = profile["k"]
        dut.prof_max_list.value = max_list
        dut.prof_tp_eta.value = tp_eta
        dut.prof_ext_en.value = int(ext_en)
        dut.prof_beta.value = beta
        dut.prof_erase_en.value = int(erase_en)
        dut.prof_erase_max.value = erase_max
        dut.prof_alpha_top.value = profile["alpha_top"]
        dut.prof_red.value = rs_ref.pack(profile["red"], 8)
        dut.prof_alpha_fcr.value = profile["alpha_fcr"]
        dut.prof_alpha_1mfcr.value = profile["alpha_1mfcr"]
        dut.prof_nk.value = profile["nk"]
        dut.prof_t.value = profile["t"]
        dut.prof_roots.value = rs_ref.pack(profile["roots"], 8)
        dut.word_tag.value = tag
        dut.word_copies.value = copies
        dut.word_length_error.value = int(length_error)
        dut.word_incomplete.value = int(incomplete)
        dut.word_poisoned.value = int(poisoned)
        dut.word_seq.value = seq
        dut.word_rob_idx.value = rob_idx
        dut.word_ret_slot.value = ret_slot
        dut.word_hard_slot.value = hard_slot

    def hbuf_mem(self, word, address):
        if word.ring_base is not None:
            return self.dut.u_correct.u_hard_buf.u_ring.mem[(word.ring_base + address) % HARD_RING]
        return self.dut.u_correct.u_hard_buf.g_bank[word.hard_slot].u_ram.mem[address]

    # One cycle, at the falling edge

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            try:
                self.step()
            except AssertionError as error:
                self.errors.append(f"cycle {self.cycle}: {error}")
            # A retention answer with an error stops the next read in the
            # same cycle, so the read is sampled once the inputs have settled
            await Timer(1, unit="ns")
            self.sample_ret_read()

    def step(self):
        dut = self.dut
        cycle = self.cycle

        # Parity flips, once entry's write of the address has landed
        for word, address in self.flip_pending:
            handle = self.hbuf_mem(word, address)
            handle.value = int(handle.value) ^ 1
        self.flip_pending = []

        # Header RAM flip, once the load has written the entry and before it
        # is read. A flip that is once goes in the cycle the first erroneous
        # read is seen, before the read again lands.
        if self.header_unflip is not None and self.header_read_error():
            address, mask = self.header_unflip
            handle = self.header_ram().mem[address]
            handle.value = int(handle.value) ^ mask
            self.header_unflip = None
        if self.header_flip_pending is not None:
            address, word = self.header_flip_pending
            handle = self.header_ram().mem[address]
            width = len(handle.value)
            bit = word.header_flip % width
            handle.value = int(handle.value) ^ (1 << bit)
            if word.header_flip_once:
                self.header_unflip = (address, 1 << bit)
            self.header_flip_pending = None

        # Outputs of the cycle
        kes_ready = int(dut.kes_ready.value)
        chien_valid = int(dut.chien_valid.value)
        chien_ready = int(dut.chien_ready.value)
        dma_valid = int(dut.dma_valid.value)
        ext_valid = int(dut.ext_valid.value)
        rob_valid = int(dut.rob_valid.value)
        esc_valid = int(dut.esc_valid.value)
        credit_valid = int(dut.credit_valid.value)
        ring_valid = int(dut.ring_valid.value)

        for name in self.stats:
            if hasattr(dut, "stat_" + name):
                self.stats[name] += int(getattr(dut, "stat_" + name).value)
        if int(dut.stat_parity_error.value):
            # The pulse trails the error by a cycle
            self.parity_events.append((cycle, self.last_chien_valid))
        self.last_chien_valid = chien_valid

        # Chien output
        if chien_valid and self.chien_busy_word is not None:
            word = self.chien_busy_word
            if word.chien_cycle is None:
                word.chien_cycle = cycle
            if chien_ready:
                self.chien_busy_word = None

        # Retention store answers one cycle after the read
        if self.ret_pending is not None:
            slot, address = self.ret_pending
            llrs = self.retention.get((slot, address))
            assert llrs is not None, f"retention read of unwritten slot {slot} address {address}"
            dut.ret_rd_valid.value = 1
            dut.ret_rd_data.value = rs_ref.pack(llrs, 8)
            word = self.retry_active.get(slot)
            error = False
            if word is not None:
                # Every word reads the store in its second run only
                assert word.hbuf_flips, f"retention read of word {word.seq} without a restart"
                error = word.runs == 1 and address in word.ret_errors
            dut.ret_rd_parity_error.value = int(error)
            self.ret_reads.append((slot, address))
        else:
            dut.ret_rd_valid.value = 0
            dut.ret_rd_parity_error.value = 0
        self.ret_pending = None

        # Output DMA
        ready = self.output_ready("dma", dma_valid and int(dut.dma_last.value), self.dma_ready_rate)
        dut.dma_ready.value = ready
        if dma_valid and ready:
            seq = int(dut.dma_seq.value)
            word = self.words.get(seq)
            assert word is not None, f"DMA byte for unknown sequence number {seq}"
            assert int(dut.dma_rob_idx.value) == word.rob_idx, f"DMA rob_idx of word {seq}"
            if word.first_byte_cycle is None:
                word.first_byte_cycle = cycle
            word.data.append((int(dut.dma_byte.value), int(dut.dma_last.value)))

        # Extrinsic output
        ready = self.output_ready("ext", ext_valid and int(dut.ext_last.value), self.ext_ready_rate)
        dut.ext_ready.value = ready
        if ext_valid and ready:
            seq = int(dut.ext_seq.value)
            word = self.words.get(seq)
            assert word is not None, f"extrinsic symbol for unknown sequence number {seq}"
            assert int(dut.ext_rob_idx.value) == word.rob_idx, f"extrinsic rob_idx of word {seq}"
            value = int(dut.ext_data.value)
            word.ext_cycles.append(cycle)
            word.ext.append(([(value >> (8 * b)) & 0xFF for b in range(8)],
                             int(dut.ext_last.value)))

        # Reorder buffer
        if rob_valid:
            rob_idx = int(dut.rob_rob_idx.value)
            matches = [w for w in self.words.values() if w.rob_idx == rob_idx and not w.outcomes
                       and w.kes_cycle is not None]
            assert matches, f"result for rob_idx {rob_idx} with no word waiting"
            word = min(matches, key=lambda w: w.seq)
            self.check_taken(word)
            word.outcome_cycle = cycle
            word.outcomes.append(("rob", int(dut.rob_status.value), int(dut.rob_path.value),
                                  int(dut.rob_flags.value), int(dut.rob_corrected.value),
                                  int(dut.rob_erasures.value), int(dut.rob_erase_limit.value)))
            word.rob_extra = (int(dut.rob_ret_slot.value), int(dut.rob_list_size.value),
                              int(dut.rob_passes.value))

        # Escalation port
        ready = int(self.rng.random() < self.esc_ready_rate)
        dut.esc_ready.value = ready
        if esc_valid:
            payload = (int(dut.esc_seq.value), int(dut.esc_reason.value), int(dut.esc_flags.value),
                       int(dut.esc_corrected.value), int(dut.esc_syndromes.value),
                       int(dut.esc_ret_slot.value), int(dut.esc_erasures.value),
                       int(dut.esc_max_list.value), int(dut.esc_tp_eta.value))
            if self.esc_waiting is not None:
                assert payload == self.esc_waiting, "escalation request changed while stalled"
            elif payload[0] in self.words:
                self.check_taken(self.words[payload[0]])
            self.esc_waiting = payload
            if ready:
                self.esc_waiting = None
                word = self.words.get(payload[0])
                assert word is not None, f"escalation of unknown sequence number {payload[0]}"
                word.outcome_cycle = cycle
                word.outcomes.append(("esc", payload[1], payload[2], payload[3], payload[6]))
                word.esc_extra = (payload[4], payload[5], payload[7], payload[8])
        else:
            assert self.esc_waiting is None, "escalation valid dropped before its handshake"

        # Credits
        if credit_valid:
            slot = int(dut.credit_slot.value)
            owners = [w for w in self.words.values() if w.hard_slot == slot and w.ring_base is None and not w.credits
                      and w.kes_cycle is not None]
            assert owners, f"credit for hard slot {slot} with no word holding it"
            word = min(owners, key=lambda w: w.seq)
            word.credits.append(cycle)
            self.credit_cycles.append(cycle)
            assert slot not in self.free_slots, f"hard slot {slot} returned twice"
            self.free_slots.append(slot)
            self.retry_active.pop(word.ret_slot, None)
        if ring_valid:
            assert not credit_valid, "hard slot and ring credits in one cycle"
            count = int(dut.ring_count.value)
            owners = [w for w in self.words.values() if w.ring_base is not None and not w.credits
                      and w.kes_cycle is not None]
            assert owners, f"ring credit of {count} entries with no word holding any"
            word = min(owners, key=lambda w: w.seq)
            assert count == word.code.n, f"ring credit of {count} entries for word {word.seq} of n {word.code.n}"
            word.credits.append(cycle)
            self.credit_cycles.append(cycle)
            self.ring_free += count
            assert self.ring_free <= HARD_RING, "ring entries returned twice"
            self.retry_active.pop(word.ret_slot, None)

        # Solver hand-over
        if self.kes_word is None and self.kes_queue and not self.hold_kes:
            if self.kes_queue[0].kes_ready_cycle <= cycle:
                self.kes_word = self.kes_queue.pop(0)
                self.drive_word_fields(self.kes_word)
        dut.kes_valid.value = int(self.kes_word is not None)
        if self.kes_word is not None:
            if kes_ready:
                if self.kes_word.header_flip is not None:
                    self.header_flip_pending = (int(dut.u_chien.header_load_ptr_q.value), self.kes_word)
                self.kes_word.kes_cycle = cycle
                self.chien_busy_word = self.kes_word
                self.kes_word = None
            else:
                self.kes_wait_cycles += 1

        # Word entry, one symbol per cycle
        # Words of n <= HARD_RING_N take ring entries in place of a hard slot
        head = self.entry_queue[0] if self.entry_queue else None
        if self.entry_word is None and head is not None:
            if head.code.n <= HARD_RING_N and self.ring_free >= head.code.n:
                self.entry_word = self.entry_queue.pop(0)
                self.entry_word.hard_slot = 0
                self.entry_word.ring_base = self.ring_next
                self.ring_next = (self.ring_next + head.code.n) % HARD_RING
                self.ring_free -= head.code.n
            elif head.code.n > HARD_RING_N and self.free_slots:
                self.entry_word = self.entry_queue.pop(0)
                self.entry_word.hard_slot = self.free_slots.pop(0)
        if self.entry_word is not None and self.entry_word.entry_cycle is None:
            self.entry_word.entry_cycle = cycle
            self.entry_index = 0
        if self.entry_word is not None:
            word = self.entry_word
            i = self.entry_index
            llrs = rs_ref.llrs_for(word.received[i], word.magnitudes[i])
            self.retention[(word.ret_slot, i)] = llrs
            dut.hbuf_wr_en.value = 1
            dut.hbuf_wr_ring.value = int(word.ring_base is not None)
            dut.hbuf_wr_slot.value = word.hard_slot
            dut.hbuf_wr_addr.value = i if word.ring_base is None else (word.ring_base + i) % HARD_RING
            dut.hbuf_wr_hard.value = word.received[i]
            dut.hbuf_wr_rel.value = rs_ref.reliability(llrs)
            dut.hbuf_wr_erased.value = int(word.erase_en and not any(llrs))
            self.entry_index += 1
            if self.entry_index == word.code.n:
                self.flip_pending = [(word, a) for a in word.hbuf_flips]
                delay = self.solver_delay if self.solver_delay is not None else word.code.nk + 4
                word.kes_ready_cycle = cycle + 1 + delay
                self.kes_queue.append(word)
                self.entry_word = None
        else:
            dut.hbuf_wr_en.value = 0

    def output_ready(self, output, last_valid, rate):
        """Ready of one output for the cycle. A last beat waits out the
        output's stall first, and the rate applies after that."""
        if last_valid and self.last_waited[output] < self.last_stall[output]:
            self.last_waited[output] += 1
            return 0
        ready = int(self.rng.random() < rate)
        if last_valid and ready:
            self.last_waited[output] = 0
        return ready

    def sample_ret_read(self):
        dut = self.dut
        if not int(dut.ret_rd_en.value):
            return
        slot = int(dut.ret_rd_slot.value)
        address = int(dut.ret_rd_addr.value)
        self.ret_pending = (slot, address)
        self.retry_active.setdefault(slot, self.ret_owner(slot))
        word = self.retry_active[slot]
        if word is not None and address == 0:
            word.runs += 1

    def header_ram(self):
        chien = self.dut.u_chien
        if hasattr(chien, "g_shape_ram"):
            return chien.g_shape_ram.u_header_ram
        return chien.u_header_ram

    def header_read_error(self):
        chien = self.dut.u_chien
        if hasattr(chien, "header_error"):
            return int(chien.header_error.value) == 1
        return int(chien.header_read_q.value) == 1

    def check_taken(self, word):
        """An outcome may only follow its word's last data byte and last extrinsic symbol."""
        if len(word.data) < word.code.k or (word.ext_en and len(word.ext) < word.code.n):
            word.early.append((self.cycle, len(word.data), len(word.ext)))

    def ret_owner(self, slot):
        owners = [w for w in self.words.values() if w.ret_slot == slot and not w.credits
                  and w.kes_cycle is not None]
        return min(owners, key=lambda w: w.seq) if owners else None

    # Checks

    def check(self, words=None):
        """Every word: its bytes, one outcome, one credit; returns a list of faults."""
        faults = list(self.errors)
        for word in (words if words is not None else self.words.values()):
            data, outcome, _ = expected(word)
            name = (f"word {word.seq} (n={word.code.n}, k={word.code.k}, {len(word.injected)} errors, "
                    f"{word.erasures} erasures)")
            got = [b for b, _ in word.data]
            lasts = [last for _, last in word.data]
            if got != data:
                bad = [i for i, (a, b) in enumerate(zip(got, data)) if a != b][:5]
                faults.append(f"{name}: {len(got)} bytes, expected {len(data)}, first differences at {bad}")
            if lasts != [0] * (len(data) - 1) + [1]:
                faults.append(f"{name}: last flag not on byte k-1 only")
            if len(word.outcomes) != 1:
                faults.append(f"{name}: {len(word.outcomes)} outcomes {word.outcomes}, expected {outcome}")
            elif word.outcomes[0] != outcome:
                faults.append(f"{name}: outcome {word.outcomes[0]}, expected {outcome}")
            elif outcome[0] == "rob" and word.rob_extra != (word.ret_slot, 0, 0):
                faults.append(f"{name}: result ret_slot, list_size, passes {word.rob_extra}")
            elif outcome[0] == "esc" and word.esc_extra != (rs_ref.pack(word.syndromes, 8), word.ret_slot,
                                                            word.max_list, word.tp_eta):
                faults.append(f"{name}: escalation syndromes, ret_slot, MAX_LIST or TP_ETA differ")
            if len(word.credits) != 1:
                faults.append(f"{name}: {len(word.credits)} credit returns")
            if word.early:
                faults.append(f"{name}: outcome before its last byte or symbol was taken "
                              f"(cycle, bytes, symbols) {word.early[0]}")
            faults.extend(self.check_ext(word, name))
        return faults

    def check_ext(self, word, name):
        if not word.ext_en:
            return [f"{name}: {len(word.ext)} extrinsic symbols without EXT_EN"] if word.ext else []
        faults = []
        want = expected_ext(word)
        got = [symbol for symbol, _ in word.ext]
        lasts = [last for _, last in word.ext]
        if got != want:
            bad = [j for j, (a, b) in enumerate(zip(got, want)) if a != b][:5]
            faults.append(f"{name}: {len(got)} extrinsic symbols, expected {len(want)}, "
                          f"first differences at {bad}")
        if lasts != [0] * (len(want) - 1) + [1]:
            faults.append(f"{name}: extrinsic last flag not on symbol n-1 only")
        return faults
