"""Test-pattern fallback at the block: hand-over, parity retries, copy banks, flush, reset, a full
fallback queue and the commit rule, every record against the model."""

import sys
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge, Timer  # noqa: E402

from model import channel  # noqa: E402
from model import hard as hard_decoder  # noqa: E402
from model.profiles import REJECT_NONE, REJECT_TP_ETA, STATE_INVALID, STATE_VALID, CompiledProfile  # noqa: E402
from model.profiles import ProfileFields  # noqa: E402
from model.hard import PATH_BYPASS, PATH_SOFT, STATUS_ABORTED, STATUS_FAILED, STATUS_OK  # noqa: E402
from model.records import FLAG_POISONED, FLAG_RETRIED, FLAG_SCREENED  # noqa: E402
from model.soft_pass import soft_decode_memo  # noqa: E402
from model.test_pattern import ROUTE_BYPASS, ROUTE_ENGINE_FAILURE, ROUTE_LIST_ZERO, tp_decode  # noqa: E402
from model.top_model import IRQ_PARITY, TP_STAGE_CHECK, frame_beats  # noqa: E402

import cover_points as coverage  # noqa: E402
import tb  # noqa: E402
from codes import encode  # noqa: E402
from flush_bench import FlushDriver  # noqa: E402
from sizes import scaled  # noqa: E402
from tb import ID, IRQ_ENABLE, IRQ_STATUS, TP_COPY_BANKS, WATCHDOG, start_bench, standard_setup  # noqa: E402

SCREEN = 0x18
STRONG = 20
ID_VALUE = 0x43520100

RS40_ENGINE = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2, budget=640, max_list=1, stop_rule=0,
                            overload=0, ext_en=1, beta=16, tp_eta=4)
RS40_LIST0 = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2, max_list=0, overload=0, ext_en=1, beta=21,
                           tp_eta=4)
RS255_LIST0 = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=1, max_list=0, overload=0, tp_eta=4)

# the scheduler's fallback queue
TP_QUEUE_DEPTH = 4

# retention store, one RAM per slot, the LLR sums in bits 63:0 and parity above them
RETENTION_SLOTS = 22
RETENTION = "u_retention.g_bank[{slot}].u_ram.mem"
LLR_MASK = (1 << 64) - 1


# Words

def chase_word(fields, rng, weak, strong):
    """LLRs of a codeword with ``weak`` single-bit errors at the least reliable bits (magnitude 1
    or 2, the other bits strong) and ``strong`` whole-symbol errors at full magnitude."""
    codeword = np.asarray(encode(fields, [int(v) for v in rng.integers(0, 256, fields.k)]), dtype=np.int64)
    llrs = channel.clean_llrs(codeword, STRONG).astype(np.int64)
    positions = rng.choice(fields.n, weak + strong, replace=False)
    for position in positions[:weak]:
        bit = int(rng.integers(0, 8))
        llrs[position][bit] = -np.sign(llrs[position][bit]) * int(rng.integers(1, 3))
    for position in positions[weak:]:
        value = int(codeword[position]) ^ int(rng.integers(1, 256))
        bits = channel.symbol_bits([value])[0]
        llrs[position] = np.where(bits == 1, -STRONG, STRONG)
    return llrs


def outcomes(fields, llrs, screen=SCREEN):
    """(hard result, soft result or None, fallback result) from the models."""
    profile = CompiledProfile(fields)
    hard = [int(v) for v in hard_decoder.hard_decisions(llrs)]
    reliability = [int(v) for v in hard_decoder.reliabilities(llrs)]
    result = hard_decoder.decode(profile, hard, reliability, screen)
    soft = None
    if fields.max_list >= 1:
        prof = {"poly": fields.poly, "fcr": fields.fcr, "n": fields.n, "k": fields.k, "budget": fields.budget,
                "max_list": fields.max_list, "stop_rule": "B" if fields.stop_rule else "A",
                "erase_en": bool(fields.erase_en)}
        soft = soft_decode_memo(llrs, prof, result.syndromes)
    return result, soft, tp_decode(profile, llrs, fields.tp_eta, screen)


def fallback_words(fields, rng, count, weak, strong, engine_fails=True, tp_ok=True):
    """Words that fail on the hard path (and in the engine when asked) and that the fallback
    releases OK, or decodes nothing when tp_ok is False."""
    words = []
    for _ in range(400 * count):
        llrs = chase_word(fields, rng, weak, strong)
        hard, soft, tp = outcomes(fields, llrs)
        if hard.status == STATUS_OK:
            continue
        if engine_fails and soft is not None and soft.status == "OK":
            continue
        if (tp.status == STATUS_OK) != tp_ok:
            continue
        words.append(llrs)
        if len(words) == count:
            return words
    raise AssertionError(f"stimulus: only {len(words)} of {count} words for {fields}")


