"""Smoke tests of cbt_tp: two words through the whole fallback against the model, flushes
with words in every stage (a long one, one with a restart waiting at the load, and one of
a single cycle), and the cycles from take to selection."""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from model import encoder, profiles
from unit.tp_common import code, label, pack, red_constants, seeded, tp_decode_guarded

CLOCK_NS = 10
BITS = 8
RET_SLOTS = 22
SCREEN_THR = 24

STATUS_OK, STATUS_FAILED, STATUS_ABORTED = 0, 1, 2
PATH_SOFT = 1
ROUTE_BYPASS, ROUTE_LIST_ZERO, ROUTE_ENGINE = 1, 2, 3
FLAG_SCREENED = 1 << 0

# Requirements at RS(255,223) with eta 4
SELECTION_CYCLES_MAX = 1200
TAKE_INTERVAL_MAX = 680

RS255 = (0x11D, 0, 255, 223)
RS40 = (0x11D, 0, 40, 32)
RS24 = (0x11D, 0, 24, 12)
RS40_8 = (0x11D, 0, 40, 8)
RS3 = (0x11D, 0, 3, 1)


# Words

@dataclass
class Word:
    profile: object
    eta: int
    sums: list
    name: str
    route: int = ROUTE_LIST_ZERO
    flags: int = 0
    list_size: int = 0
    passes: int = 0
    slot: int = 0
    seq: int = 0
    rob_idx: int = 0
    fill: int = None
    take: list = field(default_factory=list)
    offer: list = field(default_factory=list)
    data: list = field(default_factory=list)
    ext: list = field(default_factory=list)
    results: list = field(default_factory=list)

    def __post_init__(self):
        self.model = tp_decode_guarded(self.profile, self.sums, self.eta, SCREEN_THR)

    def describe(self):
        return f"{self.name} {label(self.profile)} eta {self.eta}"


def planted(rng, profile, eta, repair, whole, erasures=0, name="", **extra):
    """A codeword with ``repair`` wrong symbols that one weak bit each explains, placed at
    the least reliable positions, ``whole`` wrong symbols with strong bits, and
    ``erasures`` positions with all-zero sums."""
    n = profile.n
    sent = encoder.encode(profile, [rng.randrange(256) for _ in range(profile.k)])
    symbols = list(sent)
    magnitudes = [[rng.randint(16, 100) for _ in range(BITS)] for _ in range(n)]
    order = rng.sample(range(n), erasures + repair + whole)
    for j in order[erasures:erasures + repair]:
        bit = rng.randrange(BITS)
        symbols[j] ^= 1 << bit
        magnitudes[j][bit] = rng.randint(1, 6)
    for j in order[erasures + repair:]:
        symbols[j] ^= rng.randint(1, 255)
    sums = [[-m if symbol >> bit & 1 else m for bit, m in enumerate(row)]
            for symbol, row in zip(symbols, magnitudes)]
    for j in order[:erasures]:
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, name, **extra)


def need(condition, text):
    """A property the stimulus must have, so that a case is the case it names."""
    assert condition, f"stimulus: {text}"


# Bench

