"""Test-pattern decoder against the model: data bytes, extrinsic symbols, results, pulses,
parity restarts, flush and the cycles from take to selection."""

import re
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, Timer

from model.hard import STATUS_ABORTED, STATUS_FAILED, STATUS_OK
from model.records import FLAG_COMBINED, FLAG_POISONED, FLAG_RETRIED, FLAG_SCREENED
from sizes import scaled
from unit.tp_common import pack, red_constants, seeded
from tp_words import between_word, code, equal_word, planted_word, random_small_word

CLOCK_NS = 10
ETA_MAX = 4
RET_SLOTS = 22
RET_SLOT_DEPTH = 256
ROB_DEPTH = 64
PATH_SOFT = 1
SCREEN_THR = 24

# Requirements at RS(255,223) with eta 4 (interface, Parity, flush and timing)
SELECTION_CYCLES_MAX = 1200
TAKE_INTERVAL_MAX = 680

RS255 = (0x11D, 0, 255, 223)
RS40 = (0x11D, 0, 40, 32)
RS24 = (0x11D, 0, 24, 12)
RS60 = (0x12B, 112, 60, 44)
RS97 = (0x187, 120, 97, 75)
RS3 = (0x11D, 0, 3, 1)


def expected(word):
    """The result fields, data bytes, extrinsic values and pulse the model gives the word."""
    result, profile = word.result, word.profile
    want = {"tp_route": word.route, "rob_idx": word.rob_idx, "ret_slot": word.slot, "path": PATH_SOFT,
            "list_size": word.list_size, "passes": word.passes, "erasures": len(result.erased), "erase_limit": 0}
    ext = None
    if word.fault in ("poison", "poison after selection"):
        # second parity error: FAILED with the hard decisions as read, and TP_FOUND 0 only
        # when the error came before the selection
        found = result.found if word.fault == "poison after selection" else 0
        want.update(status=STATUS_FAILED, flags=word.flags | FLAG_POISONED | FLAG_RETRIED, tp_found=found,
                    corrected=0)
        data, pulse = list(result.positions.hard[:profile.k]), "failed"
    elif word.fault == "stream":
        # error in the release stream: the stream goes on, the word is poisoned but not retried
        want.update(status=STATUS_FAILED, flags=word.flags | FLAG_POISONED, tp_found=result.found, corrected=0)
        data, pulse = list(result.slot), "failed"
        if result.status == STATUS_OK and profile.ext_en:
            ext = result.extrinsic
    else:
        flags = word.flags | (FLAG_SCREENED if result.screened else 0)
        flags |= FLAG_RETRIED if word.fault == "restart" else 0
        want.update(status=result.status, flags=flags, tp_found=result.found,
                    corrected=result.corrected if result.status == STATUS_OK else 0)
        data = list(result.slot)
        pulse = "ok" if result.status == STATUS_OK else "screened" if result.screened else "failed"
        if result.status == STATUS_OK and profile.ext_en:
            ext = result.extrinsic
    return want, data, ext, pulse


RESULT_FIELDS = ("tp_route", "tp_found", "rob_idx", "ret_slot", "status", "path", "flags", "corrected",
                 "list_size", "passes", "erasures", "erase_limit")
ABORT_FIELDS = ("tp_route", "tp_found", "rob_idx", "ret_slot", "status", "path", "corrected", "list_size", "passes")


def find_signal(handle, name, depth=3):
    """A signal of that name at or below ``handle``, nearest first."""
    level = [handle]
    for _ in range(depth):
        below = []
        for item in level:
            try:
                return getattr(item, name)
            except AttributeError:
                pass
            for child in item:
                if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                    below.append(child)
        level = below
    return None