def send(bench, index, fields, words, tag=0):
    for start in range(0, len(words), fields.depth):
        bench.send_beats(frame_beats(words[start:start + fields.depth], tag=(tag + start // fields.depth) & 0xFFFF,
                                     profile=index))


def fallback_records(bench, route=None):
    return [record for record in bench.records if record.tp_route and (route is None or record.tp_route == route)]


# Words in the fallback

# Fields of tp_req_t from its low end, as cbt_pkg and cbt_tp_pkg declare them:
# the fallback's own fields, the escalation request up to its context, then
# the context (hard slot of HARD_SLOT_W, retention slot, ROB index, sequence
# number) and the start of the word header (poisoned, incomplete, length
# error, copies, codeword index, tag)
REQ_FIELDS = (("passes", 4), ("list_size", 3), ("route", 2), ("eta", 3), ("erasures", 8), ("corrected", 8),
              ("flags", 7), ("reason", 2), ("syndromes", 256), ("hard_slot", 3), ("ret_slot", 5), ("rob_idx", 6),
              ("seq", 32), ("poisoned", 1), ("incomplete", 1), ("length_error", 1), ("copies", 2), ("cw_index", 3),
              ("tag", 16))
REQ_LSB = {name: sum(width for _, width in REQ_FIELDS[:number]) for number, (name, _) in enumerate(REQ_FIELDS)}
REQ_WIDTH = dict(REQ_FIELDS)


def request_field(value, name):
    return value >> REQ_LSB[name] & ((1 << REQ_WIDTH[name]) - 1)


class HeldWatch:
    """Sequence number and route of every word pushed into the fallback queue, from the scheduler's push.

    A word that was pushed before a flush and completes ABORTED was held by
    the fallback at the flush, since a word the fallback had finished is
    final and keeps its result. Its record carries TP_ROUTE 0, so the route
    comes from the push.
    """

    def __init__(self, bench):
        self.bench = bench
        sched = bench.dut.u_esc_sched
        self.push = sched.tp_push
        self.request = sched.tp_push_req
        self.routes = {}
        self.at_flush = {}
        self.wrong = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        bench = self.bench
        while True:
            await FallingEdge(bench.dut.clk)
            if bench.in_reset:
                self.routes = {}
                continue
            if not int(self.push.value):
                continue
            value = int(self.request.value)
            route = request_field(value, "route")
            seq = request_field(value, "seq")
            # A misread field shows up as a word the model never sends to the fallback by that route, or
            # as another frame's tag and codeword index.
            if (seq >= len(bench.model.words) or route not in bench.model.tp_routes(bench.model.words[seq])
                    or (request_field(value, "tag"), request_field(value, "cw_index"))
                    != (bench.model.words[seq].tag, bench.model.words[seq].cw)):
                self.wrong.append((bench.cycle, seq, route))
                continue
            self.routes[seq] = route
            # Route 1 depends on load, so the model takes it here rather than at the record, in time for
            # a parity error in the fallback and for the counters of a flush.
            word = bench.model.words[seq]
            if (route == ROUTE_BYPASS and (word.outcome != "test-pattern" or word.tp_route != route)
                    and bench.bypass_allowed(word)):
                bench.model.mark_test_pattern(word, ROUTE_BYPASS)

    def pushed(self, route):
        return [seq for seq, pushed_route in self.routes.items() if pushed_route == route]

    def flush(self):
        """At the flush write: the words pushed so far that have no record yet."""
        issued = len(self.bench.records)
        self.at_flush = {seq: route for seq, route in self.routes.items() if seq >= issued}

    def stop(self):
        self.task.cancel()
        self.bench.check(not self.wrong, f"pushes (cycle, seq, route) that the model rules out: {self.wrong[:4]}")

    def aborted(self):
        """Routes of the words held at the flush that completed ABORTED, each sampled as a cover point."""
        bench = self.bench
        self.stop()
        routes = {}
        for seq, route in sorted(self.at_flush.items()):
            if seq < len(bench.records) and bench.records[seq].status == STATUS_ABORTED:
                coverage.sample_tp_outcome(route, "aborted")
                routes[seq] = route
        return routes


async def cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)


async def first_cycle_read(bench, what):
    """An APB read of ID whose setup phase is the first cycle after ``what`` ended."""
    await Timer(1, "ps")
    rdata, error, _ = await bench.apb(ID, setup_now=True)
    bench.check(rdata == ID_VALUE and not error, f"ID read in the first cycle after {what}: {rdata:#x}, "
                f"pslverr {int(error)}")


# Commit rule

@cocotb.test()
async def test_commit_tp_eta(dut):
    """Rule 9 at commit: RS(3,1) takes TP_ETA 3 and rejects 4 with reason 9, RS(33,1) with
    ERASE_EN and ERASE_MAX 30 takes 3 and rejects 4; a word of RS(3,1) with TP_ETA 3 goes
    through the fallback."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    rs3 = ProfileFields(poly=0x1D, fcr=0, n=3, k=1, depth=1, max_list=0, ext_en=1, beta=5, tp_eta=3)
    rs33 = ProfileFields(poly=0x1D, fcr=0, n=33, k=1, depth=1, max_list=0, erase_en=1, erase_max=30, tp_eta=3)
    cases = [(2, rs3.with_(tp_eta=4), STATE_INVALID, REJECT_TP_ETA), (3, rs33, STATE_VALID, REJECT_NONE),
             (4, rs33.with_(tp_eta=4), STATE_INVALID, REJECT_TP_ETA), (1, rs3, STATE_VALID, REJECT_NONE)]
    await standard_setup(bench, {})
    for index, fields, state, reason in cases:
        value = await bench.program_profile(index, fields)
        bench.check(value & 3 == state and value >> 4 & 0xF == reason,
                    f"profile {index} ({fields.n},{fields.k}) TP_ETA {fields.tp_eta}: PSTATE {value:#x}, "
                    f"specification state {state} reason {reason}")
        dut._log.info(f"commit RS({fields.n},{fields.k}) ERASE_MAX {fields.erase_max} TP_ETA {fields.tp_eta}: "
                      f"PSTATE {value:#x}")
    words = fallback_words(rs3, rng, 4, weak=2, strong=0, engine_fails=False)
    send(bench, 1, rs3, words, tag=0x300)
    await bench.drain(bound=20000)
    routes = [record.tp_route for record in bench.records]
    bench.check(routes == [ROUTE_LIST_ZERO] * 4, f"RS(3,1) records have routes {routes}")
    bench.check(all(record.status == STATUS_OK for record in bench.records), "RS(3,1) words not released OK")
    await bench.finish()


# Hand-over

@cocotb.test()
async def test_handover_engine_failure(dut):
    """Words that the engine cannot decode at MAX_LIST 1 on a profile with TP_ETA 4: the engine
    hands them over and the fallback releases them, or completes them FAILED with TP_FOUND 0."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    await standard_setup(bench, {1: RS40_ENGINE}, screen=SCREEN)
    words = fallback_words(RS40_ENGINE, rng, 6, weak=2, strong=4)
    words += fallback_words(RS40_ENGINE, rng, 2, weak=0, strong=7, tp_ok=False)
    send(bench, 1, RS40_ENGINE, words, tag=0x100)
    await bench.drain(bound=40000)
    routes = [record.tp_route for record in bench.records]
    dut._log.info(f"engine failure: routes {routes}, TP_FOUND {[r.tp_found for r in bench.records]}")
    bench.check(routes == [ROUTE_ENGINE_FAILURE] * len(words), f"routes {routes}, every word by route 3")
    bench.check(sum(record.status == STATUS_OK for record in bench.records) == 6, "six words released OK")
    await bench.finish()