class Bench:
    """Drives cbt_tp a cycle at a time from the falling edge: the scheduler side, the
    retention store, the DMA sinks and the done port. Every byte, extrinsic symbol and
    result is kept with its word by rob index."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.width = len(dut.in_req_fill)
        self.queue = deque()
        self.by_rob = {}
        self.next_slot = 0
        self.next_rob = 0
        self.offers = deque()
        self.offer_before = False
        self.clears = []
        self.flush_takes = 0
        self.dma_rate = 1.0
        self.done_rate = 1.0
        self.flush = False
        self.take_cycles = []
        self.flush_cycles = []
        self.restart_waits = 0

    def store(self, word):
        word.slot = self.next_slot
        self.next_slot = (self.next_slot + 1) % RET_SLOTS
        word.rob_idx = self.next_rob
        word.seq = 1000 + self.next_rob
        self.next_rob = (self.next_rob + 1) % 64
        base = word.slot * 256
        for address in range(word.profile.n):
            self.dut.ret_mem[base + address].value = pack(word.sums[address])
            self.dut.ret_bad[base + address].value = 0
        self.by_rob[word.rob_idx] = word

    def send(self, *words):
        for word in words:
            self.store(word)
            self.queue.append(word)

    def drive_request(self, word):
        dut, profile = self.dut, word.profile
        if word.fill is None:
            word.fill = self.rng.getrandbits(self.width)
        dut.in_req_fill.value = word.fill
        for name, value in (("prof_poly", profile.poly & 0xFF), ("prof_fcr", profile.fcr),
                            ("prof_n", profile.n), ("prof_k", profile.k),
                            ("prof_erase_en", profile.erase_en), ("prof_erase_max", profile.erase_max),
                            ("prof_ext_en", profile.ext_en), ("prof_beta", profile.beta),
                            ("prof_red", pack(red_constants(profile.poly))),
                            ("prof_alpha_fcr", profile.alpha_fcr),
                            ("prof_alpha_1mfcr", int(profile.gf.alpha_pow(1 - profile.fcr))),
                            ("prof_alpha_top", profile.alpha_top), ("prof_nk", profile.nk),
                            ("prof_t", profile.t), ("prof_roots", pack(profile.roots)),
                            ("word_ret_slot", word.slot), ("word_syndromes", pack(word.model.syndromes)),
                            ("word_erasures", len(word.model.erased)), ("word_eta", word.eta),
                            ("word_route", word.route), ("word_rob_idx", word.rob_idx),
                            ("word_seq", word.seq), ("word_flags", word.flags),
                            ("word_list_size", word.list_size), ("word_passes", word.passes)):
            getattr(dut, name).value = value

    async def step(self):
        """One cycle: inputs at the falling edge, handshakes sampled before the rising edge."""
        dut, rng = self.dut, self.rng
        presented = self.queue[0] if self.queue else None
        if presented is not None:
            self.drive_request(presented)
        dut.in_valid.value = int(presented is not None)
        dut.flush_abort.value = int(self.flush)
        dut.dma_ready.value = int(rng.random() < self.dma_rate)
        dut.ext_ready.value = int(rng.random() < self.dma_rate)
        dut.done_ready.value = int(rng.random() < self.done_rate)
        await Timer(1, unit="ns")

        if presented is not None and int(dut.in_ready.value):
            self.queue.popleft()
            presented.take.append(self.cycle)
            self.offers.append(presented)
        if int(dut.take.value):
            self.take_cycles.append(self.cycle)
            if self.flush:
                self.flush_takes += 1
        if self.flush:
            self.flush_cycles.append(self.cycle)
        if int(dut.restart_valid.value) and not int(dut.restart_ready.value):
            self.restart_waits += 1
        # A word's offer starts when the collector's valid rises, or stays high
        # after the word before was handed on
        offer = bool(int(dut.offer.value))
        if offer and not self.offer_before and self.offers:
            self.offers.popleft().offer.append(self.cycle)
        self.offer_before = offer and not int(dut.handoff.value)
        if int(dut.stage_clear.value):
            self.clears.append(self.cycle)
            self.offers.clear()
        if int(dut.dma_valid.value) and int(dut.dma_ready.value):
            word = self.by_rob[int(dut.dma_rob_idx.value)]
            word.data.append((int(dut.dma_byte.value), int(dut.dma_last.value), int(dut.dma_seq.value)))
        if int(dut.ext_valid.value) and int(dut.ext_ready.value):
            word = self.by_rob[int(dut.ext_rob_idx.value)]
            word.ext.append((int(dut.ext_data.value), int(dut.ext_last.value), int(dut.ext_seq.value)))
        if int(dut.done_valid.value) and int(dut.done_ready.value):
            word = self.by_rob[int(dut.res_rob_idx.value)]
            pulses = (int(dut.word_ok.value), int(dut.word_screened.value), int(dut.word_failed.value))
            word.results.append(dict(
                cycle=self.cycle, status=int(dut.res_status.value), path=int(dut.res_path.value),
                route=int(dut.res_route.value), found=int(dut.res_found.value),
                ret_slot=int(dut.res_ret_slot.value), flags=int(dut.res_flags.value),
                corrected=int(dut.res_corrected.value), list_size=int(dut.res_list_size.value),
                passes=int(dut.res_passes.value), erasures=int(dut.res_erasures.value),
                erase_limit=int(dut.res_erase_limit.value), pulses=pulses))

        await FallingEdge(dut.clk)
        self.cycle += 1

    async def run_until(self, done, limit, what):
        start = self.cycle
        while not done():
            assert self.cycle - start < limit, f"watchdog: {what} not done in {limit} cycles"
            await self.step()


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    for name in ("flush_abort", "in_valid", "dma_ready", "ext_ready", "done_ready"):
        getattr(dut, name).value = 0
    dut.screen_thr.value = SCREEN_THR
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def run_words(bench, words, limit):
    bench.send(*words)

    await bench.run_until(lambda: all(word.results for word in words), limit, ", ".join(word.describe() for word in words))


def check_released(word):
    """Bytes, extrinsic symbols and the result of a word against the model."""
    problems = []
    model, profile = word.model, word.profile
    if len(word.results) != 1:
        return [f"{word.describe()}: {len(word.results)} results"]
    result = word.results[0]
    expected_flags = word.flags | (FLAG_SCREENED if model.screened else 0)
    expected = dict(status=model.status, path=PATH_SOFT, route=word.route, found=model.found,
                    ret_slot=word.slot, flags=expected_flags,
                    corrected=model.corrected if model.status == STATUS_OK else 0,
                    list_size=word.list_size, passes=word.passes, erasures=len(model.erased),
                    erase_limit=0)
    for key, value in expected.items():
        if result[key] != value:
            problems.append(f"{word.describe()}: result {key} {result[key]}, model {value}")
    pulses = {STATUS_OK: (1, 0, 0)}.get(model.status, (0, int(model.screened), int(not model.screened)))
    if result["pulses"] != pulses:
        problems.append(f"{word.describe()}: pulses {result['pulses']}, expected {pulses}")
    data = [byte for byte, _, _ in word.data]
    if data != list(model.slot):
        problems.append(f"{word.describe()}: {len(data)} bytes, first difference at "
                        f"{next((i for i, (a, b) in enumerate(zip(data, model.slot)) if a != b), min(len(data), len(model.slot)))}")
    if [last for _, last, _ in word.data] != [0] * (profile.k - 1) + [1]:
        problems.append(f"{word.describe()}: last not on byte k - 1 alone")
    if any(seq != word.seq for _, _, seq in word.data + word.ext):
        problems.append(f"{word.describe()}: a byte or symbol with another sequence number")
    if profile.ext_en and model.status == STATUS_OK:
        expected_ext = [pack([int(value) & 0xFF for value in row]) for row in model.extrinsic]
        got = [value for value, _, _ in word.ext]
        if got != expected_ext:
            problems.append(f"{word.describe()}: {len(got)} extrinsic symbols, model {len(expected_ext)}, "
                            f"first difference at {next((i for i, (a, b) in enumerate(zip(got, expected_ext)) if a != b), None)}")
        if word.ext and [last for _, last, _ in word.ext] != [0] * (profile.n - 1) + [1]:
            problems.append(f"{word.describe()}: extrinsic last not on symbol n - 1 alone")
    elif word.ext:
        problems.append(f"{word.describe()}: {len(word.ext)} extrinsic symbols on a word without them")
    return problems


def copy_bank(dut, bank, word):
    """Whether bank ``bank`` of the copy holds the word's sums at every position."""
    mem = dut.u_tp.g_copy[bank].u_ram.mem
    for address in range(word.profile.n):
        value = int(mem[address].value) & ((1 << 64) - 1)
        if value != pack(word.sums[address]):
            return False
    return True