class Bench:
    """Drives the decoder a cycle at a time from the falling edge: the scheduler side,
    the retention store and the sinks. Checks every byte, extrinsic symbol, result and
    pulse against the model."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.problems = []
        self.fill_width = len(dut.req_fill)
        self.seq = rng.getrandbits(32)
        self.rob = rng.randrange(ROB_DEPTH)
        self.slot = rng.randrange(RET_SLOTS)
        self.flight = {}
        self.streams = {}
        self.done_held = None
        self.ret_errors = 0
        self.parity_counted = 0
        self.flush = False
        self.flush_cycle = None
        self.flushes = 0
        self.offer_waiting = False
        self.withdrawn = []
        self.takes = []
        self.selection_valid = find_signal(dut.u_tp, "collect_release_valid")
        self.selection_ready = find_signal(dut.u_tp, "collect_release_ready")
        self.selection_held = False
        self.selected = deque()
        if self.selection_valid is None:
            dut._log.warning("no collect_release_valid below the decoder: selection times are not measured")

    # stimulus

    def store(self, word):
        """Sequence number, rob index and a retention slot that no word in flight uses, and the sums."""
        busy = {other.slot for other in self.flight.values()}
        while True:
            self.slot = (self.slot + self.rng.randint(1, RET_SLOTS - 1)) % RET_SLOTS
            if self.slot not in busy:
                break
        rob_busy = set(self.flight)
        while True:
            self.rob = (self.rob + 1) % ROB_DEPTH
            if self.rob not in rob_busy:
                break
        self.seq = (self.seq + 1) & 0xFFFFFFFF
        word.slot, word.rob_idx, word.seq = self.slot, self.rob, self.seq
        word.fill = self.rng.getrandbits(self.fill_width)
        base = word.slot * RET_SLOT_DEPTH
        for address in range(RET_SLOT_DEPTH):
            if address < word.profile.n:
                self.dut.ret_mem[base + address].value = word.stored(address)
            self.dut.ret_fault[base + address].value = word.ret_faults.get(address, 0)

    def drive_request(self, word):
        dut, profile = self.dut, word.profile
        dut.req_fill.value = word.fill
        values = {
            "prof_poly": profile.poly & 0xFF, "prof_fcr": profile.fcr, "prof_n": profile.n, "prof_k": profile.k,
            "prof_erase_en": profile.erase_en, "prof_erase_max": profile.erase_max, "prof_ext_en": profile.ext_en,
            "prof_beta": profile.beta, "prof_tp_eta": word.eta, "prof_red": pack(red_constants(profile.poly)),
            "prof_alpha_fcr": profile.alpha_fcr, "prof_alpha_1mfcr": int(profile.gf.alpha_pow(1 - profile.fcr)),
            "prof_alpha_top": profile.alpha_top, "prof_nk": profile.nk, "prof_t": profile.t,
            "prof_roots": pack(profile.roots), "word_seq": word.seq, "word_rob_idx": word.rob_idx,
            "word_ret_slot": word.slot, "word_syndromes": pack(word.result.syndromes),
            "word_erasures": len(word.result.erased), "word_flags": word.flags, "word_eta": word.eta,
            "word_route": word.route, "word_list_size": word.list_size, "word_passes": word.passes,
        }
        for name, value in values.items():
            getattr(dut, name).value = value

    def drive_junk(self):
        dut, rng = self.dut, self.rng
        dut.req_fill.value = rng.getrandbits(self.fill_width)
        for name in ("prof_poly", "prof_fcr", "prof_n", "prof_k", "prof_erase_en", "prof_erase_max", "prof_ext_en",
                     "prof_beta", "prof_tp_eta", "prof_red", "prof_alpha_fcr", "prof_alpha_1mfcr", "prof_alpha_top",
                     "prof_nk", "prof_t", "prof_roots", "word_seq", "word_rob_idx", "word_ret_slot",
                     "word_syndromes", "word_erasures", "word_flags", "word_eta", "word_route", "word_list_size",
                     "word_passes"):
            handle = getattr(dut, name)
            handle.value = rng.getrandbits(len(handle))

    def problem(self, text):
        self.problems.append(f"cycle {self.cycle}: {text}")

    # monitors

    def check_stream(self, kind, valid, ready):
        """One data byte or extrinsic symbol: words do not interleave and each ends with last."""
        dut = self.dut
        if not valid:
            return
        seq = int(getattr(dut, f"{kind}_seq").value)
        rob = int(getattr(dut, f"{kind}_rob_idx").value)
        word = self.flight.get(rob)
        if word is None or word.seq != seq:
            self.problem(f"{kind} beat of seq {seq:#x} rob {rob}, which is not in flight")
            return
        start = "data_start" if kind == "dma" else "ext_start"
        if getattr(word, start) is None:
            setattr(word, start, self.cycle)
        current = self.streams.get(kind)
        if current is not None and current is not word:
            self.problem(f"{kind} beat of {word.describe()} inside the stream of {current.describe()}")
        self.streams[kind] = word
        if not ready:
            return
        if kind == "dma":
            word.data.append(int(dut.dma_byte.value))
        else:
            raw = int(dut.ext_data.value)
            word.ext.append([((raw >> (8 * bit)) & 0xFF) - (256 if raw >> (8 * bit + 7) & 1 else 0)
                             for bit in range(8)])
        count = len(word.data) if kind == "dma" else len(word.ext)
        full = word.profile.k if kind == "dma" else word.profile.n
        last = int(getattr(dut, f"{kind}_last").value)
        if last != int(count == full):
            self.problem(f"{word.describe()}: {kind} last {last} on beat {count} of {full}")
        if last or count >= full:
            self.streams[kind] = None

    def read_done(self):
        return {name: int(getattr(self.dut, f"done_{name}").value) for name in RESULT_FIELDS}

    def check_done(self, ready):
        dut = self.dut
        valid = int(dut.done_valid.value)
        pulses = (int(dut.word_ok.value), int(dut.word_screened.value), int(dut.word_failed.value))
        fire = valid and ready
        if not fire and any(pulses):
            self.problem(f"pulses ok, screened, failed {pulses} without a done handshake")
        if self.done_held is not None and (not valid or self.read_done() != self.done_held):
            self.problem("done result changed or withdrawn before it was taken")
        self.done_held = self.read_done() if valid and not ready else None
        if not fire:
            return
        done = self.read_done()
        word = self.flight.pop(done["rob_idx"], None)
        if word is None:
            self.problem(f"done result for rob {done['rob_idx']}, which is not in flight: {done}")
            return
        if self.streams.get("dma") is word or self.streams.get("ext") is word:
            self.problem(f"{word.describe()}: done before its streams ended")
        word.done, word.done_cycle, word.pulses = done, self.cycle, pulses
        self.check_word(word)

    def check_word(self, word):
        where = word.describe()
        done, pulses = word.done, word.pulses
        want, data, ext, pulse = expected(word)
        flushed = word.flushed_in_stream is not None
        if flushed and done["status"] == STATUS_ABORTED:
            # the flush aborted the word: its stream ran to its end only if it had started
            for name in ABORT_FIELDS:
                target = {"status": STATUS_ABORTED, "tp_found": 0, "corrected": 0}.get(name, want.get(name))
                if done[name] != target:
                    self.problem(f"{where}: aborted result {name} {done[name]}, expected {target}")
            if any(pulses):
                self.problem(f"{where}: pulses {pulses} for an aborted word")
            if word.flushed_in_stream:
                if word.data != data:
                    self.problem(f"{where}: stream begun before the flush sent {len(word.data)} bytes, "
                                 f"model {len(data)}, first difference at {first_difference(word.data, data)}")
                if word.ext and (ext is None or len(word.ext) != len(ext)):
                    self.problem(f"{where}: {len(word.ext)} extrinsic symbols in a flushed stream")
            elif word.data or word.ext:
                self.problem(f"{where}: {len(word.data)} bytes and {len(word.ext)} extrinsic symbols from a word "
                             f"whose stream had not started at the flush")
            return
        if flushed and not word.aborted_ok:
            self.problem(f"{where}: completed {done['status']} after the flush, expected ABORTED")
        for name in RESULT_FIELDS:
            if done[name] != want[name]:
                self.problem(f"{where}: result {name} {done[name]:#x}, model {want[name]:#x}")
        if word.data != data:
            self.problem(f"{where}: data {len(word.data)} bytes, model {len(data)}, first difference at "
                         f"{first_difference(word.data, data)}")
        if ext is None:
            if word.ext:
                self.problem(f"{where}: {len(word.ext)} extrinsic symbols, the model expects none")
        else:
            got = np.array(word.ext, dtype=np.int64).reshape(-1, 8)
            if got.shape != ext.shape or not np.array_equal(got, ext):
                rows = [j for j in range(min(len(got), len(ext))) if list(got[j]) != list(ext[j])]
                self.problem(f"{where}: extrinsic {len(got)} symbols, model {len(ext)}, differing at {rows[:6]}")
        names = ("ok", "screened", "failed")
        want_pulses = tuple(int(name == pulse) for name in names)
        if pulses != want_pulses:
            self.problem(f"{where}: pulses ok, screened, failed {pulses}, model {want_pulses}")

    def check_selection(self):
        if self.selection_valid is None:
            return
        valid = int(self.selection_valid.value)
        ready = int(self.selection_ready.value) if self.selection_ready is not None else 1
        if valid and not self.selection_held:
            self.selected.append(self.cycle)
        self.selection_held = bool(valid and not ready)

    # main loop

    async def run(self, words, dma_rate=1.0, ext_rate=1.0, done_rate=1.0, stall_burst=0, serial=False,
                  flush_at=None, present_in_flush=False, limit=None, on_cycle=None, no_wait=False,
                  withdraw_in_flush=False):
        """Send the words and check every one. serial waits for each word to complete before
        the next; flush_at(bench) returns True in a cycle that raises flush_abort, which then
        stays high until every word taken has completed. no_wait offers a word only in a
        cycle whose start ready is already high. withdraw_in_flush drops a waiting request
        in the first cycle of flush_abort, as the scheduler does, and offers it again after
        the flush."""
        dut, rng = self.dut, self.rng
        pending = deque(words)
        presented = None
        stall = {"dma": 0, "ext": 0, "done": 0}
        if limit is None:
            limit = 2000 + sum(3 * (3 * word.profile.n + 80 + (1 << word.eta) * (word.profile.nk + 50))
                               for word in words)
            if stall_burst or min(dma_rate, ext_rate, done_rate) < 1:
                limit = int(limit / max(0.1, min(dma_rate, ext_rate, done_rate))) + 40 * stall_burst * len(words)
        limit += self.cycle
        junk_due = False

        while pending or presented or self.flight:
            # the request changes only after the edge that took it
            if junk_due:
                self.drive_junk()
                junk_due = False

            if self.cycle >= limit:
                self.problem(f"watchdog: {len(pending)} words unsent, {len(self.flight)} in flight: "
                             + ", ".join(word.describe() for word in self.flight.values()))
                break

            # flush: raised by the test, lowered once every word taken has completed
            if not self.flush and flush_at is not None and self.flight and flush_at(self):
                self.flush = True
                self.flush_cycle = self.cycle
                self.flushes += 1
                for word in self.flight.values():
                    word.flushed_in_stream = word.data_start is not None or word.ext_start is not None
                    word.aborted_ok = self.done_held is not None and self.done_held["rob_idx"] == word.rob_idx
            elif self.flush and not self.flight:
                self.flush = False
            dut.flush_abort.value = int(self.flush)

            if self.flush and withdraw_in_flush and presented is not None:
                self.withdrawn.append((self.cycle, presented))
                pending.appendleft(presented)
                presented = None

            if presented is None and pending and (not self.flush or present_in_flush):
                # no_wait raises valid only while ready is already high, so no request waits
                if (not serial or not self.flight) and (not no_wait or int(dut.start_ready.value)):
                    presented = pending.popleft()
                    self.store(presented)
                    self.drive_request(presented)
            dut.start_valid.value = int(presented is not None)
            readies = {}
            for kind, rate in (("dma", dma_rate), ("ext", ext_rate), ("done", done_rate)):
                if stall[kind] > 0:
                    stall[kind] -= 1
                    readies[kind] = 0
                else:
                    readies[kind] = int(rng.random() < rate)
                    if not readies[kind] and stall_burst:
                        stall[kind] = rng.randint(0, stall_burst)
                getattr(dut, f"{kind}_ready").value = readies[kind]
            dut.ret_junk.value = rng.getrandbits(64)

            await Timer(1, unit="ns")

            if int(dut.ret_error.value):
                self.ret_errors += 1
            self.parity_counted += int(dut.parity_errors.value)
            self.check_selection()
            if presented is not None and int(dut.start_ready.value):
                if self.flush:
                    self.problem(f"{presented.describe()} taken during flush_abort")
                word, presented = presented, None
                word.take = self.cycle
                word.takes.append(self.cycle)
                self.takes.append((self.cycle, word))
                if word.rob_idx in self.flight:
                    self.problem(f"rob {word.rob_idx} taken twice")
                self.flight[word.rob_idx] = word
                junk_due = True
            self.offer_waiting = presented is not None
            self.check_stream("dma", int(dut.dma_valid.value), readies["dma"])
            self.check_stream("ext", int(dut.ext_valid.value), readies["ext"])
            self.check_done(readies["done"])
            if on_cycle is not None:
                on_cycle(self)

            await FallingEdge(dut.clk)
            self.cycle += 1

        dut.start_valid.value = 0
        dut.flush_abort.value = 0
        self.flush = False
        self.offer_waiting = False
        for kind in ("dma", "ext", "done"):
            getattr(dut, f"{kind}_ready").value = 0
        for word in words:
            if word.take is not None and word.done is None and not any("watchdog" in p for p in self.problems):
                self.problem(f"{word.describe()} never completed")

    async def settle(self, cycles=8):
        """Idle cycles, counting late parity reports."""
        for _ in range(cycles):
            await Timer(1, unit="ns")
            if int(self.dut.ret_error.value):
                self.ret_errors += 1
            self.parity_counted += int(self.dut.parity_errors.value)
            if int(self.dut.done_valid.value) or int(self.dut.dma_valid.value) or int(self.dut.ext_valid.value):
                self.problem("output while idle")
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def finish(self, copy_flips=0):
        """Parity count against the retention errors the bench returned and the copy words it
        flipped, each read at least once, then the report."""
        await self.settle()
        if copy_flips:
            if self.parity_counted < self.ret_errors + copy_flips:
                self.problem(f"parity_errors counted {self.parity_counted}, fewer than the {self.ret_errors} "
                             f"retention reads that returned an error and the {copy_flips} flipped copy words")
        elif self.parity_counted != self.ret_errors:
            self.problem(f"parity_errors counted {self.parity_counted}, the bench returned {self.ret_errors} "
                         f"retention reads with an error")
        self.report()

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


def first_difference(got, want):
    for index, (a, b) in enumerate(zip(got, want)):
        if a != b:
            return f"byte {index} ({a:#x}, model {b:#x})"
    return "the end" if len(got) != len(want) else "none"


# Storage of the decoder's copy banks, each word with its parity bit on top
COPY_BANKS = 4


def copy_banks(dut):
    return [dut.u_tp.g_copy[bank].u_ram.mem for bank in range(COPY_BANKS)]


def flip_copy(dut, address):
    """The parity bit of one address in every bank, which only the word in flight reads."""
    for array in copy_banks(dut):
        array[address].value = int(array[address].value) ^ (1 << (len(array[address]) - 1))


def copy_flipper(plan):
    """on_cycle hook: plan holds (word, moment, address, extra); the copy word is flipped
    once, when moment(bench, word) holds, and extra(bench, word) runs then."""
    done = set()

    def hook(bench):
        for word, moment, address, extra in plan:
            if id(word) in done or word.take is None or word.done is not None:
                continue
            if moment(bench, word):
                flip_copy(bench.dut, address)
                done.add(id(word))
                if extra is not None:
                    extra(bench, word)
    hook.done = done
    return hook


def after_load(bench, word):
    """The load has written every address and the collector has not read yet."""
    return bench.cycle == word.take + word.profile.n + 8


def at_selection(bench, word):
    return any(cycle >= word.take for cycle in bench.selected)


def in_stream(bench, word):
    return word.data_start is not None


def fail_reload(address):
    """Arm a retention error for the word's reload from its slot."""
    def extra(bench, word):
        bench.dut.ret_fault[word.slot * RET_SLOT_DEPTH + address].value = 1
    return extra


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    for name in ("flush_abort", "start_valid", "dma_ready", "ext_ready", "done_ready", "ret_junk"):
        getattr(dut, name).value = 0
    dut.screen_thr.value = SCREEN_THR
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def need(condition, text):
    """A property the stimulus must have, so that a case really is the case it names."""
    assert condition, f"stimulus: {text}"


