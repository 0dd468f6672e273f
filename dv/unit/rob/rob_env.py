"""Environment for the reorder buffer and output DMA: drivers, an AXI write subordinate, a consumer and the reference."""

import bisect
import heapq
import random
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10
# Sources: 0 the correction stream, 1 and 2 the soft engines, 3 the test-pattern fallback
NUM_SRC = 4
FALLBACK_SOURCE = 3
ROB_DEPTH = 64
SEQ_MASK = (1 << 32) - 1
SLOT_BYTES = 256
RECORD_BYTES = 16
BEAT_BYTES = 16
MAX_K = 253
N_MAX = 255
EXT_SLOT_BYTES = 2048
EXT_CHUNK_BYTES = 128
EXT_CHUNK_SYMS = 16
EXT_SYM_BYTES = 8
W_BUFFER_BEATS = 4

OK, FAILED, ABORTED = 0, 1, 2
PATH_HARD, PATH_SOFT, PATH_BYPASS, PATH_NONE = 0, 1, 2, 3
RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3

# Event outputs, counted every cycle
PULSES = ("word_ok", "word_failed", "word_aborted", "irq_record", "irq_failed", "irq_dma_error",
          "parity_error")

# Fields of the testbench's tb_status, bit 0 first: what the bench samples every cycle
STATUS_WIDTHS = [(name, 1) for name in PULSES] + [
    ("src_dma_ready", NUM_SRC), ("src_ext_ready", NUM_SRC), ("rob_entry_alloc_ready", 1),
    ("m_axi_awvalid", 1), ("m_axi_wvalid", 1), ("m_axi_bready", 1), ("dma_halted", 1),
    ("prod_idx", 32)]


def status_fields(value):
    out = {}
    for name, width in STATUS_WIDTHS:
        out[name] = value & ((1 << width) - 1)
        value >>= width
    return out

# Record flag bits as the specification numbers them from bit 64
FLAG_SCREENED = 1 << 0
FLAG_RETRIED = 1 << 1
FLAG_POISONED = 1 << 2
FLAG_TIMEOUT = 1 << 3
FLAG_LENGTH_ERROR = 1 << 4
FLAG_BUS_ERROR = 1 << 5
FLAG_COMBINED = 1 << 6

SLOT_BASE = 0x0000_0012_3400_0000
RING_BASE = 0x0000_0034_5600_0000
EXT_BASE = 0x0000_0056_7800_0000