@cocotb.test()
async def test_handover_watchdog(dut):
    """A WATCHDOG of 8 cycles aborts every pass; the scheduler hands each word to the fallback,
    which completes it with LIST 0 and no timeout flag."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    await standard_setup(bench, {1: RS40_ENGINE}, screen=SCREEN)
    await bench.write(WATCHDOG, 8)
    bench.model.on_escalate = lambda word: "timeout"
    words = fallback_words(RS40_ENGINE, rng, 6, weak=2, strong=3, engine_fails=False)
    send(bench, 1, RS40_ENGINE, words, tag=0x200)
    await bench.drain(bound=40000)
    routes = [record.tp_route for record in bench.records]
    lists = [record.list_size for record in bench.records]
    dut._log.info(f"watchdog: routes {routes}, LIST {lists}, PASSES {[r.passes for r in bench.records]}")
    bench.check(routes == [ROUTE_ENGINE_FAILURE] * len(words), f"routes {routes}, every word by route 3")
    bench.check(lists == [0] * len(words), f"LIST {lists} after a watchdog abort")
    await bench.finish()


# Parity in the fallback

class CopyFlipper:
    """Flips the parity bit of one stream index in the fallback's copy at a word's selection, while the
    fallback holds that word alone, and tells the model.

    Each selection takes the next plan entry (seq, index, offset). The word's own bank is the one that
    its take or restart filled, bank t mod 4 for the t-th since reset or flush. Offset 0 flips that
    bank and the model takes the parity error. Any other offset flips the bank that many places on,
    which the word never reads, so the model takes nothing.
    """

    def __init__(self, bench):
        self.bench = bench
        tp = bench.dut.u_tp
        # a missing port fails here rather than miscounting the banks later
        self.start = (tp.sched_tp_start_valid, tp.tp_sched_start_ready)
        self.restart = (tp.u_release.release_restart_valid, tp.u_release.release_restart_ready)
        self.offer = (tp.collect_release_valid, tp.collect_release_ready)
        self.plan = []
        self.flips = []
        self.events = []
        self.reset()

    def reset(self):
        """Bank count from 0 again, after a reset or a flush."""
        self.takes = 0
        self.banks = []

    @staticmethod
    def _fired(pair):
        return int(pair[0].value) and int(pair[1].value)

    async def run(self):
        dut, bench = self.bench.dut, self.bench
        held = False
        while True:
            await FallingEdge(dut.clk)
            if bench.in_reset:
                self.reset()
                continue
            restart = self._fired(self.restart)
            take = self._fired(self.start)
            valid, ready = int(self.offer[0].value), int(self.offer[1].value)
            if valid and not held and self.plan:
                seq, index, offset = self.plan.pop(0)
                if self.banks:
                    self.flip(seq, index, self.banks[0], offset)
                else:
                    bench.check(False, f"word {seq} offered for release without a take or restart seen")
            held = bool(valid and not ready)
            if valid and ready:
                self.events.append((bench.cycle, "offer"))
                if self.banks:
                    self.banks.pop(0)

            # a take and a restart each fill the next bank
            for event, name in ((restart, "restart"), (take, "take")):
                if event:
                    self.events.append((bench.cycle, name))
                    self.banks.append(self.takes % TP_COPY_BANKS)
                    self.takes += 1

    def flip(self, seq, index, own, offset):
        bench = self.bench
        word = bench.model.words[seq]
        bank = (own + offset) % TP_COPY_BANKS
        bench.flip_tp_copy(bank, index)
        outcome = "not read"
        if offset == 0:
            bench.model.stats["PARITY_ERRORS"] += 1
            outcome = bench.model.tp_parity_error(word, TP_STAGE_CHECK)
            # A word poisoned at its check streams its hard decisions from the same copy, so a
            # flipped message position is read, and counted, once more.
            if outcome == "poisoned" and index < word.k:
                bench.model.stats["PARITY_ERRORS"] += 1
        self.flips.append((bench.cycle, seq, bank, index, outcome))


def start_flipper(bench):
    flipper = CopyFlipper(bench)
    cocotb.start_soon(flipper.run())
    return flipper


@cocotb.test()
async def test_fallback_parity(dut):
    """A copy parity error at the release check of a word that was not retried restarts it
    (OK with retried); a second one on its reload poisons it (FAILED, poisoned and retried)."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    await standard_setup(bench, {1: RS40_LIST0.with_(depth=1)}, screen=SCREEN)
    flipper = start_flipper(bench)
    fields = RS40_LIST0.with_(depth=1)
    once = fallback_words(fields, rng, 2, weak=2, strong=3, engine_fails=False)
    twice = fallback_words(fields, rng, 2, weak=2, strong=3, engine_fails=False)
    seq = 0
    for llrs in once:
        flipper.plan.append((seq, int(rng.integers(0, fields.n)), 0))
        send(bench, 1, fields, [llrs], tag=0x400 + seq)
        await bench.drain(bound=20000)
        seq += 1
    for llrs in twice:
        flipper.plan += [(seq, int(rng.integers(0, fields.n)), 0), (seq, int(rng.integers(0, fields.n)), 0)]
        send(bench, 1, fields, [llrs], tag=0x400 + seq)
        await bench.drain(bound=20000)
        seq += 1
    dut._log.info(f"copy flips (cycle, seq, bank, index, outcome): {flipper.flips}")
    flags = [record.flags & (FLAG_RETRIED | FLAG_POISONED) for record in bench.records]
    bench.check(flags == [FLAG_RETRIED] * 2 + [FLAG_RETRIED | FLAG_POISONED] * 2, f"retried and poisoned {flags}")
    await bench.finish()


