"""Parity flips deposited into every memory of the block during traffic."""

import re

import cocotb
import numpy as np
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from model import channel, parity
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_POISONED, FLAG_RETRIED
from model.top_model import IRQ_PARITY, TopModel, frame_beats

from codes import encode
from tb import IRQ_ENABLE, IRQ_STATUS, random_message, start_bench, standard_setup

PARITY_ERRORS = 0x0C0

# Storage arrays of the RAM wrappers. Each word keeps its parity bit above its
# data bits. An engine RAM whose path is gone (the engine is being split into
# modules) is looked up by its instance name below the engine.
ENGINE = "g_engine[{engine}]"
MEMORIES = {
    "frame buffer": "u_deinterleave.g_bank[{bank}].g_sub[{sub}].u_ram.mem",
    "retention store": "u_retention.g_bank[{slot}].u_ram.mem",
    "hard word buffer": "u_correct.u_hard_buf.g_bank[{slot}].u_ram.mem",
    "hard word ring": "u_correct.u_hard_buf.u_ring.mem",
    "Chien header": "u_chien.g_shape_ram.u_header_ram.mem",
    "output data queue": "u_out_dma.g_src[{source}].u_pack.u_queue_ram.mem",
    "position RAM": ENGINE + ".u_engine.u_frontend.u_position_ram.mem",
    "histogram": ENGINE + ".u_engine.u_sort.u_hist_ram.mem",
    "sorted list": ENGINE + ".u_engine.u_sort.u_list_ram.mem",
    "result RAM": ENGINE + ".u_engine.u_reencode.u_rank_ram.mem",
    "by-stream RAM": ENGINE + ".u_engine.u_table_ram.mem",
    "row RAM": ENGINE + ".u_engine.u_row_ram.mem",
    "node RAM": ENGINE + ".u_engine.u_factor.g_row[{row}].u_node_ram.mem",
    "word RAM": ENGINE + ".u_engine.u_select.g_slot[{slot}].u_word_ram.mem",
}
ENGINE_RAMS = ("position RAM", "histogram", "sorted list", "result RAM", "by-stream RAM", "row RAM", "node RAM",
               "word RAM")
# hard-path source of the output data queue; engine e writes through source 1 + e
HARD_SOURCE = 0

HARD = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2)
SOFT = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=2, budget=640, max_list=2, stop_rule=0, overload=0)


# Memory handles
def _follow(handle, path):
    for part in path.split("."):
        match = re.fullmatch(r"(\w+)\[(\d+)\]", part)
        handle = getattr(handle, match.group(1))[int(match.group(2))] if match else getattr(handle, part)
    return handle


def _arrays(handle, instance, found):
    for child in handle:
        if child._name == "mem" and handle._name.split("[")[0] == instance:
            found.append(child)
        elif isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            _arrays(child, instance, found)
    return found


def memory(dut, name, index=0, **indices):
    """Storage array of a memory; a stale engine path falls back to the index-th array of that instance name."""
    path = MEMORIES[name].format(**indices)
    try:
        return _follow(dut, path)
    except AttributeError:
        if not path.startswith("g_engine"):
            raise
    engine = _follow(dut, ENGINE.format(**indices))
    instance = path.split(".")[-2].split("[")[0]
    found = _arrays(engine, instance, [])
    if len(found) <= index:
        raise AttributeError(f"no {name} ({instance}) below {ENGINE.format(**indices)}")
    dut._log.info("%s found at %s", name, found[index]._path)
    return found[index]


def parity_bit(array):
    return 1 << (len(array[0]) - 1)


def flip(array, address):
    array[address].value = int(array[address].value) ^ parity_bit(array)


def clear_word(arrays, address):
    """Zero the word in every array, so that a word left by an earlier test is not taken for the new one."""
    for array in arrays:
        array[address].value = 0


async def find_written(bench, arrays, address, mask, value, bound=4000):
    """The array among ``arrays`` whose word at ``address`` takes ``value`` first."""
    for _ in range(bound):
        await FallingEdge(bench.dut.clk)
        for array in arrays:
            if int(array[address].value) & mask == value:
                return array
    raise AssertionError(f"memory word {address} never took {value:#x}")


async def irq_seen(bench, bound=20000):
    for _ in range(bound):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.irq.value):
            return True
    return False