class CheckError(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise CheckError(message)


@dataclass
class Result:
    status: int
    path: int
    flags: int = 0
    corrected: int = 0
    list_size: int = 0
    passes: int = 0
    erasures: int = 0
    erase_limit: int = 0
    tp_route: int = 0
    tp_found: int = 0


@dataclass
class Word:
    number: int
    tag: int
    cw_index: int
    profile: int
    k: int
    entry_flags: int
    copies: int = 1
    ext_en: bool = False
    n: int = 0
    hard_data: bytes = None
    soft_data: bytes = None
    hard_ext: list = None
    soft_ext: list = None
    soft_source: int = 1
    # Words whose soft sources start their release in one cycle
    release_group: list = None
    result_port: str = "hard"
    result: Result = None
    seq: int = None
    # Filled in as the word runs
    writes: list = field(default_factory=list)
    bursts_issued: int = 0
    bursts_answered: int = 0
    ext_writes: list = field(default_factory=list)
    ext_bursts_issued: int = 0
    ext_bursts_answered: int = 0
    parts_left: int = 0
    bus_error: bool = False
    poisoned: bool = False
    record_written: bool = False
    consumed: bool = False
    write_cycles: list = field(default_factory=list)
    record_issued: bool = False
    result_sent: bool = False
    flush_aborted: bool = False
    hold_result: bool = False
    hard_done: bool = False


def aborted(word):
    """ABORTED by a flush or by its result, unless a data write failed on the bus."""
    return (word.flush_aborted or word.result.status == ABORTED) and not word.bus_error


def expected_record(word):
    """The 16-byte record the specification asks for, as an integer (byte 0 in bits 7:0)."""
    if aborted(word):
        value = word.seq & SEQ_MASK
        value |= word.tag << 32
        value |= word.cw_index << 48
        value |= word.profile << 52
        value |= word.copies << 60
        value |= ABORTED << 56
        value |= PATH_NONE << 58
        value |= word.k << 88
        return value
    failed = word.bus_error or word.poisoned
    status = FAILED if failed else word.result.status
    flags = word.entry_flags | word.result.flags
    if word.bus_error:
        flags |= FLAG_BUS_ERROR
    if word.poisoned:
        flags |= FLAG_POISONED
    corrected = word.result.corrected if status == OK else 0
    value = word.seq & SEQ_MASK
    value |= word.tag << 32
    value |= word.cw_index << 48
    value |= word.profile << 52
    value |= word.copies << 60
    value |= status << 56
    value |= word.result.path << 58
    value |= flags << 64
    value |= corrected << 72
    value |= word.result.list_size << 80
    value |= word.result.passes << 84
    value |= word.k << 88
    if status == OK and word.ext_en:
        value |= 1 << 71
    # A word that a flush or its result aborted has no erasure count, even when a
    # bus error then makes it FAILED
    if not word.flush_aborted and word.result.status != ABORTED:
        value |= word.result.erasures << 96
        value |= word.result.erase_limit << 104
        value |= word.result.tp_route << 105
        value |= word.result.tp_found << 107
    return value


def ext_chunks(count):
    return (count + EXT_CHUNK_SYMS - 1) // EXT_CHUNK_SYMS


def record_status(word):
    if aborted(word):
        return ABORTED
    return FAILED if (word.bus_error or word.poisoned) else word.result.status


def random_k(rng):
    if rng.random() < 0.3:
        return rng.choice([1, 2, 15, 16, 17, 31, 32, 33, 64, 127, 128, 223, 239, 240, 241, 253])
    return rng.randint(1, MAX_K)


def random_symbols(rng, n):
    return [rng.getrandbits(64) for _ in range(n)]


def add_extrinsic(rng, word, n=None):
    """Extrinsic for every path that writes it: the hard path whenever it writes data, an engine only
    for a word it releases OK."""
    word.ext_en = True
    word.n = n if n is not None else min(N_MAX, word.k + rng.choice([1, 2, 2, 4, 8, 16, 32]))
    if word.hard_data is not None:
        word.hard_ext = random_symbols(rng, word.n)
    if word.soft_data is not None and word.result.status == OK:
        word.soft_ext = random_symbols(rng, word.n)
    return word


def make_word(rng, number, soft_rate=0.25, aborted_rate=0.05, k=None, ext_rate=0.0):
    """A word with random fields, data and outcome."""
    k = k if k is not None else random_k(rng)
    entry_flags = 0
    if rng.random() < 0.1:
        entry_flags |= rng.choice([FLAG_LENGTH_ERROR, FLAG_COMBINED, FLAG_RETRIED])
    word = Word(number=number, tag=rng.getrandbits(16), cw_index=rng.getrandbits(3),
                profile=rng.getrandbits(4), k=k, entry_flags=entry_flags,
                copies=rng.randint(1, 4))
    # Erasure fields come from their own generator, so the rest of the word and the
    # traffic keep the sequence they had before these fields existed
    side = random.Random((word.tag << 8) ^ number)
    roll = rng.random()
    if roll < aborted_rate:
        # A word ended by a flush, with or without data
        if rng.random() < 0.5:
            word.hard_data = bytes(rng.getrandbits(8) for _ in range(k))
        word.result = Result(ABORTED, PATH_NONE, erasures=side.choice([0, 0, side.randint(1, 255)]))
        word.result_port = rng.choice(["hard", "soft"])
    elif roll < aborted_rate + soft_rate:
        word.hard_data = bytes(rng.getrandbits(8) for _ in range(k))
        word.soft_data = bytes(rng.getrandbits(8) for _ in range(k))
        word.soft_source = 1 if rng.random() < 0.8 else 2
        ok = rng.random() < 0.7
        word.result = Result(OK if ok else FAILED, PATH_SOFT,
                             flags=(FLAG_SCREENED if rng.random() < 0.3 else 0)
                             | (FLAG_TIMEOUT if (not ok and rng.random() < 0.3) else 0),
                             corrected=rng.randint(1, 40), list_size=rng.randint(1, 4),
                             passes=rng.randint(1, 15),
                             erasures=side.choice([0, 0, side.randint(1, 30)]))
        if side.random() < 0.3:
            # Only the fallback produces a result with a route, so it sends the word's data
            word.result.tp_route = side.randint(1, 3)
            word.result.tp_found = side.randint(0, 16)
            word.soft_source = FALLBACK_SOURCE
        word.result_port = "soft"
    else:
        word.hard_data = bytes(rng.getrandbits(8) for _ in range(k))
        ok = rng.random() < 0.8
        erasures = side.choice([0, 0, side.randint(1, 30), side.randint(1, 255)])
        limit = int(not ok and erasures > 0 and side.random() < 0.5)
        screened = not ok and rng.random() < 0.5 and not limit
        corrected = rng.randint(0, 16)
        word.result = Result(OK if ok else FAILED, PATH_HARD,
                             flags=FLAG_SCREENED if screened else 0,
                             corrected=0 if limit else corrected,
                             erasures=erasures, erase_limit=limit)
        word.result_port = "hard"
    if rng.random() < ext_rate:
        add_extrinsic(rng, word)
    return word


class Port:
    """A DUT signal with its last written value cached, so unchanged values are not written again."""

    def __init__(self, handle, value=0):
        self.handle = handle
        self.last = None
        self.set(value)

    def set(self, value):
        if value != self.last:
            self.handle.value = value
            self.last = value


class Env:
    def __init__(self, dut, seed, ring_log2=6, log=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = log or dut._log
        self.ring_log2 = ring_log2
        self.cycle = 0
        self.events = []
        self.event_order = 0

        # Words by number and by sequence number
        self.words = []
        self.by_seq = {}
        self.to_allocate = []
        self.next_seq = 0

        # Knobs
        self.alloc_rate = 0.5
        self.src_rate = [0.9, 0.7, 0.7, 0.8]
        self.ext_src_rate = [0.9, 0.7, 0.7, 0.8]
        self.ext_rate = 0.4
        self.result_delay = (1, 30)
        self.soft_delay = (1, 200)
        self.hard_delay = (0, 40)
        self.aw_ready_rate = 0.8
        self.w_ready_rate = 0.8
        self.b_delay = (0, 12)
        self.b_valid_rate = 0.8
        self.aw_stall_until = 0
        self.w_stall_until = 0
        self.b_stall_until = 0
        self.consumer_enabled = True
        self.consumer_rate = 0.5
        self.error_rule = None

        # Signals
        self.alloc_valid = Port(dut.entry_rob_alloc_valid)
        self.alloc_tag = Port(dut.entry_rob_tag)
        self.alloc_cw = Port(dut.entry_rob_cw_index)
        self.alloc_profile = Port(dut.entry_rob_profile)
        self.alloc_k = Port(dut.entry_rob_k)
        self.alloc_flags = Port(dut.entry_rob_flags)
        self.alloc_copies = Port(dut.entry_rob_copies)
        # Low unless a test sets it, and allocation then ignores the DMA's entry window
        self.entry_window_en = Port(dut.entry_window_en)
        self.result_ports = {}
        for name in ("hard", "soft"):
            self.result_ports[name] = {
                "valid": Port(getattr(dut, f"{name}_rob_valid")),
                "idx": Port(getattr(dut, f"{name}_rob_idx")),
                "status": Port(getattr(dut, f"{name}_rob_status")),
                "path": Port(getattr(dut, f"{name}_rob_path")),
                "flags": Port(getattr(dut, f"{name}_rob_flags")),
                "corrected": Port(getattr(dut, f"{name}_rob_corrected")),
                "list_size": Port(getattr(dut, f"{name}_rob_list_size")),
                "passes": Port(getattr(dut, f"{name}_rob_passes")),
                "erasures": Port(getattr(dut, f"{name}_rob_erasures")),
                "erase_limit": Port(getattr(dut, f"{name}_rob_erase_limit")),
                "tp_route": Port(getattr(dut, f"{name}_rob_tp_route")),
                "tp_found": Port(getattr(dut, f"{name}_rob_tp_found")),
            }
        self.src_valid = Port(dut.src_dma_valid)
        self.src_byte = Port(dut.src_dma_byte)
        self.src_last = Port(dut.src_dma_last)
        self.src_seq = Port(dut.src_dma_seq)
        self.src_rob_idx = Port(dut.src_dma_rob_idx)
        self.ext_valid = Port(dut.src_ext_valid)
        self.ext_data = Port(dut.src_ext_data)
        self.ext_last = Port(dut.src_ext_last)
        self.ext_seq = Port(dut.src_ext_seq)
        self.ext_rob_idx = Port(dut.src_ext_rob_idx)
        self.entry_ext_en = Port(dut.entry_rob_ext_en)
        self.ext_base = Port(dut.ext_base, EXT_BASE)
        self.slot_base = Port(dut.slot_base, SLOT_BASE)
        self.ring_base = Port(dut.ring_base, RING_BASE)
        self.ring_log2_port = Port(dut.ring_log2, ring_log2)
        self.cons_port = Port(dut.cons_idx)
        self.flush_restart = Port(dut.flush_restart)
        self.flush_mark = Port(dut.flush_mark)
        self.flush_active = Port(dut.flush_active)
        self.flushing = False
        self.mark_pending = False
        self.aw_ready = Port(dut.m_axi_awready)
        self.w_ready = Port(dut.m_axi_wready)
        self.b_valid = Port(dut.m_axi_bvalid)
        self.b_resp = Port(dut.m_axi_bresp)
        self.b_id = Port(dut.m_axi_bid)
        self.status_port = dut.tb_status

        # Sources: queue of (word, data, kind); current item and byte position
        self.src_queue = [[] for _ in range(NUM_SRC)]
        self.src_item = [None] * NUM_SRC
        self.src_pos = [0] * NUM_SRC
        self.src_driving = [False] * NUM_SRC
        self.ext_queue = [[] for _ in range(NUM_SRC)]
        self.ext_item = [None] * NUM_SRC
        self.ext_pos = [0] * NUM_SRC
        self.ext_driving = [False] * NUM_SRC
        self.ext_stalls = [0] * NUM_SRC
        self.ext_taken = [0] * NUM_SRC
        self.src_stalls = [0] * NUM_SRC

        # Production order of data words and extrinsic chunks, as the bursts must follow it
        self.data_order = []
        self.data_issued = 0
        self.chunk_order = []
        self.chunks_issued = 0
        self.ext_beat_cycles = []
        self.aw_log = []
        self.data_wait = []

        # Results waiting, per port: heap of (cycle, order, word)
        self.result_heap = {"hard": [], "soft": []}
        self.result_driven = {"hard": None, "soft": None}

        # AXI subordinate
        self.memory = {}
        self.aw_queue = []
        self.w_bursts = []
        self.w_current = []
        self.w_current_cycles = []
        self.b_queue = []
        self.b_driving = None
        self.outstanding = 0
        self.max_outstanding = 0

        # Consumer and checks
        self.cons = 0
        self.consumed = 0
        self.next_record_aw_seq = 0
        self.records_answered = 0
        self.counts = dict.fromkeys(PULSES, 0)
        self.error_at_seq = None
        self.halted_seen = False
        self.aw_after_halt = 0
        self.latencies = []

    # ------------------------------------------------------------------
    # Set-up

    @property
    def ring_size(self):
        return 1 << self.ring_log2

    def restart_records(self, seq):
        """Records are offered again from seq on, after a halted output restarts."""
        self.next_record_aw_seq = seq
        for word in self.words:
            if word.seq is not None and ((word.seq - seq) & SEQ_MASK) < (1 << 31):
                word.record_issued = False

    async def reset(self, start_clock=True):
        dut = self.dut
        if start_clock:
            Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()
        dut.rst_n.value = 0
        for name in ("hard", "soft"):
            for port in self.result_ports[name].values():
                port.set(0)
        await Timer(3 * CLOCK_NS, unit="ns")
        await FallingEdge(dut.clk)
        check(int(dut.m_axi_awvalid.value) == 0, "awvalid high in reset")
        check(int(dut.m_axi_wvalid.value) == 0, "wvalid high in reset")
        check(int(dut.m_axi_bready.value) == 0, "bready high in reset")
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def add_words(self, count, **kwargs):
        kwargs.setdefault("ext_rate", self.ext_rate)
        for _ in range(count):
            word = make_word(self.rng, len(self.words), **kwargs)
            self.words.append(word)
            self.to_allocate.append(word)

    def add_word(self, word):
        word.number = len(self.words)
        self.words.append(word)
        self.to_allocate.append(word)
        return word

    def mark_flush(self):
        """Called in the drive phase of the mark cycle: every word without a result seen before this
        cycle completes ABORTED. A result driven in this very cycle loses to the mark."""
        for word in self.words:
            if word.seq is not None and not word.result_sent:
                word.flush_aborted = True
        driven = [w for w in self.result_driven.values() if w is not None]
        for word in driven:
            word.flush_aborted = True

    def schedule(self, delay, action):
        self.event_order += 1
        heapq.heappush(self.events, (self.cycle + delay, self.event_order, action))

    # ------------------------------------------------------------------
    # Main loop

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        while self.events and self.events[0][0] <= self.cycle:
            _, _, action = heapq.heappop(self.events)
            action()
        self.drive()
        await Timer(1, unit="ns")
        self.sample()

    async def run(self, cycles=None, until=None, limit=400000):
        start = self.cycle
        while True:
            if cycles is not None and self.cycle - start >= cycles:
                return
            if until is not None and until():
                return
            check(self.cycle - start < limit, f"no progress after {limit} cycles")
            await self.step()

    def all_done(self):
        return (not self.to_allocate and self.consumed == len(self.words)
                and not self.aw_queue and not self.b_queue and self.b_driving is None)

    async def run_to_end(self, limit=400000):
        await self.run(until=self.all_done, limit=limit)
        await self.run(cycles=20)
        self.final_checks()

    # ------------------------------------------------------------------
    # Drive phase, just after the falling edge

    def offer_allocation(self, word):
        self.alloc_valid.set(1)
        self.alloc_tag.set(word.tag)
        self.alloc_cw.set(word.cw_index)
        self.alloc_profile.set(word.profile)
        self.alloc_k.set(word.k)
        self.alloc_flags.set(word.entry_flags)
        self.alloc_copies.set(word.copies)
        self.entry_ext_en.set(int(word.ext_en))

    def drive(self):
        rng = self.rng

        # Allocation
        if self.to_allocate and rng.random() < self.alloc_rate:
            self.offer_allocation(self.to_allocate[0])
        else:
            self.alloc_valid.set(0)

        # Sources; valid stays up until the byte is taken
        for s in range(NUM_SRC):
            if self.src_item[s] is None and self.src_queue[s]:
                self.src_item[s] = self.src_queue[s].pop(0)
                self.src_pos[s] = 0
            if self.src_item[s] is not None and (self.src_driving[s] or rng.random() < self.src_rate[s]):
                self.src_driving[s] = True
            else:
                self.src_driving[s] = False
        valid = byte = last = seq = idx = 0
        for s in range(NUM_SRC):
            if self.src_driving[s]:
                word, data, _ = self.src_item[s]
                pos = self.src_pos[s]
                valid |= 1 << s
                byte |= data[pos] << (8 * s)
                last |= (1 if pos == len(data) - 1 else 0) << s
                seq |= word.seq << (32 * s)
                idx |= (word.seq % ROB_DEPTH) << (6 * s)
        self.src_valid.set(valid)
        if valid:
            self.src_byte.set(byte)
            self.src_last.set(last)
            self.src_seq.set(seq)
            self.src_rob_idx.set(idx)

        # Extrinsic sources, as the data sources
        for s in range(NUM_SRC):
            if self.ext_item[s] is None and self.ext_queue[s]:
                self.ext_item[s] = self.ext_queue[s].pop(0)
                self.ext_pos[s] = 0
            self.ext_driving[s] = self.ext_item[s] is not None and (
                self.ext_driving[s] or rng.random() < self.ext_src_rate[s])
        valid = data = last = seq = idx = 0
        for s in range(NUM_SRC):
            if self.ext_driving[s]:
                word, symbols, _, _ = self.ext_item[s]
                pos = self.ext_pos[s]
                valid |= 1 << s
                data |= symbols[pos] << (64 * s)
                last |= (1 if pos == len(symbols) - 1 else 0) << s
                seq |= word.seq << (32 * s)
                idx |= (word.seq % ROB_DEPTH) << (6 * s)
        self.ext_valid.set(valid)
        if valid:
            self.ext_data.set(data)
            self.ext_last.set(last)
            self.ext_seq.set(seq)
            self.ext_rob_idx.set(idx)

        # Results, one-cycle pulses
        for name, heap in self.result_heap.items():
            ports = self.result_ports[name]
            if heap and heap[0][0] <= self.cycle:
                _, _, word = heapq.heappop(heap)
                result = word.result
                ports["valid"].set(1)
                ports["idx"].set(word.seq % ROB_DEPTH)
                ports["status"].set(result.status)
                ports["path"].set(result.path)
                ports["flags"].set(result.flags)
                ports["corrected"].set(result.corrected)
                ports["list_size"].set(result.list_size)
                ports["passes"].set(result.passes)
                ports["erasures"].set(result.erasures)
                ports["erase_limit"].set(result.erase_limit)
                ports["tp_route"].set(result.tp_route)
                ports["tp_found"].set(result.tp_found)
                word.result_sent = True
                self.result_driven[name] = word
            else:
                ports["valid"].set(0)
                self.result_driven[name] = None

        # AXI subordinate
        self.aw_ready.set(int(self.cycle >= self.aw_stall_until and rng.random() < self.aw_ready_rate))
        self.w_ready.set(int(self.cycle >= self.w_stall_until and rng.random() < self.w_ready_rate))
        if self.b_driving is None and self.b_queue and self.b_queue[0][0] <= self.cycle \
                and self.cycle >= self.b_stall_until and rng.random() < self.b_valid_rate:
            self.b_driving = self.b_queue.pop(0)
        if self.b_driving is not None:
            self.b_valid.set(1)
            self.b_resp.set(self.b_driving[1])
        else:
            self.b_valid.set(0)

        self.cons_port.set(self.cons)

        # Flush level and the one-cycle mark at its start
        self.flush_active.set(int(self.flushing))
        if self.mark_pending:
            self.mark_flush()
            self.mark_pending = False
            self.flush_mark.set(1)
        else:
            self.flush_mark.set(0)

    # ------------------------------------------------------------------
    # Sample phase: what is seen here is taken at the next rising edge

    def sample(self):
        dut = self.dut
        # One read for every signal sampled each cycle
        status = status_fields(int(self.status_port.value))

        # Allocation
        if self.alloc_valid.last and status["rob_entry_alloc_ready"]:
            word = self.to_allocate.pop(0)
            seq = int(dut.rob_entry_seq.value)
            check(seq == self.next_seq, f"allocation gave seq {seq}, expected {self.next_seq}")
            check(int(dut.rob_entry_idx.value) == seq % ROB_DEPTH, "entry index is not seq mod 64")
            word.seq = seq
            word.flush_aborted = self.flushing
            self.by_seq[seq] = word
            self.next_seq = (seq + 1) & SEQ_MASK
            self.start_word(word)

        # Sources
        ready = status["src_dma_ready"]
        for s in range(NUM_SRC):
            if self.src_driving[s] and not (ready >> s) & 1:
                self.src_stalls[s] += 1
            if self.src_driving[s] and (ready >> s) & 1:
                word, data, kind = self.src_item[s]
                self.src_pos[s] += 1
                self.src_driving[s] = False
                if self.src_pos[s] == len(data):
                    self.src_item[s] = None
                    word.writes.append(data)
                    word.write_cycles.append(self.cycle)
                    self.data_order.append((word, len(word.writes) - 1))
                    self.part_done(word, kind)
        ready = status["src_ext_ready"]
        for s in range(NUM_SRC):
            if self.ext_driving[s] and not (ready >> s) & 1:
                self.ext_stalls[s] += 1
            if self.ext_driving[s] and (ready >> s) & 1:
                word, symbols, kind, write = self.ext_item[s]
                pos = self.ext_pos[s]
                self.ext_pos[s] += 1
                self.ext_taken[s] += 1
                self.ext_driving[s] = False
                if pos % EXT_CHUNK_SYMS == EXT_CHUNK_SYMS - 1 or pos == len(symbols) - 1:
                    self.chunk_order.append((word, write, pos // EXT_CHUNK_SYMS))
                if pos == len(symbols) - 1:
                    self.ext_item[s] = None
                    self.part_done(word, kind)

        # Event pulses
        for name in PULSES:
            self.counts[name] += status[name]

        # AXI channels
        self.sample_axi(status)

        # Consumer
        prod = status["prod_idx"]
        if status["dma_halted"]:
            self.halted_seen = True
        if self.consumer_enabled and ((prod - self.cons) & SEQ_MASK) != 0 \
                and ((prod - self.cons) & SEQ_MASK) < (1 << 31) and self.rng.random() < self.consumer_rate:
            self.consume(self.cons)
            self.cons = (self.cons + 1) & SEQ_MASK

    # ------------------------------------------------------------------
    # Life of a word

    def start_stage(self, word, kind):
        """A source sends the word's data and, for an extrinsic word, its extrinsic beside it."""
        source = 0 if kind == "hard" else word.soft_source
        data = word.hard_data if kind == "hard" else word.soft_data
        symbols = word.hard_ext if kind == "hard" else word.soft_ext
        word.parts_left = 1
        self.src_queue[source].append((word, data, kind))
        if symbols is not None:
            word.parts_left += 1
            word.ext_writes.append(symbols)
            self.ext_queue[source].append((word, symbols, kind, len(word.ext_writes) - 1))

    def start_word(self, word):
        if word.hard_data is not None:
            self.schedule(self.rng.randint(*self.hard_delay), lambda: self.start_stage(word, "hard"))
        elif word.soft_data is not None:
            self.schedule(self.rng.randint(*self.soft_delay), lambda: self.start_stage(word, "soft"))
        else:
            self.schedule(self.rng.randint(*self.result_delay), lambda: self.send_result(word))

    def part_done(self, word, kind):
        word.parts_left -= 1
        if word.parts_left == 0:
            self.data_done(word, kind)

    def data_done(self, word, kind):
        if kind == "hard" and word.soft_data is not None and word.release_group is not None:
            # The group's soft stages start together once every member's hard part is done
            word.hard_done = True
            group = word.release_group
            if all(member.hard_done for member in group):
                delay = self.rng.randint(*self.soft_delay)
                for member in group:
                    self.schedule(delay, lambda member=member: self.start_stage(member, "soft"))
        elif kind == "hard" and word.soft_data is not None:
            self.schedule(self.rng.randint(*self.soft_delay), lambda: self.start_stage(word, "soft"))
        elif word.hold_result:
            pass
        else:
            self.schedule(self.rng.randint(*self.result_delay), lambda: self.send_result(word))

    def send_result(self, word):
        self.event_order += 1
        heapq.heappush(self.result_heap[word.result_port], (self.cycle, self.event_order, word))

    # ------------------------------------------------------------------
    # AXI write subordinate and bus checks

    def sample_axi(self, status):
        dut = self.dut
        if self.aw_ready.last and status["m_axi_awvalid"]:
            self.accept_aw()
        if self.w_ready.last and status["m_axi_wvalid"]:
            data = int(dut.m_axi_wdata.value)
            strb = int(dut.m_axi_wstrb.value)
            last = int(dut.m_axi_wlast.value)
            self.w_current.append((data, strb))
            self.w_current_cycles.append(self.cycle)
            if last:
                self.w_bursts.append((self.w_current, self.w_current_cycles))
                self.w_current = []
                self.w_current_cycles = []
            check(len(self.w_current) <= 16, "W burst longer than 16 beats without wlast")
        while self.aw_queue and self.w_bursts and self.aw_queue[0].get("beats") is None:
            burst = self.aw_queue.pop(0)
            burst["beats"], burst["beat_cycles"] = self.w_bursts.pop(0)
            self.complete_burst(burst)
        if self.b_driving is not None and status["m_axi_bready"]:
            burst = self.b_driving[2]
            self.b_driving = None
            self.answer_burst(burst)

    def accept_aw(self):
        dut = self.dut
        addr = int(dut.m_axi_awaddr.value)
        length = int(dut.m_axi_awlen.value)
        check(int(dut.m_axi_awid.value) == 0, "awid is not 0")
        check(int(dut.m_axi_awsize.value) == 4, "awsize is not 4")
        check(int(dut.m_axi_awburst.value) == 1, "awburst is not INCR")
        check(int(dut.m_axi_awlock.value) == 0, "awlock is not 0")
        check(int(dut.m_axi_awcache.value) == 0b0011, "awcache is not 0011")
        check(int(dut.m_axi_awprot.value) == 0, "awprot is not 0")
        check(int(dut.m_axi_awqos.value) == 0, "awqos is not 0")
        if self.halted_seen:
            self.aw_after_halt += 1
        n = self.ring_size
        burst = {"addr": addr, "len": length, "cons": self.cons, "cycle": self.cycle}
        self.outstanding += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        if SLOT_BASE <= addr < SLOT_BASE + n * SLOT_BYTES:
            offset = addr - SLOT_BASE
            check(offset % SLOT_BYTES == 0, f"data burst at {addr:#x} is not at a slot start")
            slot = offset // SLOT_BYTES
            # The only sequence number inside the window that owns this slot
            seq = (self.cons + ((slot - self.cons) % n)) & SEQ_MASK
            word = self.by_seq.get(seq)
            check(word is not None, f"data burst for slot {slot} matches no word in flight (seq {seq})")
            check(not word.record_issued, f"data burst for seq {seq} after its record")
            check(word.bursts_issued < len(word.writes),
                  f"data burst {word.bursts_issued + 1} for seq {seq}, which produced {len(word.writes)}")
            burst.update(kind="data", seq=seq, word=word, write=word.bursts_issued)
            check(self.data_issued < len(self.data_order) and self.data_order[self.data_issued] ==
                  (word, word.bursts_issued), f"data burst for seq {seq} out of production order")
            self.data_issued += 1
            word.bursts_issued += 1
            check(length == (word.k - 1) // BEAT_BYTES, f"awlen {length} for k {word.k}")
            self.latencies.append(self.cycle - word.write_cycles[burst["write"]])
        elif EXT_BASE <= addr < EXT_BASE + n * EXT_SLOT_BYTES:
            offset = addr - EXT_BASE
            check(offset % EXT_CHUNK_BYTES == 0, f"extrinsic burst at {addr:#x} is not at a chunk start")
            slot = offset // EXT_SLOT_BYTES
            chunk = (offset % EXT_SLOT_BYTES) // EXT_CHUNK_BYTES
            seq = (self.cons + ((slot - self.cons) % n)) & SEQ_MASK
            word = self.by_seq.get(seq)
            check(word is not None, f"extrinsic burst for slot {slot} matches no word in flight (seq {seq})")
            check(word.ext_en, f"extrinsic burst for seq {seq}, whose profile has no extrinsic")
            check(not word.record_issued, f"extrinsic burst for seq {seq} after its record")
            check(self.chunks_issued < len(self.chunk_order),
                  f"extrinsic burst for seq {seq} chunk {chunk} before any chunk was queued")
            expect_word, write, expect_chunk = self.chunk_order[self.chunks_issued]
            check(expect_word is word and expect_chunk == chunk,
                  f"extrinsic burst seq {seq} chunk {chunk}, expected seq {expect_word.seq} chunk "
                  f"{expect_chunk} (production order)")
            self.chunks_issued += 1
            symbols = word.ext_writes[write]
            count = min(EXT_CHUNK_SYMS, len(symbols) - EXT_CHUNK_SYMS * chunk)
            check(length == (count + 1) // 2 - 1, f"extrinsic awlen {length} for {count} symbols")
            burst.update(kind="ext", seq=seq, word=word, write=write, chunk=chunk, count=count)
            word.ext_bursts_issued += 1
        elif RING_BASE <= addr < RING_BASE + n * RECORD_BYTES:
            offset = addr - RING_BASE
            check(offset % RECORD_BYTES == 0, f"record at {addr:#x} is not aligned")
            check(length == 0, "record burst longer than one beat")
            seq = self.next_record_aw_seq
            word = self.by_seq.get(seq)
            check(word is not None, f"record burst while seq {seq} was never allocated")
            check(offset // RECORD_BYTES == seq % n, f"record burst at entry {offset // RECORD_BYTES}, "
                  f"expected the record of seq {seq}")
            check(((seq - self.cons) & SEQ_MASK) < n, f"record of seq {seq} issued with CONS_IDX {self.cons}")
            check(word.bursts_issued == len(word.writes) and word.bursts_answered == word.bursts_issued,
                  f"record of seq {seq} issued with {word.bursts_issued} of {len(word.writes)} data writes "
                  f"issued and {word.bursts_answered} answered")
            chunks = sum(ext_chunks(len(symbols)) for symbols in word.ext_writes)
            check(word.ext_bursts_issued == chunks and word.ext_bursts_answered == chunks,
                  f"record of seq {seq} issued with {word.ext_bursts_issued} of {chunks} extrinsic chunks "
                  f"issued and {word.ext_bursts_answered} answered")
            word.record_issued = True
            self.next_record_aw_seq = (seq + 1) & SEQ_MASK
            burst.update(kind="record", entry=offset // RECORD_BYTES, seq=seq, word=word)
        else:
            raise CheckError(f"write to {addr:#x} outside the slots and the ring")
        self.aw_queue.append(burst)
        self.aw_log.append(burst)

    def complete_burst(self, burst):
        beats = burst["beats"]
        check(len(beats) == burst["len"] + 1, f"{len(beats)} W beats for awlen {burst['len']}")
        resp = RESP_OKAY
        # Extrinsic beats on the bus between a data burst's AW handshake and its first W beat
        if burst["kind"] == "ext":
            self.ext_beat_cycles.extend(burst["beat_cycles"])
        elif burst["kind"] == "data":
            first = burst["beat_cycles"][0]
            self.data_wait.append(bisect.bisect_left(self.ext_beat_cycles, first)
                                  - bisect.bisect_left(self.ext_beat_cycles, burst["cycle"]))
        if burst["kind"] == "data":
            word = burst["word"]
            data = word.writes[burst["write"]]
            k = word.k
            for i, (value, strb) in enumerate(beats):
                for lane in range(BEAT_BYTES):
                    pos = i * BEAT_BYTES + lane
                    on = (strb >> lane) & 1
                    check(on == (pos < k), f"seq {word.seq} beat {i} lane {lane} strobe {on} for k {k}")
                    if on:
                        got = (value >> (8 * lane)) & 0xFF
                        check(got == data[pos],
                              f"seq {word.seq} write {burst['write']} byte {pos}: {got:#x}, expected {data[pos]:#x}")
        elif burst["kind"] == "ext":
            word = burst["word"]
            symbols = word.ext_writes[burst["write"]]
            first = EXT_CHUNK_SYMS * burst["chunk"]
            count = burst["count"]
            for i, (value, strb) in enumerate(beats):
                half = 2 * i + 1 == count
                check(strb == (0x00FF if half else 0xFFFF),
                      f"seq {word.seq} chunk {burst['chunk']} beat {i} strobes {strb:#06x}")
                for lane in range(1 if half else 2):
                    got = (value >> (64 * lane)) & ((1 << 64) - 1)
                    want = symbols[first + 2 * i + lane]
                    check(got == want, f"seq {word.seq} extrinsic write {burst['write']} symbol "
                          f"{first + 2 * i + lane}: {got:#018x}, expected {want:#018x}")
        else:
            value, strb = beats[0]
            check(strb == 0xFFFF, "record strobes are not all ones")
            seq = value & SEQ_MASK
            word = burst["word"]
            check(seq == burst["seq"], f"record beat carries seq {seq}, expected {burst['seq']}")
            check(value == expected_record(word),
                  f"record of seq {seq}: {value:#034x}, expected {expected_record(word):#034x}")
        if self.error_rule is not None:
            resp = self.error_rule(burst)
        burst["resp"] = resp
        if resp == RESP_OKAY:
            self.write_memory(burst)
        self.b_queue.append((self.cycle + self.rng.randint(*self.b_delay), resp, burst))

    def write_memory(self, burst):
        for i, (value, strb) in enumerate(burst["beats"]):
            for lane in range(BEAT_BYTES):
                if (strb >> lane) & 1:
                    self.memory[burst["addr"] + i * BEAT_BYTES + lane] = (value >> (8 * lane)) & 0xFF

    def answer_burst(self, burst):
        self.outstanding -= 1
        burst["answered"] = self.cycle
        if burst["kind"] == "data":
            word = burst["word"]
            word.bursts_answered += 1
            if burst["resp"] != RESP_OKAY:
                word.bus_error = True
        elif burst["kind"] == "ext":
            word = burst["word"]
            word.ext_bursts_answered += 1
            if burst["resp"] != RESP_OKAY:
                word.bus_error = True
        else:
            word = burst["word"]
            if burst["resp"] == RESP_OKAY:
                word.record_written = True
                self.records_answered += 1

    def read_memory(self, addr, length):
        return bytes(self.memory.get(addr + i, 0) for i in range(length))

    # ------------------------------------------------------------------
    # Software side

    def consume(self, seq):
        word = self.by_seq.get(seq)
        check(word is not None, f"PROD_IDX passed seq {seq}, which was never allocated")
        check(word.record_written, f"PROD_IDX passed seq {seq} before its record was answered")
        entry = seq % self.ring_size
        record = int.from_bytes(self.read_memory(RING_BASE + RECORD_BYTES * entry, RECORD_BYTES), "little")
        check(record == expected_record(word),
              f"ring entry {entry} holds {record:#034x}, expected {expected_record(word):#034x} (seq {seq})")
        if word.writes and not word.bus_error and not word.poisoned:
            slot = self.read_memory(SLOT_BASE + SLOT_BYTES * entry, word.k)
            check(slot == word.writes[-1], f"slot {entry} of seq {seq} does not hold the last data written")
        if (record >> 71) & 1:
            symbols = word.ext_writes[-1]
            slot = self.read_memory(EXT_BASE + EXT_SLOT_BYTES * entry, EXT_SYM_BYTES * len(symbols))
            want = b"".join(value.to_bytes(EXT_SYM_BYTES, "little") for value in symbols)
            check(slot == want, f"extrinsic slot {entry} of seq {seq} does not hold the last extrinsic written")
        if not word.consumed:
            self.consumed += 1
        word.consumed = True

    def final_checks(self):
        words = [w for w in self.words if w.seq is not None]
        check(all(w.consumed for w in words), "some words were never consumed")
        expect = {"word_ok": 0, "word_failed": 0, "word_aborted": 0}
        for word in words:
            status = record_status(word)
            expect[{OK: "word_ok", FAILED: "word_failed", ABORTED: "word_aborted"}[status]] += 1
        for name, value in expect.items():
            check(self.counts[name] == value, f"{name} pulsed {self.counts[name]} times, expected {value}")
        check(self.counts["irq_record"] == len(words),
              f"irq_record pulsed {self.counts['irq_record']} times for {len(words)} records")
        check(self.counts["irq_failed"] == expect["word_failed"], "irq_failed count")
        check(int(self.dut.prod_idx.value) == self.next_seq, "PROD_IDX is not the number of words")
        check(self.outstanding == 0, "bursts left unanswered")
        check(all(w.bursts_issued == len(w.writes) for w in words), "a data write was lost")
        check(all(w.ext_bursts_issued == sum(ext_chunks(len(x)) for x in w.ext_writes) for w in words),
              "an extrinsic chunk was lost")
        check(self.chunks_issued == len(self.chunk_order), "extrinsic chunks left unissued")
        # A data burst waits for at most the rest of one extrinsic burst and the W buffer
        limit = 8 + W_BUFFER_BEATS
        check(not self.data_wait or max(self.data_wait) <= limit,
              f"a data burst waited behind {max(self.data_wait)} extrinsic beats")