def request_fields(rng, words, route=None, retried=False):
    """Route, list size, passes and flags of the requests, as the scheduler would send them."""
    for word in words:
        word.route = route or rng.randint(1, 3)
        if word.route == 3:
            word.list_size = rng.randint(1, 4)
            word.passes = rng.randint(1, 15)
        word.flags = (FLAG_COMBINED if rng.random() < 0.3 else 0) | (FLAG_RETRIED if retried else 0)
        if word.result.patterns[0].decoded and rng.random() < 0.5:
            # the hard path's screen may have sent it
            word.flags |= FLAG_SCREENED
    return words


def summary(dut, words, title):
    done = [word for word in words if word.done is not None]
    found = sorted({word.result.found for word in done})
    statuses = sorted({word.done["status"] for word in done})
    dut._log.info(f"{title}: {len(done)} of {len(words)} words completed, TP_FOUND {found}, statuses {statuses}")


def ext_code(rng, entry, **extra):
    return code(*entry, ext_en=1, beta=rng.randrange(128), **extra)


# Tests

@cocotb.test()
async def test_codes(dut):
    """Codewords with t + 1 to t + 4 errors in five codes, eta 1 to 4, with and without
    extrinsic output: every byte, symbol, result field and pulse."""
    await start(dut)
    rng = seeded("codes")
    words = []
    for entry in (RS255, RS40, RS24, RS60, RS97):
        for number in range(scaled(6, 2) if entry != RS255 else scaled(3, 1)):
            profile = ext_code(rng, entry) if number % 2 == 0 else code(*entry)
            eta = 1 + (number + rng.randrange(4)) % ETA_MAX
            extra = rng.randint(1, eta)
            repair = rng.randint(extra, eta)
            words.append(planted_word(rng, profile, eta, SCREEN_THR, repair=repair,
                                      whole=profile.t + extra - repair, name=f"t+{extra}"))
    for eta in range(1, ETA_MAX + 1):
        words.append(planted_word(rng, ext_code(rng, RS40), eta, SCREEN_THR, repair=eta, whole=4, name="eta"))
    request_fields(rng, words)
    for word in words:
        need(word.result.found >= 1 and word.result.status == STATUS_OK, f"{word.describe()} decodes")
    need({word.eta for word in words} == {1, 2, 3, 4}, "every eta")
    bench = Bench(dut, rng)
    await bench.run(words[:3], serial=True)
    await bench.run(words[3:], dma_rate=0.8, ext_rate=0.7, done_rate=0.8, stall_burst=4)
    await bench.finish()
    summary(dut, words, "codes")