# Stimulus
def hard_symbol(octet):
    return sum(1 << bit for bit, v in enumerate(octet) if v < 0)


def retention_word(octet):
    return sum((int(v) & 0xFF) << (8 * bit) for bit, v in enumerate(octet))


def planted_word(fields, rng, errors):
    generator = np.random.default_rng(rng.randrange(1 << 30))
    codeword = encode(fields, random_message(rng, fields.k))
    positions = generator.choice(fields.n, errors, replace=False) if errors else []
    return channel.plant_errors(channel.clean_llrs(codeword, 20), codeword, positions, generator, magnitude=2)


def rescued_words(fields, rng, count):
    """Words that fail the hard decoder and that the soft pass releases OK, per the model."""
    t = (fields.n - fields.k) // 2
    out = []
    while len(out) < count:
        llrs = planted_word(fields, rng, t + 1)
        model = TopModel(soft_engines=True)
        model.table.write(0, fields.with_(depth=1))
        model.commit(0)
        model.accept_beats(frame_beats([llrs], profile=0))
        word = model.words[0]
        if word.escalated and word.record.path == PATH_SOFT and word.record.status == STATUS_OK:
            out.append(llrs)
    return out


async def parity_bench(dut, fields, index=2):
    bench = await start_bench(dut)
    await standard_setup(bench, {index: fields})
    await bench.write(IRQ_ENABLE, IRQ_PARITY)
    return bench


async def finish_with_count(bench, count):
    """Final checks, PARITY_ERRORS exactly ``count`` or in the (lowest, highest) pair given."""
    # Stop before the record checks when the flips missed every read, since the
    # record mismatch that follows would hide the cause.
    if await bench.read(PARITY_ERRORS) == 0:
        raise AssertionError("no read met a flipped word: PARITY_ERRORS is 0 after the drain")
    await bench.finish(skip_stats=("PARITY_ERRORS",))
    value = await bench.read(PARITY_ERRORS)
    low, high = count if isinstance(count, tuple) else (count, count)
    bench.check(low <= value <= high, f"PARITY_ERRORS {value}, expected {low} to {high}")
    bench.dut._log.info("PARITY_ERRORS %d; records %s", value, [str(r) for r in bench.records])
    if bench.errors:
        raise AssertionError(bench.errors[0])


def poison(bench, seq, retried=False, in_soft_pass=False, keep_passes=False, slot_as_sent=False):
    def fixup(word):
        bench.model.mark_poisoned(word, retried=retried, in_soft_pass=in_soft_pass)
        if in_soft_pass and not slot_as_sent:
            # FAILED on the soft path: the hard decisions are the slot's last write. A word that the
            # engine poisons reports no list size or passes
            if not keep_passes:
                word.record.list_size = 0
                word.record.passes = 0
            word.slot = list(word.hard[:word.k])
            word.writes = [word.writes[0], list(word.slot)]
    bench.fixups[seq] = fixup


def retry(bench, seq):
    bench.fixups[seq] = bench.model.mark_retried


# Frame buffer
async def frame_buffer_case(dut, fields, errors):
    bench = await parity_bench(dut, fields)
    rng = bench.rng
    llrs = [planted_word(fields, rng, errors) for _ in range(fields.depth)]
    poison(bench, 0)
    # beat 10 is symbol 5 of codeword 0, in bank 0, sub-bank 0
    array = memory(dut, "frame buffer", bank=0, sub=0)
    bench.send_beats(frame_beats(llrs, profile=2, tag=1))
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= 13, "beat 10 to be written")
    await FallingEdge(dut.clk)
    flip(array, 10)
    await bench.drain(bound=20000)
    # the stored flip fails the read and the read again
    await finish_with_count(bench, 2)


@cocotb.test()
async def test_parity_frame_buffer(dut):
    await frame_buffer_case(dut, HARD, errors=2)


@cocotb.test()
async def test_parity_frame_buffer_not_escalated(dut):
    # a word poisoned before it would escalate keeps path hard
    await frame_buffer_case(dut, SOFT, errors=5)