@cocotb.test()
async def test_copy_bank_rule(dut):
    """Flips in a bank other than the word's own are never read: before and after a restart, which
    takes the next bank, and after a flush, which starts the count at bank 0 again. Only the
    flips in the word's own bank restart it."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    fields = RS40_LIST0.with_(depth=1)
    await standard_setup(bench, {1: fields}, screen=SCREEN)
    driver = FlushDriver(bench)
    flipper = start_flipper(bench)

    def index():
        return int(rng.integers(0, fields.n))

    # offsets per selection of each word, 0 being the word's own bank
    before = [[0, 3], [1], [2], [3]]
    after = [[0, 1], [2], [0, 3]]
    words = fallback_words(fields, rng, len(before) + len(after), weak=2, strong=3, engine_fails=False)
    for number, llrs in enumerate(words):
        if number == len(before):
            await driver.write()
            end = await driver.wait_end(bound=20000)
            dut._log.info(f"flush ended at cycle {end} with the fallback idle")
            flipper.reset()
        offsets = (before + after)[number]
        seq = len(bench.model.words)
        flipper.plan += [(seq, index(), offset) for offset in offsets]
        send(bench, 1, fields, [llrs], tag=0x480 + seq)
        await bench.drain(bound=20000)
        bench.check(not flipper.plan, f"word {seq}: {len(flipper.plan)} planned flips left, fewer selections "
                    "than planned")
        flipper.plan = []
    dut._log.info(f"copy flips (cycle, seq, bank, index, outcome): {flipper.flips}; "
                  f"fallback events {flipper.events}")
    retried = [bool(record.flags & FLAG_RETRIED) for record in bench.records]
    expected = [0 in offsets for offsets in before + after]
    bench.check(retried == expected, f"retried flags {retried}, expected {expected} from the own-bank flips")
    bench.check(all(record.status == STATUS_OK for record in bench.records), "a word not released OK")
    await driver.check_counters()


# Engine restart, then the fallback

def retention_arrays(dut):
    arrays = []
    for slot in range(RETENTION_SLOTS):
        handle = dut
        for part in RETENTION.format(slot=slot).split("."):
            name, _, number = part.partition("[")
            handle = getattr(handle, name)
            if number:
                handle = handle[int(number.rstrip("]"))]
        arrays.append(handle)
    return arrays


def retention_word(octet):
    return sum((int(value) & 0xFF) << (8 * bit) for bit, value in enumerate(octet))


def flip_parity(array, address):
    array[address].value = int(array[address].value) ^ 1 << (len(array[0]) - 1)


async def engine_flip(bench, arrays, llrs, position, bound=20000):
    """Flip the parity of ``position`` in the word's retention slot as soon as the word is written
    there, and flip it back once the engine's read has raised the parity interrupt.

    The engine's restart and the fallback's load then read the slot clean, so the engine's read is
    the only error. The slot is found by its contents, so ``position`` must be cleared in every slot
    before the word is sent.
    """
    dut = bench.dut
    value = retention_word(llrs[position])
    array = None
    for _ in range(bound):
        await FallingEdge(dut.clk)
        array = next((a for a in arrays if int(a[position].value) & LLR_MASK == value), None)
        if array is not None:
            break
    if array is None:
        bench.check(False, f"retention position {position} never took the word's sums {value:#x}")
        return None
    flip_parity(array, position)
    flipped = bench.cycle
    for _ in range(bound):
        await FallingEdge(dut.clk)
        if int(dut.irq.value):
            break
    seen = bool(int(dut.irq.value))
    flip_parity(array, position)
    bench.check(seen, f"no parity interrupt in {bound} cycles after the retention flip at position {position}")
    if seen:
        bench.model.stats["PARITY_ERRORS"] += 1
    return flipped, bench.cycle


async def engine_bench(dut, fields):
    bench = await start_bench(dut)
    await standard_setup(bench, {1: fields}, screen=SCREEN)
    await bench.write(IRQ_ENABLE, IRQ_PARITY)
    return bench


async def clear_parity_irq(bench):
    await bench.write(IRQ_STATUS, IRQ_PARITY)
    bench.model.irq_status &= ~IRQ_PARITY


def expect_record(bench, seq, status, flags, tp_found=None):
    """The model's own record of word ``seq`` takes the outcome that the specification gives the case."""
    record = bench.model.words[seq].record
    ok = (record.status == status and record.path == PATH_SOFT and record.tp_route == ROUTE_ENGINE_FAILURE
          and record.flags & (FLAG_RETRIED | FLAG_POISONED) == flags
          and (tp_found is None or record.tp_found == tp_found))
    bench.check(ok, f"model record {seq} is {record}, the case expects status {status}, path soft, TP_ROUTE 3, "
                f"retried and poisoned {flags:#x}" + ("" if tp_found is None else f", TP_FOUND {tp_found}"))


@cocotb.test()
async def test_engine_then_fallback_parity(dut):
    """Words that the engine restarts after a retention flip in its pass and then hands to the
    fallback for want of a candidate. A flip in the fallback's copy at the selection poisons the
    word (FAILED, path soft, TP_ROUTE 3, poisoned and retried). Without it the fallback decodes
    the same word as usual (OK) and an undecodable one FAILED with TP_FOUND 0, both retried."""
    fields = RS40_ENGINE.with_(depth=1)
    bench = await engine_bench(dut, fields)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    flipper = start_flipper(bench)
    arrays = retention_arrays(dut)
    # a parity position, read by the engine's pass
    position = fields.n - 2
    decoded = fallback_words(fields, rng, 1, weak=2, strong=4)[0]
    undecoded = fallback_words(fields, rng, 1, weak=0, strong=7, tp_ok=False)[0]
    # the same word with both flips, then with the engine's flip alone
    cases = [(decoded, True), (decoded, False), (undecoded, False)]
    times = []
    for llrs, copy_flip in cases:
        seq = len(bench.model.words)
        bench.fixups[seq] = bench.model.mark_retried
        if copy_flip:
            flipper.plan.append((seq, int(rng.integers(0, fields.n)), 0))
        for array in arrays:
            array[position].value = 0
        send(bench, 1, fields, [llrs], tag=0xA00 + seq)
        times.append(await engine_flip(bench, arrays, llrs, position))
        await bench.drain(bound=20000)
        await clear_parity_irq(bench)
    dut._log.info(f"retention flips (flipped, restored): {times}; copy flips: {flipper.flips}; "
                  f"fallback events {flipper.events}")
    expect_record(bench, 0, STATUS_FAILED, FLAG_RETRIED | FLAG_POISONED)
    expect_record(bench, 1, STATUS_OK, FLAG_RETRIED)
    expect_record(bench, 2, STATUS_FAILED, FLAG_RETRIED, tp_found=0)
    await bench.finish()