@cocotb.test()
async def test_erasures(dut):
    """ERASE_EN profiles with erasures and errors beyond 2e + f <= n - k that the flips repair,
    f up to n - k - 3, the most that reaches the fallback. A word whose codewords the erasure
    guard drops completes with TP_FOUND 0."""
    await start(dut)
    rng = seeded("erasures")
    words = []
    for entry, most, count in ((RS255, 30, scaled(3, 1)), (RS40, 6, scaled(6, 3)), (RS60, 14, scaled(6, 3))):
        for number in range(count):
            profile = code(*entry, erase_en=1, erase_max=most, ext_en=number % 2, beta=rng.randrange(128))
            eta = 1 + (number + rng.randrange(4)) % ETA_MAX
            f = rng.randint(1, most - 1)
            room = (profile.nk - f) // 2
            extra = rng.randint(1, eta)
            repair = rng.randint(extra, eta)
            words.append(planted_word(rng, profile, eta, SCREEN_THR, repair=repair,
                                      whole=max(0, room + extra - repair), erasures=f, name=f"f {f}"))
        profile = code(*entry, erase_en=1, erase_max=most, ext_en=1, beta=rng.randrange(128))
        words.append(planted_word(rng, profile, 4, SCREEN_THR, repair=1, erasures=most - 1,
                                  name="n - k - 3 erasures"))
    # a position with all sums 0 on a profile without ERASE_EN is not erased and can be tested
    plain = code(*RS40, ext_en=1, beta=9)
    word = planted_word(rng, plain, 3, SCREEN_THR, repair=1, whole=4, name="zero sums, no ERASE_EN")
    word.sums[rng.randrange(40)] = [0] * 8
    words.append(word)
    request_fields(rng, words)
    for word in words[:-1]:
        dropped = any(getattr(outcome, "guarded", False) for outcome in word.result.patterns)
        need(word.result.erased and (word.result.found >= 1 or dropped),
             f"{word.describe()} has erasures and decodes")
    need(sum(word.result.found >= 1 for word in words) * 2 >= len(words), "most words decode")
    bench = Bench(dut, rng)
    await bench.run(words, dma_rate=0.7, ext_rate=0.8, stall_burst=3)
    await bench.finish()
    summary(dut, words, "erasures")