# Hard word buffer and retention store
async def hard_buffer_case(dut, fields, stimulus, retention_too):
    bench = await parity_bench(dut, fields)
    llrs = stimulus(bench.rng)
    if retention_too:
        poison(bench, 0, retried=True)
    else:
        retry(bench, 0)
    last = fields.n - 1
    octet = llrs[0][last]
    hard_buffers = [memory(dut, "hard word buffer", slot=slot) for slot in range(4)]
    retention = [memory(dut, "retention store", slot=slot) for slot in range(16)]
    clear_word(hard_buffers + retention, last)
    bench.send_beats(frame_beats(llrs, profile=2, tag=2))

    if retention_too:
        array = await find_written(bench, retention, last, (1 << 64) - 1, retention_word(octet))
        flip(array, last)
    reliability = int(np.abs(octet).min())
    array = await find_written(bench, hard_buffers, last, 0xFFFF, hard_symbol(octet) << 8 | reliability)
    flip(array, last)
    await bench.drain(bound=20000)
    return bench


@cocotb.test()
async def test_parity_hard_buffer_retry(dut):
    fields = HARD.with_(depth=1)
    bench = await hard_buffer_case(dut, fields, lambda rng: [planted_word(fields, rng, 2)], retention_too=False)
    word = bench.model.words[0]
    bench.check(word.record.status == STATUS_OK and word.record.flags == FLAG_RETRIED, f"model: {word.record}")
    await finish_with_count(bench, 1)


@cocotb.test()
async def test_parity_hard_buffer_retry_escalates(dut):
    # decoded as usual after the re-read, so the word escalates and keeps the flag
    fields = SOFT.with_(depth=1)
    bench = await hard_buffer_case(dut, fields, lambda rng: rescued_words(fields, rng, 1), retention_too=False)
    word = bench.model.words[0]
    bench.check(word.record.path == PATH_SOFT and word.record.flags == FLAG_RETRIED, f"model: {word.record}")
    await finish_with_count(bench, 1)


@cocotb.test()
async def test_parity_hard_buffer_and_retention(dut):
    fields = HARD.with_(depth=1)
    bench = await hard_buffer_case(dut, fields, lambda rng: [planted_word(fields, rng, 2)], retention_too=True)
    word = bench.model.words[0]
    bench.check(word.record.status == STATUS_FAILED and word.record.path == PATH_HARD
                and word.record.flags == FLAG_POISONED | FLAG_RETRIED, f"model: {word.record}")
    await finish_with_count(bench, 2)


async def retention_case(dut, persistent):
    fields = SOFT.with_(depth=1)
    bench = await parity_bench(dut, fields)
    llrs = rescued_words(fields, bench.rng, 1)
    if persistent:
        poison(bench, 0, retried=True, in_soft_pass=True)
    else:
        retry(bench, 0)
    # a parity position, so the poisoned word's read of its message symbols finds no error
    position = fields.n - 2
    retention = [memory(dut, "retention store", slot=slot) for slot in range(16)]
    clear_word(retention, position)
    bench.send_beats(frame_beats(llrs, profile=2, tag=3))
    array = await find_written(bench, retention, position, (1 << 64) - 1, retention_word(llrs[0][position]))
    flip(array, position)
    if not persistent:
        # the engine's read found it; the restart reads the word clean
        bench.check(await irq_seen(bench), "no parity error from the retention store")
        flip(array, position)
    await bench.drain(bound=20000)
    return bench


@cocotb.test()
async def test_parity_retention_once(dut):
    bench = await retention_case(dut, persistent=False)
    record = bench.model.words[0].record
    bench.check(record.path == PATH_SOFT and record.status == STATUS_OK and record.flags == FLAG_RETRIED,
                f"model: {record}")
    await finish_with_count(bench, 1)


@cocotb.test()
async def test_parity_retention_twice(dut):
    bench = await retention_case(dut, persistent=True)
    record = bench.model.words[0].record
    bench.check(record.path == PATH_SOFT and record.status == STATUS_FAILED
                and record.flags == FLAG_POISONED | FLAG_RETRIED, f"model: {record}")
    await finish_with_count(bench, 2)