@cocotb.test()
async def test_fallback_parity_engine_route(dut):
    """Words that the engine ends without a candidate and did not retry: one flip in the fallback's
    copy at the selection restarts the word in the fallback, which then releases it OK with
    retried, TP_ROUTE 3."""
    fields = RS40_ENGINE.with_(depth=1)
    bench = await engine_bench(dut, fields)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    flipper = start_flipper(bench)
    words = fallback_words(fields, rng, 2, weak=2, strong=4)
    for llrs in words:
        seq = len(bench.model.words)
        flipper.plan.append((seq, int(rng.integers(0, fields.n)), 0))
        send(bench, 1, fields, [llrs], tag=0xB00 + seq)
        await bench.drain(bound=20000)
    dut._log.info(f"copy flips (cycle, seq, bank, index, outcome): {flipper.flips}; "
                  f"fallback events {flipper.events}")
    for seq in range(len(words)):
        expect_record(bench, seq, STATUS_OK, FLAG_RETRIED)
    await bench.finish()


# Flush and reset with the fallback busy

async def busy_fallback(bench, rng, count=6):
    words = fallback_words(RS255_LIST0, rng, count, weak=2, strong=16, engine_fails=False)
    send(bench, 1, RS255_LIST0, words, tag=0x500)
    # until the fallback has taken a word and holds more in its queue
    for _ in range(20000):
        await RisingEdge(bench.dut.clk)
        if len(bench.model.words) >= 3 and not int(bench.dut.u_tp.tp_sched_start_ready.value):
            break
    await cycles(bench, 300)


@cocotb.test()
async def test_flush_fallback_busy(dut):
    """CTRL.FLUSH while the fallback decodes one word and more wait in its queue: every word
    completes once and in order, an APB read in the first cycle after the flush ends
    answers, and words after it go through the fallback."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    await standard_setup(bench, {1: RS255_LIST0}, screen=SCREEN)
    driver = FlushDriver(bench)
    held = HeldWatch(bench)
    await busy_fallback(bench, rng)
    await driver.write()
    held.flush()
    end = await driver.wait_end(bound=20000)
    await first_cycle_read(bench, "the flush")
    dut._log.info(f"flush written at {driver.write_cycle}, ended at {end}")
    await bench.drain(bound=20000)
    aborted = held.aborted()
    dut._log.info(f"held by the fallback at the flush and aborted (seq: route): {aborted}")
    bench.check(aborted, "no word held by the fallback completed ABORTED")
    after = fallback_words(RS255_LIST0, rng, 2, weak=2, strong=16, engine_fails=False)
    first = len(bench.model.words)
    send(bench, 1, RS255_LIST0, after, tag=0x580)
    await bench.drain(bound=20000)
    seqs = [record.seq for record in bench.records]
    bench.check(seqs == list(range(len(seqs))), f"records out of order or repeated: {seqs}")
    bench.check(all(record.tp_route == ROUTE_LIST_ZERO and record.status == STATUS_OK
                    for record in bench.records[first:]), "words after the flush not through the fallback")
    await driver.check_counters()


@cocotb.test()
async def test_reset_fallback_busy(dut):
    """rst_n while the fallback decodes: an APB read in the first cycle after the reset
    answers, and the words sent after it go through the fallback in order."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    await standard_setup(bench, {1: RS255_LIST0}, screen=SCREEN)
    await busy_fallback(bench, rng)
    bench.consumer.kill()
    await bench.reset()
    await first_cycle_read(bench, "the reset")
    await standard_setup(bench, {1: RS255_LIST0}, screen=SCREEN)
    words = fallback_words(RS255_LIST0, rng, 3, weak=2, strong=16, engine_fails=False)
    send(bench, 1, RS255_LIST0, words, tag=0x600)
    await bench.drain(bound=20000)
    seqs = [record.seq for record in bench.records]
    bench.check(seqs == [0, 1, 2], f"records after the reset {seqs}")
    bench.check(all(record.tp_route == ROUTE_LIST_ZERO and record.status == STATUS_OK for record in bench.records),
                "words after the reset not through the fallback")
    await bench.finish()


# Fallback queue full