@cocotb.test()
async def test_equal_reliabilities(dut):
    """Every bit equally reliable: test positions 0 to eta - 1, ties in M broken by the lower pattern."""
    await start(dut)
    rng = seeded("equal")
    words = []
    for entry in (RS40, RS24, RS255):
        for eta in range(1, ETA_MAX + 1):
            if entry == RS255 and eta % 2:
                continue
            profile = ext_code(rng, entry)
            words.append(equal_word(rng, profile, eta, SCREEN_THR, rng.choice([1, 20, 127]), rng.randint(1, eta),
                                    profile.t, name="all equal"))
        words.append(equal_word(rng, ext_code(rng, entry), 4, SCREEN_THR, 20, 0, 0, name="all equal codeword"))
    request_fields(rng, words)
    for word in words:
        need(word.result.tests == list(range(word.eta)), "tests are the lowest indices")
    bench = Bench(dut, rng)
    await bench.run(words, dma_rate=0.9, done_rate=0.7)
    await bench.finish()
    summary(dut, words, "equal reliabilities")


@cocotb.test()
async def test_several_patterns(dut):
    """A codeword that every pattern gives (TP_FOUND 1), two codewords from neighbouring
    patterns, and high-rate codes with more than five codewords and ties in M."""
    await start(dut)
    rng = seeded("several")
    words = []
    for entry in (RS40, RS24, RS255):
        profile = ext_code(rng, entry)
        words.append(planted_word(rng, profile, 4, SCREEN_THR, whole=profile.t - 4, name="all patterns agree"))
    for entry in (RS24, RS40, RS60):
        for eta in (2, 4):
            words.append(between_word(rng, ext_code(rng, entry), eta, SCREEN_THR))
    for entry, magnitude in (((0x11D, 0, 40, 38), 2), ((0x11D, 0, 40, 36), 2), ((0x12B, 3, 12, 8), 3),
                             ((0x11D, 0, 255, 253), 2)):
        for _ in range(scaled(4, 2) if entry[2] < 255 else 1):
            words.append(random_small_word(rng, ext_code(rng, entry), 4, 200, magnitude))
    request_fields(rng, words)
    need(any(word.result.found == 1 and word.result.codewords[0].patterns == list(range(16)) for word in words),
         "a codeword found by every pattern")
    need(any(word.result.found > 5 for word in words), "more than five codewords")
    need(any(len({c.metric for c in word.result.candidates}) < len(word.result.candidates) for word in words),
         "a tie in M within C")
    bench = Bench(dut, rng)
    await bench.run(words, dma_rate=0.6, ext_rate=0.6, done_rate=0.6, stall_burst=6)
    await bench.finish()
    summary(dut, words, "several patterns")


@cocotb.test()
async def test_no_pattern(dut):
    """No pattern decodes: FAILED, TP_FOUND 0, the hard decisions and no extrinsic."""
    await start(dut)
    rng = seeded("none")
    words = []
    for entry in (RS255, RS40, RS24, RS60):
        profile = ext_code(rng, entry)
        for eta in (1, 4):
            words.append(planted_word(rng, profile, eta, SCREEN_THR, whole=profile.nk - 2, name="far from any"))
    request_fields(rng, words)
    for word in words:
        need(word.result.found == 0, f"{word.describe()} decodes nothing")
    bench = Bench(dut, rng)
    await bench.run(words, dma_rate=0.8)
    await bench.finish()
    summary(dut, words, "no pattern")


@cocotb.test()
async def test_screen(dut):
    """The screen refuses the winner when every change outside erasures is at or above
    SCREEN_THR (pattern 0's correction among them), and lets one with a weak change through."""
    await start(dut)
    rng = seeded("screen")
    words = []
    for entry in (RS40, RS24, RS60, RS255):
        profile = ext_code(rng, entry)
        for eta in (1, 3, 4):
            word = planted_word(rng, profile, eta, SCREEN_THR, whole=rng.randint(1, profile.t), decoys=eta,
                                strong=(SCREEN_THR + 4, 100), whole_strong=(SCREEN_THR, 60), name="strong errors")
            words.append(word)
    request_fields(rng, words)
    for word in words:
        word.flags |= FLAG_SCREENED
        need(word.result.screened, f"{word.describe()} is refused by the screen")
        need(word.result.winner.pattern == 0, "the winner is pattern 0's")
    # the same words one below the threshold pass
    low = [planted_word(rng, ext_code(rng, RS40), 2, SCREEN_THR, whole=2, decoys=2,
                        strong=(SCREEN_THR + 4, 100), whole_strong=(SCREEN_THR - 1, SCREEN_THR - 1), name="weak")
           for _ in range(3)]
    request_fields(rng, low)
    for word in low:
        need(not word.result.screened and word.result.status == STATUS_OK, "a weak change passes")
    bench = Bench(dut, rng)
    await bench.run(words + low, dma_rate=0.8, done_rate=0.8)
    await bench.finish()
    summary(dut, words + low, "screen")