# Tests

@cocotb.test()
async def test_two_words(dut):
    """An RS(255,223) eta 4 word with 17 errors on an extrinsic profile, then an RS(40,32)
    eta 2 word with three erasures: bytes, extrinsic symbols and results against the model,
    and each word's copy in the bank of its take."""
    await start(dut)
    rng = seeded("two words")
    wide = profiles.CompiledProfile(profiles.ProfileFields(poly=RS255[0] & 0xFF, fcr=RS255[1], n=RS255[2],
                                                           k=RS255[3], depth=1, ext_en=1, beta=16))
    small = code(*RS40, erase_en=1, erase_max=6)
    first = planted(rng, wide, 4, repair=1, whole=16, name="17 errors", route=ROUTE_ENGINE,
                    list_size=2, passes=3)
    second = planted(rng, small, 2, repair=1, whole=2, erasures=3, name="3 erasures", route=ROUTE_BYPASS)
    for word in (first, second):
        need(word.model.status == STATUS_OK, f"{word.describe()} decodes")
        need(not word.model.patterns[0].decoded, f"{word.describe()} fails as the hard word")
    need(len(second.model.erased) == 3, "erasures")

    bench = Bench(dut, rng)
    await run_words(bench, [first], 4000)
    await run_words(bench, [second], 4000)
    problems = check_released(first) + check_released(second)
    if not copy_bank(dut, 0, first):
        problems.append("the first word's copy is not in bank 0")
    if not copy_bank(dut, 1, second):
        problems.append("the second word's copy is not in bank 1")
    for word in (first, second):
        if word.offer:
            dut._log.info(f"{word.describe()}: take to offer {word.offer[0] - word.take[0]} cycles")
    for line in problems:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems"