class QueueProbe:
    """Occupancy of the scheduler's fallback queue, seen from its ports.

    tp_taken pulses one cycle after a word enters the queue, and the fallback's start handshake is
    the take, so the queue holds E - T words at the start of a cycle, E being the pulses up to that
    cycle and T the takes before it. A word is turned away in the cycle before its tp_turned_away
    pulse, against the occupancy at the start of that cycle.
    """

    def __init__(self, bench, policy):
        self.bench = bench
        self.policy = policy
        dut = bench.dut
        sched = dut.u_esc_sched
        self.entered = sched.tp_taken
        self.turned = sched.tp_turned_away
        self.request = (sched.correct_esc_valid, sched.correct_esc_ready)
        self.start = (dut.u_tp.sched_tp_start_valid, dut.u_tp.tp_sched_start_ready)
        self.entries = 0
        self.takes = 0
        self.previous = 0
        self.lowest = 0
        self.highest = 0
        # (cycle of the pulse, occupancy when the word met the queue)
        self.away = []
        # cycles in which a correction-stream request waited, by occupancy
        self.waits = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        bench = self.bench
        while True:
            await RisingEdge(bench.dut.clk)
            if bench.in_reset:
                continue
            self.entries += int(self.entered.value)
            occupancy = self.entries - self.takes
            if int(self.turned.value):
                self.away.append((bench.cycle, self.previous))
                if self.previous == TP_QUEUE_DEPTH and self.policy == "bypass":
                    coverage.sample_tp_queue_full("bypass")
            if int(self.request[0].value) and not int(self.request[1].value):
                self.waits[occupancy] = self.waits.get(occupancy, 0) + 1
                if occupancy == TP_QUEUE_DEPTH and self.policy == "stall":
                    coverage.sample_tp_queue_full("stall")
            self.takes += int(self.start[0].value) and int(self.start[1].value)
            self.lowest = min(self.lowest, occupancy)
            self.highest = max(self.highest, occupancy)
            self.previous = occupancy

    def stop(self):
        self.task.cancel()

    def summary(self):
        return (f"{self.entries} entered, {self.takes} taken, {len(self.away)} turned away, occupancy "
                f"{self.lowest} to {self.highest}, waits by occupancy {self.waits}")

    def check_depth(self):
        """The queue fills to its depth and never beyond, and every word taken from it had entered it."""
        bench = self.bench
        bench.check(self.lowest >= 0 and self.highest == TP_QUEUE_DEPTH,
                    f"fallback queue held {self.lowest} to {self.highest} words, its depth is {TP_QUEUE_DEPTH}")
        bench.check(self.entries == self.takes, f"{self.entries} words entered the fallback queue, "
                    f"{self.takes} taken")
        bench.check(self.entries == bench.model.stats["TP_TAKEN"],
                    f"{self.entries} tp_taken pulses, the model's TP_TAKEN is {bench.model.stats['TP_TAKEN']}")
        low = sorted(occupancy for occupancy in self.waits if occupancy != TP_QUEUE_DEPTH)
        bench.check(not low, f"a list-size-0 request waited with {low} words in the fallback queue")


async def queue_burst(bench, rng, overload):
    """Long RS(255,223) words that keep the fallback busy, then a burst of short list-size-0 words, all
    through the fallback unless its queue is full."""
    long_fields = RS255_LIST0.with_(overload=overload)
    short_fields = RS40_LIST0.with_(overload=overload)
    await standard_setup(bench, {1: long_fields, 2: short_fields}, screen=SCREEN)
    if overload:
        bench.bypass_by_policy = True
    probe = QueueProbe(bench, "bypass" if overload else "stall")
    long_words = fallback_words(long_fields, rng, TP_COPY_BANKS + 1, weak=2, strong=16, engine_fails=False)
    short_words = fallback_words(short_fields, rng, scaled(32, 16), weak=2, strong=3, engine_fails=False)
    send(bench, 1, long_fields, long_words, tag=0x700)
    send(bench, 2, short_fields, short_words, tag=0x740)
    await bench.drain(bound=40000)
    probe.stop()
    bench.dut._log.info(f"fallback queue: {probe.summary()}")
    probe.check_depth()
    return probe


@cocotb.test()
async def test_queue_full_stall(dut):
    """OVERLOAD stall with the fallback busy on long words and a burst of list-size-0 words: the
    queue fills to four words, and the correction stream waits while it holds four, so every word
    goes through the fallback and none is turned away."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    probe = await queue_burst(bench, rng, overload=0)
    routes = [record.tp_route for record in bench.records]
    bench.check(routes == [ROUTE_LIST_ZERO] * len(bench.model.words), f"routes {routes}")
    bench.check(probe.waits.get(TP_QUEUE_DEPTH, 0) > 0, "no list-size-0 request waited on a full fallback queue")
    bench.check(not probe.away, f"words turned away on a stall profile at cycles {probe.away}")
    await bench.finish()


@cocotb.test()
async def test_queue_full_bypass(dut):
    """OVERLOAD bypass with the fallback busy on long words and a burst of list-size-0 words: a word
    that meets four words in the queue completes FAILED with path bypass and counts in
    TP_TURNED_AWAY, never one that meets fewer, and the others go through the fallback."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    probe = await queue_burst(bench, rng, overload=1)
    routes = [record.tp_route for record in bench.records]
    turned = [record.seq for record in bench.records if record.tp_route == 0 and record.path == PATH_BYPASS]
    dut._log.info(f"bypass profile: routes {routes}, {len(turned)} turned away")
    bench.check(turned, "no word met a full fallback queue")
    bench.check(set(routes) <= {0, ROUTE_LIST_ZERO}, f"routes {routes}")
    met = [occupancy for _, occupancy in probe.away]
    bench.check(met and all(occupancy == TP_QUEUE_DEPTH for occupancy in met),
                f"words turned away against fallback queue occupancies {met}")
    bench.check(len(probe.away) == len(turned) == bench.model.stats["TP_TURNED_AWAY"],
                f"{len(probe.away)} tp_turned_away pulses, {len(turned)} bypass records, the model's "
                f"TP_TURNED_AWAY is {bench.model.stats['TP_TURNED_AWAY']}")
    await bench.finish()


# Bypass route