@cocotb.test()
async def test_rs3_1(dut):
    """RS(3,1) with eta 3: every position a test position, k = 1, n = 2t + 1."""
    await start(dut)
    rng = seeded("rs3")
    words = []
    for poly, fcr in ((0x11D, 0), (0x11D, 1), (0x12B, 120), (0x163, 255)):
        for number in range(scaled(8, 4)):
            profile = code(poly, fcr, 3, 1, ext_en=number % 2, beta=rng.randrange(128))
            kind = number % 4
            if kind == 0:
                word = planted_word(rng, profile, 3, SCREEN_THR, repair=2, decoys=1, name="two bit errors")
            elif kind == 1:
                word = planted_word(rng, profile, 3, SCREEN_THR, repair=1, whole=1, decoys=1, name="bit and symbol")
            elif kind == 2:
                word = between_word(rng, profile, 3, SCREEN_THR)
            else:
                word = random_small_word(rng, profile, 3, SCREEN_THR, 127, name="random")
            words.append(word)
    request_fields(rng, words)
    for word in words:
        need(sorted(word.result.tests) == [0, 1, 2], "every position tested")
    need(any(word.result.found >= 2 for word in words), "several codewords")
    bench = Bench(dut, rng)
    await bench.run(words, dma_rate=0.7, ext_rate=0.7, done_rate=0.7, stall_burst=3)
    await bench.finish()
    summary(dut, words, "RS(3,1)")


def fault_words(rng, count, entries=(RS40, RS24, RS60)):
    """Words that the model releases OK, for the parity cases."""
    words = []
    for number in range(count):
        entry = entries[number % len(entries)]
        profile = ext_code(rng, entry) if number % 2 == 0 else code(*entry)
        eta = rng.randint(1, 4)
        words.append(planted_word(rng, profile, eta, SCREEN_THR, repair=eta, whole=profile.t - eta + 1 if
                                  profile.t >= eta else 0, name="fault"))
    request_fields(rng, words)
    for word in words:
        word.flags &= ~FLAG_SCREENED
        need(word.result.status == STATUS_OK, f"{word.describe()} is released OK")
    return words


@cocotb.test()
async def test_parity_restart(dut):
    """One retention parity error in the load: the word restarts, carries retried and its
    result is still exact. A second error on the reload: FAILED, poisoned and retried,
    the hard decisions and no extrinsic."""
    await start(dut)
    rng = seeded("restart")
    once = fault_words(rng, scaled(6, 3))
    for word in once:
        word.ret_faults = {rng.randrange(word.profile.n): 1}
        word.fault = "restart"
    twice = fault_words(rng, scaled(6, 3))
    for word in twice:
        address = rng.randrange(word.profile.n)
        word.ret_faults = {address: 2}
        word.fault = "poison"
    bench = Bench(dut, rng)
    await bench.run(once + twice, serial=True)
    mixed = fault_words(rng, scaled(8, 4)) + fault_words(rng, scaled(4, 2))
    for number, word in enumerate(mixed):
        if number % 3 == 0:
            word.ret_faults = {rng.randrange(word.profile.n): 1}
            word.fault = "restart"
        elif number % 3 == 1:
            word.ret_faults = {rng.randrange(word.profile.n): 2}
            word.fault = "poison"
    await bench.run(mixed, dma_rate=0.7, ext_rate=0.7, done_rate=0.7, stall_burst=4)
    await bench.finish()
    summary(dut, once + twice + mixed, "parity restart")


@cocotb.test()
async def test_parity_retried_request(dut):
    """A word whose request already carries retried is poisoned at its first parity error;
    without an error it completes as usual with retried."""
    await start(dut)
    rng = seeded("retried")
    words = fault_words(rng, scaled(6, 3))
    for number, word in enumerate(words):
        word.flags |= FLAG_RETRIED
        if number % 3 != 2:
            word.ret_faults = {rng.randrange(word.profile.n): 1}
            word.fault = "poison"
    bench = Bench(dut, rng)
    await bench.run(words, dma_rate=0.8)
    await bench.finish()
    summary(dut, words, "retried request")


async def copy_case(dut, seed, cases):
    """Serial words, each with one copy word flipped at the moment its case names."""
    await start(dut)
    rng = seeded(seed)
    plan = []
    words = []
    for number in range(scaled(3, 2)):
        for case in cases:
            # the release stream can read ahead of its output, so a flip made at its first
            # byte is placed at the last symbol of a long word
            entry = RS255 if case == "stream" else (RS40, RS24, RS60)[number % 3]
            word = fault_words(rng, 1, entries=(entry,))[0]
            word.name = case
            n = word.profile.n
            if case == "collector":
                differences = [j for j in range(n) if word.result.winner.word[j] != word.result.positions.hard[j]]
                plan.append((word, after_load, rng.choice(differences), None))
                word.fault = "restart"
            elif case == "check":
                plan.append((word, at_selection, rng.randrange(n), None))
                word.fault = "restart"
            elif case == "check then reload":
                address = rng.randrange(n)
                plan.append((word, at_selection, rng.randrange(n), fail_reload(address)))
                word.fault = "poison"
            elif case == "retried request":
                word.flags |= FLAG_RETRIED
                plan.append((word, at_selection, rng.randrange(n), None))
                word.fault = "poison after selection"
            else:
                plan.append((word, in_stream, n - 1, None))
                word.fault = "stream"
            words.append(word)
    bench = Bench(dut, rng)
    hook = copy_flipper(plan)
    await bench.run(words, serial=True, dma_rate=0.7, ext_rate=0.7, on_cycle=hook)
    assert len(hook.done) == len(words), f"{len(hook.done)} of {len(words)} copy flips made"
    await bench.finish(copy_flips=len(words))
    summary(dut, words, "copy parity")