# Short word ring and Chien headers
RS3 = ProfileFields(poly=0x1D, fcr=1, n=3, k=1, depth=1, budget=256)
RS8 = ProfileFields(poly=0x1D, fcr=1, n=8, k=4, depth=2, budget=256)
RS40 = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=2, budget=640, max_list=2, stop_rule=0, overload=0)
# 112 of the ring's 128 entries at n = 8 and 14 of the 16 Chien headers, so no entry is written twice
SHORT_WORDS = 14
# RS(3,1) words of a second turn: word 42 takes ring entries 126, 127 and 0, word 20 header entry 4
TURN_WORDS = 48
# reliabilities that no other symbol of the traffic has, so a marked symbol's ring entry is unique
MARKS = (13, 14)
DRAIN_BOUND = 2000


def traffic(fields, rng, count, least_errors, marked=None, most_errors=None):
    """LLRs of ``count`` words with weak errors, and a unique reliability on each marked (word, symbol).

    A marked symbol carries no error and gets the reliability as the
    magnitude of its bit 0 LLR.
    """
    marked = marked or {}
    t = (fields.n - fields.k) // 2
    most_errors = t if most_errors is None else most_errors
    generator = np.random.default_rng(rng.randrange(1 << 30))
    words = []
    for number in range(count):
        codeword = encode(fields, random_message(rng, fields.k))
        spare = [symbol for symbol in range(fields.n) if (number, symbol) not in marked]
        errors = rng.randint(least_errors, most_errors)
        positions = generator.choice(spare, errors, replace=False) if errors else []
        llrs = channel.plant_errors(channel.clean_llrs(codeword, 20), codeword, positions, generator, magnitude=2)
        for (word, symbol), reliability in marked.items():
            if word == number:
                llrs[symbol][0] = reliability if llrs[symbol][0] > 0 else -reliability
        words.append(llrs)
    return words