@cocotb.test()
async def test_bypass_route(dut):
    """An engine queue that fills on a profile with MAX_LIST 1, OVERLOAD bypass and TP_ETA 4:
    escalations that meet it go to the fallback by route 1 while it has room."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    fields = RS40_ENGINE.with_(overload=1, max_list=4, budget=2047)
    await standard_setup(bench, {1: fields}, screen=SCREEN)
    bench.bypass_by_policy = True
    words = fallback_words(fields, rng, scaled(32, 16), weak=2, strong=3, engine_fails=False)
    send(bench, 1, fields, words, tag=0x900)
    await bench.drain(bound=60000)
    routes = [record.tp_route for record in bench.records]
    dut._log.info(f"bypass route: routes {routes}")
    bench.check(ROUTE_BYPASS in routes, "no word reached the fallback by route 1")
    await bench.finish()


# Outcomes by route

# Every bit of a clean position at this magnitude is over SCREEN_THR, so a
# correction there alone fires the screen
FIRM = 28


def firm_word(fields, rng, errors, weak):
    """A codeword at magnitude FIRM with ``weak`` positions holding one weak bit (magnitude 1 or 2, either
    sign) and ``errors`` whole-symbol errors at magnitude FIRM."""
    codeword = np.asarray(encode(fields, [int(v) for v in rng.integers(0, 256, fields.k)]), dtype=np.int64)
    llrs = channel.clean_llrs(codeword, FIRM).astype(np.int64)
    positions = rng.choice(fields.n, weak + errors, replace=False)
    for position in positions[:weak]:
        bit = int(rng.integers(0, 8))
        llrs[position][bit] = int(rng.choice([-1, 1])) * int(rng.integers(1, 3))
    for position in positions[weak:]:
        value = int(codeword[position]) ^ int(rng.integers(1, 256))
        llrs[position] = np.where(channel.symbol_bits([value])[0] == 1, -FIRM, FIRM)
    return llrs


def pick(fields, rng, make, accept, tries=400):
    """The first word from ``make`` whose (hard, soft, fallback) results ``accept`` takes."""
    for _ in range(tries):
        llrs = make()
        results = outcomes(fields, llrs)
        if results[0].status != STATUS_OK and accept(*results):
            return llrs
    raise AssertionError(f"stimulus: no word accepted in {tries} draws for {fields}")


def screened_word(fields, rng):
    """t firm errors: the hard path's correction and the fallback's winner both fire the screen."""
    return pick(fields, rng, lambda: firm_word(fields, rng, (fields.n - fields.k) // 2, 0),
                lambda hard, soft, tp: hard.screened and tp.screened)


def hopeless_word(fields, rng):
    """No pattern decodes (TP_FOUND 0)."""
    return pick(fields, rng, lambda: chase_word(fields, rng, 0, (fields.n - fields.k) // 2 + 3),
                lambda hard, soft, tp: tp.found == 0)


def engine_word(fields, rng):
    """A word that an engine decodes (route 0), to keep the engines and their queue busy."""
    return pick(fields, rng, lambda: chase_word(fields, rng, 2, (fields.n - fields.k) // 2 - 1),
                lambda hard, soft, tp: soft is not None and soft.status == "OK")


def rescued_word(fields, rng):
    return pick(fields, rng, lambda: chase_word(fields, rng, 2, (fields.n - fields.k) // 2 - 1),
                lambda hard, soft, tp: tp.status == STATUS_OK)


def count_plan(rng, profiles):
    """Words of list-size-0 profiles with eta 4 that together give every TP_FOUND from 0 to 16, every
    winning pattern from 1 to 15 among the words released OK, a screened word and a word without a
    decoded pattern. Each profile of ``profiles`` (index, fields) is drawn from in turn, with two firm
    errors (beyond t = 1) and four weak positions, and a word is kept when it adds a value."""
    found, winners, kinds = set(range(17)), set(range(1, 16)), {"screened", "failed"}
    plan = []
    for _ in range(300):
        for index, fields in profiles:
            llrs = firm_word(fields, rng, 2, 4)
            hard, _, tp = outcomes(fields, llrs)
            if hard.status == STATUS_OK:
                continue
            kind = "screened" if tp.screened else "failed" if not tp.found else "ok" if tp.status == STATUS_OK else ""
            winner = tp.winner.pattern if tp.status == STATUS_OK else None
            if tp.found in found or winner in winners or kind in kinds:
                found.discard(tp.found)
                winners.discard(winner)
                kinds.discard(kind)
                plan.append((index, fields, llrs, tp))
        if not (found or winners or kinds):
            return plan
    raise AssertionError(f"stimulus: TP_FOUND {sorted(found)}, winners {sorted(winners)} and {sorted(kinds)} "
                         "not reached")


@cocotb.test()
async def test_codewords_found(dut):
    """List-size-0 words chosen with the model for every TP_FOUND from 0 to 16, every winning pattern
    from 1 to 15, a winner refused by the screen and no decoded pattern (route 2), on RS(n, n - 2)
    shapes with eta 4, and words released OK with eta 1, 2 and 3."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    shape = ProfileFields(poly=0x1D, fcr=0, n=40, k=38, depth=1, max_list=0, overload=0, tp_eta=4)
    profiles = [(1, shape), (2, shape.with_(n=128, k=126)), (3, shape.with_(n=192, k=190)),
                (4, shape.with_(n=255, k=253))]
    small_eta = [(5, shape.with_(tp_eta=1)), (6, shape.with_(tp_eta=2)), (7, shape.with_(tp_eta=3))]
    await standard_setup(bench, dict(profiles + small_eta), screen=SCREEN)
    plan = count_plan(rng, profiles)
    for index, fields in small_eta:
        llrs = pick(fields, rng, lambda: firm_word(fields, rng, 2, 4), lambda hard, soft, tp: tp.status == STATUS_OK)
        plan.append((index, fields, llrs, outcomes(fields, llrs)[2]))
    for number, (index, fields, llrs, _) in enumerate(plan):
        send(bench, index, fields, [llrs], tag=0xC00 + number)
    await bench.drain(bound=40000)
    found = [record.tp_found for record in bench.records]
    expected = [tp.found for _, _, _, tp in plan]
    winners = sorted({tp.winner.pattern for _, _, _, tp in plan if tp.status == STATUS_OK})
    dut._log.info(f"{len(plan)} words: TP_FOUND {found}, winners released {winners}")
    bench.check(found == expected, f"TP_FOUND {found}, the model gives {expected}")
    bench.check(all(record.tp_route == ROUTE_LIST_ZERO for record in bench.records), "a word not by route 2")
    bench.check(any(record.status == STATUS_FAILED and record.tp_found and record.flags & FLAG_SCREENED
                    for record in bench.records), "no winner refused by the screen")
    await bench.finish()