@cocotb.test()
async def test_parity_copy(dut):
    """Parity errors in the decoder's own copy: read by the collector at a difference of the
    winner (restart, retried, exact), read by the release check (restart), and a
    release-check error whose reload then meets a retention error (poisoned and retried,
    TP_FOUND 0 since the second error comes before the second selection)."""
    await copy_case(dut, "copy", ("collector", "check", "check then reload"))


@cocotb.test()
async def test_parity_after_selection(dut):
    """Parity errors after the selection: a release-check error on a request that already
    carries retried (poisoned and retried at once) and an error in the release stream
    (poisoned, not retried, every byte and extrinsic symbol still sent). TP_FOUND is 0 only
    on a word poisoned before its selection, so both keep the model's TP_FOUND."""
    await copy_case(dut, "after selection", ("retried request", "stream"))


@cocotb.test()
async def test_back_to_back(dut):
    """Mixed words back to back with back-pressure on every sink: nothing lost or duplicated."""
    await start(dut)
    rng = seeded("b2b")
    entries = (RS40, RS24, RS60, RS3, (0x163, 9, 12, 2))
    words = []
    for _ in range(scaled(50, 16)):
        entry = rng.choice(entries)
        profile = ext_code(rng, entry) if rng.random() < 0.5 else code(*entry)
        eta = rng.randint(1, min(ETA_MAX, profile.n))
        kind = rng.randrange(3)
        if kind == 0:
            words.append(planted_word(rng, profile, eta, SCREEN_THR, repair=rng.randint(0, eta), whole=profile.t,
                                      name="near"))
        elif kind == 1 and profile.n > 3:
            words.append(between_word(rng, profile, eta, SCREEN_THR))
        else:
            words.append(random_small_word(rng, profile, eta, SCREEN_THR, rng.choice([2, 20, 127])))
    words += [planted_word(rng, ext_code(rng, RS255), 4, SCREEN_THR, repair=2, whole=17, name="wide")
              for _ in range(scaled(3, 1))]
    rng.shuffle(words)
    request_fields(rng, words)
    bench = Bench(dut, rng)
    await bench.run(words, dma_rate=0.4, ext_rate=0.5, done_rate=0.5, stall_burst=30)
    fast = [planted_word(rng, code(*rng.choice(entries[:3])), 4, SCREEN_THR, repair=1, whole=3, name="fast")
            for _ in range(scaled(16, 8))]
    request_fields(rng, fast)
    await bench.run(fast)
    await bench.finish()
    summary(dut, words + fast, "back to back")


def stage_flush(stage):
    """flush_at for a word in the given stage of the first word in flight."""
    def when(bench):
        words = sorted(bench.flight.values(), key=lambda word: word.take)
        if not words:
            return False
        word = words[0]
        if stage == "load":
            return bench.cycle >= word.take + word.profile.n // 2
        if stage == "patterns":
            return bench.cycle >= word.take + word.profile.n + 60
        if stage == "stream":
            return word.data_start is not None and len(word.data) >= 1
        if stage == "done":
            return bench.done_held is not None
        return False
    return when


async def flush_stages(dut, rng, bench, offered):
    """A flush with the first word in the load, in the patterns, in its release stream and
    with its result held, each with words behind it; with ``offered`` a further request waits
    at the start handshake through the flush."""
    for stage in ("load", "patterns", "stream", "done"):
        for entry in (RS255, RS40):
            victims = [planted_word(rng, ext_code(rng, entry), 4, SCREEN_THR, repair=2, whole=code(*entry).t,
                                    name=f"flushed in {stage}")]
            victims += [planted_word(rng, code(*RS24), 3, SCREEN_THR, repair=1, whole=6, name="behind")
                        for _ in range(2)]
            request_fields(rng, victims)
            late = []
            if offered:
                late = [planted_word(rng, code(*RS40), 2, SCREEN_THR, repair=1, whole=4, name="offered in the flush")]
                request_fields(rng, late)
            rates = {"done_rate": 0.1 if stage == "done" else 1.0, "dma_rate": 0.3 if stage == "stream" else 1.0}
            flushes = bench.flushes
            await bench.run(victims + late, flush_at=stage_flush(stage), present_in_flush=offered, **rates,
                            limit=20000, no_wait=not offered)
            need(bench.flushes > flushes, f"the flush in {stage} came")
            dut._log.info(f"flush in {stage}, {label_entry(entry)}: flush in cycle {bench.flush_cycle}, "
                          + ", ".join(f"{word.name} {word.done['status'] if word.done else None}"
                                      for word in victims + late))


@cocotb.test()
async def test_flush(dut):
    """flush_abort with a word in the load, in the patterns, in its release stream and with
    its result held, with words behind it, and at random cycles of a stream with restarts:
    each word completes once, ABORTED (a stream already begun runs to its end, a result
    already offered stays), and clean words follow. A word is offered only while the
    decoder is ready for it, so no request waits at the start handshake when the flush
    comes (test_flush_offered has that case)."""
    await start(dut)
    rng = seeded("flush")
    bench = Bench(dut, rng)
    await flush_stages(dut, rng, bench, offered=False)
    words = fault_words(rng, scaled(30, 12))
    for number, word in enumerate(words):
        if number % 5 == 0:
            word.ret_faults = {rng.randrange(word.profile.n): 1}
            word.fault = "restart"
    flushes = []

    def random_flush(bench):
        if len(bench.flight) >= 2 and rng.random() < 0.01:
            flushes.append(bench.cycle)
            return True
        return False

    await bench.run(words, dma_rate=0.6, ext_rate=0.6, done_rate=0.6, stall_burst=6, flush_at=random_flush,
                    no_wait=True)
    dut._log.info(f"random flushes in cycles {flushes}")
    need(flushes, "a random flush came")
    clean = fault_words(rng, 4)
    await bench.run(clean, dma_rate=0.8)
    await bench.finish()
    for word in clean:
        assert word.done is not None and word.done["status"] == STATUS_OK, f"{word.describe()} after the flushes"