def send_back_to_back(bench, fields, words):
    depth = fields.depth
    beats = []
    for start in range(0, len(words), depth):
        beats += frame_beats(words[start:start + depth], profile=2, tag=0x80 + start // depth)
    bench.send_beats(beats)


def data_mask(array):
    return parity_bit(array) - 1


class RingFlip:
    """Flips the ring entry of each marked symbol once its word has written it.

    With ``stays`` false a flip is put back once PARITY_ERRORS shows the
    read that met it, so it fails the first run's read alone.
    """

    def __init__(self, bench, ring, targets, stays):
        self.bench = bench
        self.ring = ring
        self.targets = dict(targets)
        self.stays = stays
        self.flipped = []
        self.found = {}
        self.restored = 0
        self.done = False
        # stale entries of an earlier test could match a marked value
        for address in range(len(ring)):
            ring[address].value = 0

    def _scan(self):
        mask = data_mask(self.ring) & 0xFFFF
        waiting = {value: key for key, value in self.targets.items() if key not in self.found}
        if not waiting:
            return
        for address in range(len(self.ring)):
            value = int(self.ring[address].value)
            key = waiting.pop(value & mask, None)
            if key is None:
                continue
            self.ring[address].value = value ^ parity_bit(self.ring)
            self.found[key] = address
            self.flipped.append((address, value ^ parity_bit(self.ring)))
            self.bench.dut._log.info("ring entry %d of word %d symbol %d flipped at cycle %d", address, *key,
                                     self.bench.cycle)

    async def run(self):
        if not self.stays:
            cocotb.start_soon(self._put_back())
        while not self.done and len(self.found) < len(self.targets):
            await FallingEdge(self.bench.dut.clk)
            self._scan()

    async def _put_back(self):
        # flips are met in ring order, so the count says how many reads have met one
        while not self.done and self.restored < len(self.targets):
            count = await self.bench.read(PARITY_ERRORS)
            while self.restored < min(count, len(self.flipped)):
                address, value = self.flipped[self.restored]
                if int(self.ring[address].value) == value:
                    self.ring[address].value = value ^ parity_bit(self.ring)
                self.restored += 1


def ring_symbol(octet):
    return hard_symbol(octet) << 8 | int(np.abs(octet).min())


async def ring_case(dut, fields, stays, count=SHORT_WORDS, flips=None):
    """The ring entries of the (word, symbol) pairs in ``flips`` flipped, by default word 3's first symbol
    and word 9's last."""
    bench = await parity_bench(dut, fields)
    flips = flips or [(3, 0), (9, fields.n - 1)]
    marked = dict(zip(flips, MARKS))
    words = traffic(fields, bench.rng, count, 0, marked)
    for word, _ in marked:
        if stays:
            bench.fixups[word] = lambda entry: parity.stored_flip(bench.model, entry, "hard word ring")
        else:
            bench.fixups[word] = lambda entry: parity.read_errors(bench.model, entry, "hard word ring", 1)
    targets = {key: ring_symbol(words[key[0]][key[1]]) for key in marked}
    flipper = RingFlip(bench, memory(dut, "hard word ring"), targets, stays)
    task = cocotb.start_soon(flipper.run())
    send_back_to_back(bench, fields, words)
    await bench.drain(bound=DRAIN_BOUND)
    flipper.done = True
    task.cancel()
    missing = [key for key in marked if key not in flipper.found]
    if missing:
        raise AssertionError(f"ring entries of (word, symbol) {missing} never took their values")
    dut._log.info("ring flips %s, %d put back", flipper.found, flipper.restored)
    await finish_against_model(bench, count)


async def finish_against_model(bench, words):
    """Records, slots, counters and PARITY_ERRORS against the model, with every word answered in order."""
    count = await bench.read(PARITY_ERRORS)
    bench.dut._log.info("PARITY_ERRORS %d, model %d; records %s", count, bench.model.stats["PARITY_ERRORS"],
                        [str(record) for record in bench.records])
    bench.check(len(bench.model.words) == words, f"model has {len(bench.model.words)} words, {words} sent")
    bench.check([record.seq for record in bench.records] == list(range(words)),
                f"records in order {[record.seq for record in bench.records]}")
    await bench.finish()


@cocotb.test()
async def test_parity_ring_rs3_once(dut):
    await ring_case(dut, RS3, stays=False)


@cocotb.test()
async def test_parity_ring_rs3_stays(dut):
    await ring_case(dut, RS3, stays=True)


@cocotb.test()
async def test_parity_ring_rs3_across_end(dut):
    # word 42's last symbol lands in entry 0 again, after the ring's end
    await ring_case(dut, RS3, stays=True, count=TURN_WORDS, flips=[(21, 0), (42, 2)])


@cocotb.test()
async def test_parity_ring_rs8_depth2_once(dut):
    await ring_case(dut, RS8, stays=False)


@cocotb.test()
async def test_parity_ring_rs8_depth2_stays(dut):
    await ring_case(dut, RS8, stays=True)


class HeaderFlip:
    """Flips the Chien header entry that the word numbered ``target`` loads, and leaves it flipped.

    Every entry is cleared first and every word has an error, so each load
    changes the entry it writes, and the (target + 1)-th change is the
    target's load.
    """

    def __init__(self, bench, headers, target):
        self.bench = bench
        self.headers = headers
        self.target = target
        self.loads = 0
        self.address = None
        self.done = False
        for address in range(len(headers)):
            headers[address].value = 0
        self.values = [0] * len(headers)

    async def run(self):
        dut = self.bench.dut
        while not self.done and self.address is None:
            await FallingEdge(dut.clk)
            for address in range(len(self.headers)):
                value = int(self.headers[address].value)
                if value == self.values[address]:
                    continue
                self.values[address] = value
                if self.loads == self.target:
                    self.headers[address].value = value ^ parity_bit(self.headers)
                    self.address = address
                    dut._log.info("Chien header entry %d of word %d flipped at cycle %d", address, self.target,
                                  self.bench.cycle)
                self.loads += 1


async def header_case(dut, fields, target, target_errors=None, count=None):
    bench = await parity_bench(dut, fields)
    count = count or (SHORT_WORDS if fields.n <= 8 else 6)
    words = traffic(fields, bench.rng, count, 1)
    if target_errors is not None:
        words[target] = traffic(fields, bench.rng, 1, target_errors, most_errors=target_errors)[0]
    bench.fixups[target] = lambda word: parity.stored_flip(bench.model, word, "Chien header")
    flipper = HeaderFlip(bench, memory(dut, "Chien header"), target)
    task = cocotb.start_soon(flipper.run())
    send_back_to_back(bench, fields, words)
    await bench.drain(bound=DRAIN_BOUND)
    flipper.done = True
    task.cancel()
    if flipper.address is None:
        raise AssertionError(f"{flipper.loads} header loads seen, word {target}'s never")
    word = bench.model.words[target]
    bench.check(word.result.escalation == (target_errors is not None) and not word.handed,
                f"stimulus: word {target} escalation {word.result.escalation}, handed {word.handed}")
    await finish_against_model(bench, count)


@cocotb.test()
async def test_parity_chien_header_rs3(dut):
    await header_case(dut, RS3, target=5)


@cocotb.test()
async def test_parity_chien_header_rs3_second_turn(dut):
    await header_case(dut, RS3, target=20, count=TURN_WORDS // 2)


@cocotb.test()
async def test_parity_chien_header_rs8_depth2(dut):
    await header_case(dut, RS8, target=6)


@cocotb.test()
async def test_parity_chien_header_rs40_not_escalated(dut):
    # beyond t on a profile with MAX_LIST 2, so only the poison keeps the word off the engines
    await header_case(dut, RS40, target=3, target_errors=5)


# Soft engine RAMs
class WrittenWordFlip:
    """Flips the parity bit of one word after the design writes it, one word at a time.

    A flipped word that is written again before any read is left and the next
    written word is flipped, so one read meets a flipped word. With ``events``
    = 2 the flipped word stays after the first parity interrupt, and when the
    restarted word writes it again it is flipped once more, so that the
    restarted pass meets it too. The last flip is restored at the end.
    """

    QUIET_CYCLES = 16

    def __init__(self, bench, arrays, events, rams=None):
        self.bench = bench
        self.arrays = arrays
        self.events = events
        self.seen = 0
        self.flipped = None
        self.rearm = False
        self.flips = 0
        self.done = False
        # Two data bits of every word are inverted first, which keeps its parity, so that a write of
        # the value an earlier test left is still seen as a write.
        self.values = []
        for array in arrays:
            values = [int(array[address].value) ^ 3 for address in range(len(array))]
            for address, value in enumerate(values):
                array[address].value = value
            self.values.append(values)

        # With the RAM wrappers given, a scan after the first reads only the
        # words written since the last one, which the write ports tell, instead
        # of every word. Reading every word each cycle is slow for large RAMs.
        self.rams = rams
        self.scanned = False
        self.writes = []
        self.pending = set()
        self.watch = cocotb.start_soon(self._watch()) if rams is not None else None

    async def _watch(self):
        # a write sampled here lands at the next rising edge
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            now = get_sim_time()
            for number, ram in enumerate(self.rams):
                if int(ram.write_enable.value):
                    self.writes.append((now, number, int(ram.write_address.value)))

    def _scan_order(self):
        """(array number, address) of every word that can differ from self.values, in scan order."""
        now = get_sim_time()
        landed = {(number, address) for time, number, address in self.writes
                  if time < now and address < len(self.arrays[number])}
        self.writes = [write for write in self.writes if write[0] >= now]
        if self.rams is None or not self.scanned:
            self.scanned = True
            self.pending = set()
            return [(number, address) for number, array in enumerate(self.arrays) for address in range(len(array))]
        landed |= self.pending
        self.pending = set()
        return sorted(landed)

    def _flip(self, array, address, value):
        array[address].value = value
        self.pending.add((next(n for n, a in enumerate(self.arrays) if a is array), address))

    async def run(self):
        dut = self.bench.dut
        quiet = 0
        while not self.done:
            await FallingEdge(dut.clk)
            if int(dut.irq.value):
                self.seen += 1
                if self.seen >= self.events:
                    self._restore()
                    return
                await self.bench.write(IRQ_STATUS, IRQ_PARITY)
                self.rearm = True
                continue
            if self.flipped is not None:
                array, address, value = self.flipped
                current = int(array[address].value)
                if current != value and self.rearm:
                    self.rearm = False
                    self.flipped = (array, address, current ^ parity_bit(array))
                    self._flip(array, address, current ^ parity_bit(array))
                    self.flips += 1
                elif current != value:
                    # written again before a read met it
                    self.flipped = None
                    quiet = self.QUIET_CYCLES
                continue
            if quiet:
                quiet -= 1
            for number, address in self._scan_order():
                array, values = self.arrays[number], self.values[number]
                value = int(array[address].value)
                if value != values[address]:
                    values[address] = value
                    if self.flipped is None and not quiet:
                        flipped = value ^ parity_bit(array)
                        self._flip(array, address, flipped)
                        self.flipped = (array, address, flipped)
                        self.flips += 1

    def _restore(self):
        if self.watch is not None and not self.watch.done():
            self.watch.cancel()
        if self.flipped is not None:
            array, address, value = self.flipped
            if int(array[address].value) == value:
                array[address].value = value ^ parity_bit(array)
            self.flipped = None


class PrefixReadFlip:
    """Flips the parity bit of one histogram bin just before the prefix walk reads it.

    Every histogram read is followed by a write of the same bin, and a bin read
    in the cycle after its write takes the forwarded value without a parity
    check, so a flip made after a write often never meets a checked read. The
    prefix walk reads each bin once after its last count, and only its first
    bin can be forwarded, so a counted bin past the first is flipped there.
    """

    # sort_state_e
    SORT_PREFIX = 1
    IRQ_BOUND = 200

    def __init__(self, bench, array):
        self.bench = bench
        self.array = array
        self.seen = 0
        self.flipped = None
        self.flips = 0
        self.done = False
        # the sort unit holds the RAM wrapper, below the top level
        self.sort = _follow(bench.dut, ".".join(array._path.split(".")[1:-2]))

    async def run(self):
        dut = self.bench.dut
        sort = self.sort
        while not self.done:
            await FallingEdge(dut.clk)
            if int(sort.state_q.value) != self.SORT_PREFIX:
                continue
            address = int(sort.prefix_bin_q.value)
            counted = int(sort.bin_written_q.value) >> address & 1
            if address == int(sort.key_min_q.value) or not counted:
                continue

            value = int(self.array[address].value) ^ parity_bit(self.array)
            self.array[address].value = value
            self.flipped = (address, value)
            self.flips += 1

            # put back once the read has taken it, so that exactly one read meets it
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self._restore()
            self.seen = int(await irq_seen(self.bench, self.IRQ_BOUND))
            return

    def _restore(self):
        if self.flipped is not None:
            address, value = self.flipped
            if int(self.array[address].value) == value:
                self.array[address].value = value ^ parity_bit(self.array)
            self.flipped = None


class AddressFlip:
    """Inverts the parity bit of word 0 of each array after every write of it, until the expected
    parity interrupts have been seen, and then puts the last flip back.

    Word 0 of these RAMs is read after its last write in every word: stream
    index 0 of the position RAM by the sort's scatter, rank 0 of the sorted
    list and of the result RAM by the re-encoder and the by-stream copy, stream
    index 0 of the by-stream RAM by every rebuild sweep, the first kept row of
    the row RAM by the feeder of the first pass, and symbol 0 of the released
    word RAM slot by the check before the release. Flipping again after each
    write keeps the word bad for the last read whatever the timing. The first
    read that meets it restarts or poisons the word, and the engine reads
    nothing more of the word before the restart has written it again.
    """

    ADDRESS = 0

    def __init__(self, bench, arrays, events):
        self.bench = bench
        self.arrays = arrays
        self.events = events
        self.seen = 0
        self.flips = 0
        self.done = False
        self.irq = 0
        # Two data bits are inverted first, which keeps the parity, so that a write of the value an
        # earlier test left is still seen as a write.
        self.values = []
        self.flipped = [False] * len(arrays)
        for array in arrays:
            value = int(array[self.ADDRESS].value) ^ 3
            array[self.ADDRESS].value = value
            self.values.append(value)

    async def run(self):
        dut = self.bench.dut
        while not self.done:
            await FallingEdge(dut.clk)
            irq = int(dut.irq.value)
            if irq and not self.irq:
                self.seen += 1
                if self.seen >= self.events:
                    self._restore()
                    return
                # cleared beside the watch, so that no write of the word is missed meanwhile
                cocotb.start_soon(self.bench.write(IRQ_STATUS, IRQ_PARITY))
            self.irq = irq
            for number, array in enumerate(self.arrays):
                value = int(array[self.ADDRESS].value)
                if value != self.values[number]:
                    value ^= parity_bit(array)
                    array[self.ADDRESS].value = value
                    self.values[number] = value
                    self.flipped[number] = True
                    self.flips += 1

    def _restore(self):
        for number, array in enumerate(self.arrays):
            if self.flipped[number] and int(array[self.ADDRESS].value) == self.values[number]:
                array[self.ADDRESS].value = self.values[number] ^ parity_bit(array)
            self.flipped[number] = False


def engine_arrays(dut, name, engine):
    if name == "node RAM":
        return [memory(dut, name, index=row, engine=engine, row=row) for row in range(5)]
    if name == "word RAM":
        return [memory(dut, name, index=slot, engine=engine, slot=slot) for slot in range(5)]
    return [memory(dut, name, engine=engine)]


async def engine_case(dut, name, engine, events):
    """Two rescued words, one per engine; the word of ``engine`` meets ``events`` parity errors."""
    bench = await parity_bench(dut, SOFT)
    llrs = rescued_words(SOFT, bench.rng, 2)
    if events == 1:
        retry(bench, engine)
    elif events == 2:
        poison(bench, engine, retried=True, in_soft_pass=True)
    arrays = engine_arrays(dut, name, engine)
    if name == "histogram" and events == 1:
        flipper = PrefixReadFlip(bench, arrays[0])
    elif name == "node RAM":
        path = MEMORIES[name].rsplit(".", 1)[0]
        rams = [_follow(dut, path.format(engine=engine, row=row)) for row in range(len(arrays))]
        flipper = WrittenWordFlip(bench, arrays, max(events, 1), rams)
    else:
        flipper = AddressFlip(bench, arrays, max(events, 1))
    task = cocotb.start_soon(flipper.run())
    bench.send_beats(frame_beats(llrs, profile=2, tag=0x40 + engine))
    await bench.drain(bound=20000)
    flipper.done = True
    await RisingEdge(dut.clk)
    task.kill()
    flipper._restore()
    dut._log.info("%s of engine %d: %d words flipped, %d parity interrupts", name, engine, flipper.flips,
                  flipper.seen)
    bench.check(flipper.flips >= 1, f"no word of the {name} was written")
    await finish_with_count(bench, events)


def engine_test(name, engine, events):
    async def run(dut):
        await engine_case(dut, name, engine, events)
    label = name.replace(" ", "_").replace("-", "_").lower()
    run.__name__ = f"test_parity_engine{engine}_{label}_{'once' if events == 1 else 'twice'}"
    run.__qualname__ = run.__name__
    return cocotb.test()(run)


ENGINE_CASES = [(name, 0, 1) for name in ENGINE_RAMS] + [
    ("position RAM", 1, 1), ("sorted list", 1, 1), ("position RAM", 0, 2), ("sorted list", 0, 2)]
for _case in ENGINE_CASES:
    _test = engine_test(*_case)
    globals()[f"test_parity_engine{_case[1]}_{_case[0]}_{_case[2]}"] = _test
del _case, _test


# Output data queue
async def data_queue_case(dut, fields, stimulus, source, fixup):
    bench = await parity_bench(dut, fields)
    llrs = stimulus(bench.rng)
    fixup(bench)
    # W held for a while so that the queue keeps its words
    bench.monitor.w_stall.hold(bench.cycle, 3000)
    flipper = WrittenWordFlip(bench, [memory(dut, "output data queue", source=source)], 1)
    task = cocotb.start_soon(flipper.run())
    bench.send_beats(frame_beats(llrs, profile=2, tag=0x60 + source))
    await bench.drain(bound=20000)
    flipper.done = True
    await RisingEdge(dut.clk)
    task.kill()
    flipper._restore()
    bench.check(flipper.flips >= 1, f"no word of data queue source {source} was written")
    # every flipped word belongs to the one word, which is poisoned once
    await finish_with_count(bench, (1, flipper.flips))


@cocotb.test()
async def test_parity_data_queue_hard(dut):
    fields = HARD.with_(depth=1)
    await data_queue_case(dut, fields, lambda rng: [planted_word(fields, rng, 2)], HARD_SOURCE,
                          lambda bench: poison(bench, 0))


@cocotb.test()
async def test_parity_data_queue_engine(dut):
    # the engine's write meets the flip; a word poisoned in the data queue keeps the bytes that write sent
    fields = SOFT.with_(depth=1)
    await data_queue_case(dut, fields, lambda rng: rescued_words(fields, rng, 1), 1,
                          lambda bench: poison(bench, 0, in_soft_pass=True, keep_passes=True, slot_as_sent=True))