@cocotb.test()
async def test_flush(dut):
    """Three RS(255,223) eta 4 words back to back, the first one's stream held by the data
    sink when the flush starts: the two behind it complete ABORTED from the fallback, oldest
    first, the first sends all its bytes and completes ABORTED, nothing is taken during the
    flush, the stages get one clear, and a word after the flush decodes from bank 0."""
    await start(dut)
    rng = seeded("flush")
    profile = code(*RS255)
    words = [planted(rng, profile, 4, repair=1, whole=16, name=f"word {number}", route=route,
                     flags=flags, list_size=size, passes=passes)
             for number, (route, flags, size, passes) in enumerate(
                 ((ROUTE_ENGINE, 0x02, 4, 7), (ROUTE_BYPASS, 0x41, 0, 0), (ROUTE_ENGINE, 0x00, 1, 2)))]
    after = planted(rng, profile, 4, repair=1, whole=16, name="after the flush")
    for word in words + [after]:
        need(word.model.status == STATUS_OK, f"{word.describe()} decodes")

    bench = Bench(dut, rng)
    bench.done_rate = 0.6
    bench.send(*words)

    # the first word's stream starts and then stalls
    bench.dma_rate = 0.0

    def streaming():
        return int(dut.dma_valid.value) == 1 and len(words[2].take) == 1

    await bench.run_until(streaming, 4000, "the first stream and the third take")
    for _ in range(5):
        bench.dma_rate = 1.0 if not words[0].data else 0.0
        await bench.step()
    problems = []
    if not words[0].data:
        problems.append("the first word's stream had not started when the flush came")

    # flush with the stream held for a while, and the next word waiting
    bench.flush = True
    bench.dma_rate = 0.0
    bench.send(after)
    for _ in range(50):
        await bench.step()
    bench.dma_rate = 1.0
    await bench.run_until(lambda: all(word.results for word in words) and bench.clears, 2000,
                          "the aborted results and the clear")
    for _ in range(20):
        await bench.step()
    bench.flush = False
    await bench.run_until(lambda: after.results, 4000, "the word after the flush")

    for word in words:
        if len(word.results) != 1:
            problems.append(f"{word.describe()}: {len(word.results)} results")
            continue
        result = word.results[0]
        expected = dict(status=STATUS_ABORTED, path=PATH_SOFT, route=word.route, found=0,
                        ret_slot=word.slot, flags=word.flags, corrected=0, list_size=word.list_size,
                        passes=word.passes, erasures=len(word.model.erased), erase_limit=0,
                        pulses=(0, 0, 0))
        for key, value in expected.items():
            if result[key] != value:
                problems.append(f"{word.describe()}: result {key} {result[key]}, expected {value}")
    if all(len(word.results) == 1 for word in words):
        if not words[1].results[0]["cycle"] < words[2].results[0]["cycle"]:
            problems.append("the held words did not complete oldest first")
    if [byte for byte, _, _ in words[0].data] != list(words[0].model.slot):
        problems.append(f"first word: {len(words[0].data)} bytes of its stream, not the model's k bytes")
    if words[1].data or words[2].data:
        problems.append("an aborted word sent bytes")
    if len(bench.clears) != 1:
        problems.append(f"{len(bench.clears)} clears")
    if bench.flush_takes:
        problems.append(f"{bench.flush_takes} takes during the flush")
    if len(after.take) != 1 or (bench.clears and after.take[0] <= bench.clears[0]):
        problems.append("the word after the flush was taken before the flush ended")
    problems += check_released(after)
    if not copy_bank(dut, 0, after):
        problems.append("the word after the flush is not in bank 0")
    for line in problems:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems"