@cocotb.test()
async def test_flush_offered(dut):
    """As test_flush's stages, with a request held at the start handshake through the flush:
    it is not taken during flush_abort and completes normally after it."""
    await start(dut)
    rng = seeded("flush offered")
    bench = Bench(dut, rng)
    await flush_stages(dut, rng, bench, offered=True)
    await bench.finish()


@cocotb.test()
async def test_flush_withdrawn(dut):
    """A request that has waited at the start handshake for 1, 4 or 60 cycles, behind an
    RS(255,223) or RS(40,32) word and the words taken after it, is withdrawn in the first
    cycle of flush_abort, as the scheduler withdraws it: it is not taken during the flush, the
    words in flight complete ABORTED, and the request offered again after the flush completes
    as the model says."""
    await start(dut)
    rng = seeded("flush withdrawn")
    bench = Bench(dut, rng)
    for waited in (1, 4, 60):
        for entry in (RS255, RS40):
            words = [planted_word(rng, ext_code(rng, entry), 4, SCREEN_THR, repair=2, whole=code(*entry).t,
                                  name="in flight")]
            words += [planted_word(rng, code(*RS40), 2, SCREEN_THR, repair=1, whole=4, name="waiting")
                      for _ in range(5)]
            request_fields(rng, words)
            waits = {"cycles": 0, "flushed": False}

            def flush_at(bench, waits=waits, waited=waited):
                waits["cycles"] = waits["cycles"] + 1 if bench.offer_waiting else 0
                if waits["flushed"] or waits["cycles"] < waited:
                    return False
                waits["flushed"] = True
                return True

            withdrawn, flushes = len(bench.withdrawn), bench.flushes
            await bench.run(words, flush_at=flush_at, withdraw_in_flush=True, limit=40000)
            need(bench.flushes == flushes + 1, f"one flush with a request waiting {waited} cycles")
            need(len(bench.withdrawn) == withdrawn + 1, "the flush withdrew a waiting request")
            cycle, word = bench.withdrawn[-1]
            need(cycle == bench.flush_cycle, "the request was withdrawn in the first cycle of the flush")
            dut._log.info(f"{label_entry(entry)}: request withdrawn after waiting {waited} cycles, flush in cycle "
                          f"{bench.flush_cycle}; " + ", ".join(
                              f"{item.name} {item.done['status'] if item.done else None}" for item in words))
            assert word.done is not None and word.done["status"] != STATUS_ABORTED, \
                f"{word.describe()}: the withdrawn request did not complete normally after the flush"
    await bench.finish()


def label_entry(entry):
    return f"RS({entry[2]},{entry[3]})"


@cocotb.test()
async def test_cycles(dut):
    """Take to selection at RS(255,223) with eta 4 on an idle decoder within 1,200 cycles,
    and within twice that with one restart."""
    await start(dut)
    rng = seeded("cycles")
    wide = code(*RS255)
    words = [planted_word(rng, wide, 4, SCREEN_THR, repair=2, whole=17, name="t+3") for _ in range(scaled(4, 2))]
    words.append(planted_word(rng, wide, 4, SCREEN_THR, name="codeword"))
    words.append(planted_word(rng, wide, 4, SCREEN_THR, whole=30, name="no pattern"))
    words.append(planted_word(rng, wide, 4, SCREEN_THR, whole=12, name="every pattern"))
    request_fields(rng, words)
    restarted = [planted_word(rng, wide, 4, SCREEN_THR, repair=2, whole=17, name="restarted") for _ in range(2)]
    request_fields(rng, restarted)
    for word in restarted:
        word.flags &= ~FLAG_SCREENED
        word.ret_faults = {rng.randrange(255): 1}
        word.fault = "restart"
    bench = Bench(dut, rng)
    assert bench.selection_valid is not None, "the selection handshake of the decoder is not visible"
    latency = []
    for word in words + restarted:
        bench.selected.clear()
        await bench.run([word], serial=True)
        chosen = [cycle for cycle in bench.selected if cycle >= word.take]
        assert chosen, f"{word.describe()}: no selection seen"
        latency.append(chosen[-1] - word.take)
        dut._log.info(f"{word.name}: take to selection {chosen[-1] - word.take} cycles "
                      f"({len(chosen)} selections), TP_FOUND {word.result.found}")
    await bench.finish()
    plain, again = latency[:len(words)], latency[len(words):]
    dut._log.info(f"RS(255,223) eta 4, idle decoder: take to selection {min(plain)}..{max(plain)} cycles "
                  f"(requirement {SELECTION_CYCLES_MAX}); with one restart {min(again)}..{max(again)} "
                  f"(requirement {2 * SELECTION_CYCLES_MAX})")
    assert max(plain) <= SELECTION_CYCLES_MAX, f"take to selection {max(plain)} cycles"
    assert max(again) <= 2 * SELECTION_CYCLES_MAX, f"take to selection with a restart {max(again)} cycles"


@cocotb.test()
async def test_cycles_back_to_back(dut):
    """Words back to back at RS(255,223) with eta 4 and every sink ready: a take at least
    every 680 cycles once the decoder is full."""
    await start(dut)
    rng = seeded("interval")
    wide = code(*RS255)
    words = [planted_word(rng, wide, 4, SCREEN_THR, repair=rng.randint(0, 4), whole=rng.randint(12, 18),
                          name="stream") for _ in range(scaled(12, 7))]
    request_fields(rng, words)
    bench = Bench(dut, rng)
    await bench.run(words)
    await bench.finish()
    intervals = [later.take - earlier.take for earlier, later in zip(words, words[1:])]
    # the load takes the first words while the patterns run, so the rate shows from the third on
    steady = intervals[2:]
    dut._log.info(f"RS(255,223) eta 4, back to back: take intervals {intervals}, from the third on "
                  f"{min(steady)}..{max(steady)} cycles, from the fourth on {min(steady[1:])}..{max(steady[1:])} "
                  f"(requirement {TAKE_INTERVAL_MAX})")
    assert max(steady) <= TAKE_INTERVAL_MAX, f"take interval {max(steady)} cycles"