async def engine_queue_full(bench, fields, rng, targets, fillers=10):
    """``fillers`` words that the engines decode, enough for both engines and the eight places of their
    queue, then ``targets`` right behind them, which meet the full queue and take route 1."""
    first = len(bench.model.words)
    words = [engine_word(fields, rng) for _ in range(fillers)] + targets
    send(bench, 1, fields, words, tag=0xD00 + first)
    return list(range(first + fillers, first + len(words)))


async def bypass_bench(dut):
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    fields = RS40_ENGINE.with_(depth=1, overload=1, max_list=4, budget=2047)
    await standard_setup(bench, {1: fields}, screen=SCREEN)
    bench.bypass_by_policy = True
    return bench, rng, fields


@cocotb.test()
async def test_bypass_route_outcomes(dut):
    """Route 1 with each outcome. Ten words that the engines decode fill both engines and their queue on a
    bypass profile, and the words right behind them go to the fallback: one released OK, one without a
    decoded pattern and one refused by the screen, then one poisoned by two copy flips (restart, then
    poison)."""
    bench, rng, fields = await bypass_bench(dut)
    flipper = start_flipper(bench)
    held = HeldWatch(bench)

    words = [rescued_word(fields, rng), hopeless_word(fields, rng), screened_word(fields, rng)]
    targets = await engine_queue_full(bench, fields, rng, words)
    await bench.drain(bound=60000)
    records = [bench.records[seq] for seq in targets]
    dut._log.info(f"route 1 targets {targets}: {records}")
    bench.check([record.tp_route for record in records] == [ROUTE_BYPASS] * 3,
                f"targets took routes {[record.tp_route for record in records]}, expected route 1")
    kinds = [coverage.tp_outcome(record) for record in records]
    bench.check(kinds == ["ok", "failed", "screened"], f"target outcomes {kinds}")

    # the watch gives the target route 1 in the model at its push, ahead of the flips
    seq = len(bench.model.words) + 10
    flipper.plan += [(seq, int(rng.integers(0, fields.n)), 0), (seq, int(rng.integers(0, fields.n)), 0)]
    await engine_queue_full(bench, fields, rng, [rescued_word(fields, rng)])
    await bench.drain(bound=60000)
    record = bench.records[seq]
    dut._log.info(f"copy flips (cycle, seq, bank, index, outcome): {flipper.flips}; record {record}")
    bench.check(record.tp_route == ROUTE_BYPASS and record.flags & (FLAG_RETRIED | FLAG_POISONED)
                == FLAG_RETRIED | FLAG_POISONED, f"word {seq}: {record}, expected route 1, retried and poisoned")
    held.stop()
    aborted = [record.seq for record in bench.records if record.status == STATUS_ABORTED]
    bench.check(not aborted, f"words {aborted} ABORTED without a flush")
    await bench.finish()


@cocotb.test()
async def test_bypass_route_flush(dut):
    """CTRL.FLUSH while the fallback holds two words of route 1 and the engines and their queue are full:
    every word completes once and in order, the two held words ABORTED."""
    bench, rng, fields = await bypass_bench(dut)
    driver = FlushDriver(bench)
    held = HeldWatch(bench)
    targets = await engine_queue_full(bench, fields, rng, [rescued_word(fields, rng), rescued_word(fields, rng)])
    await bench.wait_for(lambda: any(seq in held.pushed(ROUTE_BYPASS) for seq in targets), "a push by route 1",
                         bound=20000)
    await cycles(bench, 40)
    await driver.write()
    held.flush()
    await driver.wait_end(bound=60000)
    await bench.drain(bound=60000)
    aborted = held.aborted()
    dut._log.info(f"held by the fallback at the flush and aborted (seq: route): {aborted}")
    bench.check(ROUTE_BYPASS in aborted.values(), "no word held by the fallback on route 1 was aborted")
    seqs = [record.seq for record in bench.records]
    bench.check(seqs == list(range(len(seqs))), f"records out of order or repeated: {seqs}")
    await driver.check_counters()


@cocotb.test()
async def test_engine_route_screen_flush(dut):
    """Route 3 after watchdog aborts (WATCHDOG 8): a winner refused by the screen beside a word released
    OK, then RS(255,223) words held by the fallback when a flush aborts them."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    short = RS40_ENGINE.with_(depth=1)
    long = RS255_LIST0.with_(max_list=1, budget=256)
    await standard_setup(bench, {1: short, 2: long}, screen=SCREEN)
    await bench.write(WATCHDOG, 8)
    bench.model.on_escalate = lambda word: "timeout"
    driver = FlushDriver(bench)
    held = HeldWatch(bench)

    send(bench, 1, short, [screened_word(short, rng), rescued_word(short, rng), screened_word(short, rng)], tag=0xE00)
    await bench.drain(bound=40000)
    outcomes_seen = [(record.tp_route, coverage.tp_outcome(record)) for record in bench.records]
    dut._log.info(f"route 3: {outcomes_seen}")
    bench.check(outcomes_seen == [(ROUTE_ENGINE_FAILURE, "screened"), (ROUTE_ENGINE_FAILURE, "ok"),
                                  (ROUTE_ENGINE_FAILURE, "screened")], f"outcomes {outcomes_seen}")

    # drawn on the list-size-0 shape, which spares the soft pass model; the engine never decodes them
    words = fallback_words(RS255_LIST0, rng, 6, weak=2, strong=16, engine_fails=False)
    send(bench, 2, long, words, tag=0xE10)
    await bench.wait_for(lambda: len(held.pushed(ROUTE_ENGINE_FAILURE)) >= 5, "route 3 pushes", bound=20000)
    await cycles(bench, 300)
    await driver.write()
    held.flush()
    await driver.wait_end(bound=40000)
    await bench.drain(bound=40000)
    aborted = held.aborted()
    dut._log.info(f"held by the fallback at the flush and aborted (seq: route): {aborted}")
    bench.check(ROUTE_ENGINE_FAILURE in aborted.values(), "no word held by the fallback on route 3 was aborted")
    await driver.check_counters()