def check_aborted(word, bytes_sent=False):
    """One ABORTED result with the request's fields and no pulse, and either every byte of
    a stream begun before the flush or none at all."""
    if len(word.results) != 1:
        return [f"{word.describe()}: {len(word.results)} results"]
    problems = []
    result = word.results[0]
    expected = dict(status=STATUS_ABORTED, path=PATH_SOFT, route=word.route, found=0, ret_slot=word.slot,
                    flags=word.flags, corrected=0, list_size=word.list_size, passes=word.passes,
                    erasures=len(word.model.erased), erase_limit=0, pulses=(0, 0, 0))
    for key, value in expected.items():
        if result[key] != value:
            problems.append(f"{word.describe()}: result {key} {result[key]}, expected {value}")
    data = [byte for byte, _, _ in word.data]
    if bytes_sent and data != list(word.model.slot):
        problems.append(f"{word.describe()}: {len(data)} bytes of a stream begun before the flush")
    if not bytes_sent and (word.data or word.ext):
        problems.append(f"{word.describe()}: {len(word.data)} bytes from a word aborted before its stream")
    return problems


def check_after_flush(bench, after):
    """One clear, no take from the first flush cycle to the clear, and the next word taken
    after the clear decodes from bank 0."""
    problems = []
    if len(bench.clears) != 1:
        return [f"{len(bench.clears)} clears"]
    early = [cycle for cycle in bench.take_cycles if bench.flush_cycles[0] <= cycle <= bench.clears[0]]
    if early:
        problems.append(f"takes in cycles {early}, between the flush in cycle {bench.flush_cycles[0]} "
                        f"and the clear in cycle {bench.clears[0]}")
    if len(after.take) != 1 or after.take[0] <= bench.clears[0]:
        problems.append("the word after the flush was taken before the clear")
    problems += check_released(after)
    if not copy_bank(bench.dut, 0, after):
        problems.append("the word after the flush is not in bank 0")
    return problems


@cocotb.test()
async def test_flush_restart_waiting(dut):
    """A word with a retention parity error reaches its restart while the load still reads
    the RS(255,223) word taken behind it, so the restart waits. flush_abort rises then: the
    restart is withdrawn and its word completes ABORTED with the request's flags (retried
    not set), the word in the load completes ABORTED, and a word after the flush decodes."""
    await start(dut)
    rng = seeded("flush restart")
    small = code(*RS40)
    first = planted(rng, small, 1, repair=1, whole=3, name="parity error", route=ROUTE_ENGINE,
                    list_size=3, passes=2)
    behind = planted(rng, code(*RS255), 4, repair=1, whole=16, name="in the load", route=ROUTE_BYPASS)
    after = planted(rng, small, 2, repair=1, whole=4, name="after the flush")
    need(after.model.status == STATUS_OK, "the word after the flush decodes")

    bench = Bench(dut, rng)
    bench.done_rate = 0.5
    bench.send(first, behind)
    dut.ret_bad[first.slot * 256 + rng.randrange(small.n)].value = 1
    await bench.run_until(lambda: bench.restart_waits >= 3, 2000, "a restart waiting at the load")
    bench.flush = True
    await bench.run_until(lambda: first.results and behind.results and bench.clears, 2000,
                          "the aborted results and the clear")
    for _ in range(5):
        await bench.step()
    bench.flush = False
    await run_words(bench, [after], 4000)

    problems = check_aborted(first) + check_aborted(behind) + check_after_flush(bench, after)
    if len(first.take) != 1:
        problems.append(f"the restarted word was taken {len(first.take)} times")
    for line in problems:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems"


@cocotb.test()
async def test_short_flush(dut):
    """flush_abort high for one cycle while the first of three RS(255,223) words has its
    stream held by the data sink and the two behind it are in the load and the patterns,
    much shorter than the drain. The flush stays pending until the clear: the first word
    sends all its bytes and completes ABORTED, the two behind complete ABORTED oldest
    first under done back-pressure, and a request offered in the flush cycle is taken only
    after the clear and decodes."""
    await start(dut)
    rng = seeded("short flush")
    profile = code(*RS255)
    words = [planted(rng, profile, 4, repair=1, whole=16, name=f"word {number}", flags=flags)
             for number, flags in enumerate((0x02, 0x41, 0x00))]
    after = planted(rng, profile, 4, repair=1, whole=16, name="offered in the flush")
    need(all(word.model.status == STATUS_OK for word in words + [after]), "the words decode")

    bench = Bench(dut, rng)
    bench.send(*words)
    bench.dma_rate = 0.0
    await bench.run_until(lambda: int(dut.dma_valid.value) == 1 and len(words[2].take) == 1, 4000,
                          "the first stream and the third take")
    bench.dma_rate = 1.0
    await bench.run_until(lambda: words[0].data, 10, "the first byte")
    bench.dma_rate = 0.0

    bench.flush = True
    bench.send(after)
    await bench.step()
    bench.flush = False
    for _ in range(60):
        await bench.step()
    bench.dma_rate = 0.5
    bench.done_rate = 0.5
    await bench.run_until(lambda: all(word.results for word in words) and after.results, 6000,
                          "the aborted results and the word after the flush")

    problems = check_aborted(words[0], bytes_sent=True) + check_aborted(words[1]) + check_aborted(words[2])
    problems += check_after_flush(bench, after)
    if all(len(word.results) == 1 for word in words[1:]):
        if not words[1].results[0]["cycle"] < words[2].results[0]["cycle"]:
            problems.append("the held words did not complete oldest first")
    if bench.clears and words[0].results and bench.clears[0] < words[0].results[0]["cycle"]:
        problems.append("the clear came before the streaming word completed")
    for line in problems:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems"


@cocotb.test()
async def test_cycles(dut):
    """Take to selection (the collector's offer) of words that find the decoder idle, and
    the take interval of words back to back with the output always ready, for the bound
    of the design document. RS(255,223) eta 4 must stay within 1,200 and 680 cycles."""
    await start(dut)
    rng = seeded("cycles")
    wide = code(*RS255)
    wide_erase = code(*RS255, erase_en=1, erase_max=30)
    idle = [
        planted(rng, wide, 4, repair=1, whole=16, name="17 errors"),
        planted(rng, wide, 4, repair=0, whole=20, name="20 errors"),
        planted(rng, wide_erase, 4, repair=1, whole=1, erasures=28, name="28 erasures"),
        planted(rng, wide_erase, 4, repair=1, whole=0, erasures=30, name="30 erasures"),
        planted(rng, code(*RS40, erase_en=1, erase_max=6), 2, repair=1, whole=2, erasures=3, name="3 erasures"),
        planted(rng, code(*RS40), 4, repair=2, whole=3, name="5 errors"),
        planted(rng, code(*RS24), 4, repair=2, whole=5, name="7 errors"),
        planted(rng, code(*RS40_8), 4, repair=1, whole=16, name="17 errors"),
        planted(rng, code(*RS3), 3, repair=1, whole=1, name="2 errors"),
    ]
    bench = Bench(dut, rng)
    for word in idle:
        await run_words(bench, [word], 6000)
        dut._log.info(f"idle {word.describe()}: take to offer {word.offer[0] - word.take[0]} cycles, "
                      f"TP_FOUND {word.model.found}")

    back = [planted(rng, wide, 4, repair=1, whole=16, name="back to back") for _ in range(4)]
    back += [planted(rng, wide_erase, 4, repair=1, whole=0, erasures=30, name="back to back erasures")
             for _ in range(3)]
    await run_words(bench, back, 20000)
    takes = [word.take[-1] for word in back]
    intervals = [b - a for a, b in zip(takes, takes[1:])]
    dut._log.info(f"RS(255,223) eta 4 back to back: take intervals {intervals}, take to offer "
                  f"{[word.offer[-1] - word.take[-1] for word in back]}")

    problems = []
    for word in idle + back:
        problems += check_released(word)
    worst = max(word.offer[0] - word.take[0] for word in idle if word.profile.n == 255)
    if worst > SELECTION_CYCLES_MAX:
        problems.append(f"RS(255,223) eta 4 idle: take to offer {worst} cycles, over {SELECTION_CYCLES_MAX}")
    steady = intervals[2:]
    if max(steady) > TAKE_INTERVAL_MAX:
        problems.append(f"RS(255,223) eta 4: take interval {max(steady)} cycles, over {TAKE_INTERVAL_MAX}")
    for line in problems:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems"
