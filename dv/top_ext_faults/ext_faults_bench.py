"""Extrinsic write capture, extrinsic bus errors and memory watches for the extrinsic fault tests."""

import sys
from pathlib import Path

DV_DIR = Path(__file__).resolve().parents[1]
for _folder in (DV_DIR / "top", DV_DIR / "top_soft"):
    if str(_folder) not in sys.path:
        sys.path.insert(0, str(_folder))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402

import tb  # noqa: E402
from model import extrinsic as ext  # noqa: E402
from model.top_model import IRQ_PARITY, TopModel, frame_beats  # noqa: E402
from tb import AXI_OKAY, AXI_SLVERR, EXT_BASE, IRQ_ENABLE  # noqa: E402
from test_top_parity import memory, parity_bit  # noqa: E402

from stimulus import faded  # noqa: E402

EXT_BASE_LO = 0x050
EXT_BASE_HI = 0x054
REGION_BYTES = ext.SLOT_BYTES << 16

WORD_RAM_SLOTS = 5
ENGINES = 2


def pext(index):
    return 0x40C + 0x20 * index


def ring_size(bench):
    return 1 << bench.ring_log2


def in_region(address):
    return EXT_BASE <= address < EXT_BASE + REGION_BYTES


# Set-up
async def enable_parity_irq(bench):
    await bench.write(IRQ_ENABLE, IRQ_PARITY)


def send_words(bench, index, fields, llrs, tag=0):
    depth = fields.depth
    for start in range(0, len(llrs), depth):
        bench.send_beats(frame_beats(llrs[start:start + depth], tag=(tag + start // depth) & 0xFFFF,
                                     profile=index))


# Extrinsic bursts
class ExtTrace:
    """Every burst into the extrinsic region, by word and chunk, beside the bench's own checks.

    A burst belongs to the oldest word without a record whose slot it hits, as
    the bench has it. The trace can answer SLVERR to one chunk of a chosen
    write of a word (the hard path's or the engine's), which the bench's
    injection by slot and chunk cannot tell apart, and it keeps every burst of
    a word for the count of bytes written.
    """

    def __init__(self, bench):
        self.bench = bench
        self.by_seq = {}
        self.faults = []
        self.answered_errors = []
        self.bursts = 0
        self.baseline = bench.ext_checked
        bench.monitor.on_burst.append(self._burst)
        self._next_response = bench.monitor.response_for
        bench.monitor.response_for = self._response_for
        self._bench_reset = bench.reset
        bench.reset = self._reset

    async def _reset(self, *args, **options):
        self.by_seq = {}
        self.faults = []
        await self._bench_reset(*args, **options)
        self.baseline = self.bench.ext_checked

    def locate(self, address):
        """(seq, chunk) of an extrinsic address, or None."""
        bench = self.bench
        size = ring_size(bench)
        index, inside = divmod(address - EXT_BASE, ext.SLOT_BYTES)
        if inside % ext.CHUNK_BYTES or index >= size:
            return None
        seq = next((s for s in range(len(bench.records), len(bench.model.words)) if s % size == index), None)
        return None if seq is None else (seq, inside // ext.CHUNK_BYTES)

    def fail_chunk(self, seq, chunk=0, run=0):
        """Answer SLVERR to chunk ``chunk`` of write ``run`` (0 the hard path's, 1 the engine's) of ``seq``."""
        self.faults.append((seq, chunk, run))

    def _response_for(self, burst):
        if not in_region(burst.address):
            return self._next_response(burst)
        place = self.locate(burst.address)
        if place is None:
            return AXI_OKAY
        seq, chunk = place
        run = sum(1 for b in self.by_seq.get(seq, []) if b.ext_chunk == chunk)
        if (seq, chunk, run) in self.faults:
            self.faults.remove((seq, chunk, run))
            self.answered_errors.append((seq, chunk, run))
            return AXI_SLVERR
        return AXI_OKAY

    def _burst(self, burst):
        if not in_region(burst.address):
            return
        self.bursts += 1
        place = self.locate(burst.address)
        if place is not None:
            burst.ext_seq, burst.ext_chunk = place
            self.by_seq.setdefault(place[0], []).append(burst)

    def finish(self):
        """The bench compared as many slots as records with EXT_VALID, and every planned SLVERR was answered."""
        bench = self.bench
        valid = sum(1 for record in bench.records if record.ext_valid)
        checked = bench.ext_checked - self.baseline
        bench.check(checked >= valid, f"{checked} extrinsic slots compared for {valid} records with EXT_VALID")
        bench.check(not self.faults, f"planned extrinsic bus errors never answered: {self.faults}")
        bench.dut._log.info("EXT %d extrinsic bursts, %d slots compared with the model, SLVERR answered to %s",
                            self.bursts, checked, self.answered_errors)
        return checked


def writes_per_byte(bench, trace, seq):
    """Times each data byte and each extrinsic byte of a word was written, by byte address."""
    counts = {}
    bursts = list(bench.writes.get(seq, [])) + list(trace.by_seq.get(seq, []))
    for burst in bursts:
        for beat, (_, strobe, _) in enumerate(burst.beats):
            for lane in range(16):
                if strobe >> lane & 1:
                    address = burst.address + 16 * beat + lane
                    counts[address] = counts.get(address, 0) + 1
    return counts


def check_written_once(bench, trace, seq, complete=True):
    """No data or extrinsic byte of the word written twice, and with ``complete`` every one of them written."""
    word = bench.model.words[seq]
    counts = writes_per_byte(bench, trace, seq)
    twice = sorted(address for address, count in counts.items() if count > 1)
    bench.check(not twice, f"word {seq}: {len(twice)} bytes written more than once, first at "
                f"{twice[0] if twice else 0:#x}")
    data_base = bench.model.slot_address(tb.SLOT_BASE, seq, bench.ring_log2)
    ext_base = ext.slot_address(EXT_BASE, seq, ring_size(bench))
    data = sum(1 for i in range(word.k) if data_base + i in counts)
    extrinsic = sum(1 for i in range(8 * word.profile.n) if ext_base + i in counts)
    if complete:
        bench.check(data == word.k, f"word {seq}: {data} of {word.k} data bytes written")
        bench.check(extrinsic == 8 * word.profile.n,
                    f"word {seq}: {extrinsic} of {8 * word.profile.n} extrinsic bytes written")
    bench.dut._log.info("word %d: %d data and %d extrinsic bytes written, %d of them more than once", seq, data,
                        extrinsic, len(twice))


class WaitCounter:
    """Cycles in which the block offers a W beat and the subordinate holds wready low."""

    def __init__(self, bench):
        self.bench = bench
        self.cycles = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wready.value):
                self.cycles += 1


def in_flight(bench):
    """Bursts issued and not yet answered."""
    return sum(1 for burst in bench.monitor.bursts if burst.b_cycle < 0)


# Memory watches
class WordRams:
    """The word RAM slots of both engines, searched for whole words of the released candidate set."""

    def __init__(self, bench, n):
        self.bench = bench
        self.n = n
        dut = bench.dut
        self.arrays = [memory(dut, "word RAM", index=slot, engine=engine, slot=slot)
                       for engine in range(ENGINES) for slot in range(WORD_RAM_SLOTS)]
        self.symbol_mask = 0xFF
        # Two data bits of every word are inverted, which keeps the parity, so that a word left by an
        # earlier test is not taken for a new one.
        for array in self.arrays:
            for address in range(n):
                array[address].value = int(array[address].value) ^ 3

    def holds(self, array, word):
        return all(int(array[j].value) & self.symbol_mask == int(word[j]) for j in range(self.n))

    def holders(self, word):
        last = int(word[self.n - 1])
        return [array for array in self.arrays
                if int(array[self.n - 1].value) & self.symbol_mask == last and self.holds(array, word)]

    async def wait_all(self, words, bound=40000):
        """Wait until every word is whole in some slot at once; the slots that hold each."""
        for _ in range(bound):
            await FallingEdge(self.bench.dut.clk)
            found = [self.holders(word) for word in words]
            if all(found):
                return found
        raise AssertionError(f"the word RAMs never held all {len(words)} words of the candidate set at once")


class HeldFlip:
    """Flips the parity bit of chosen memory words, again after each rewrite, until the parity
    interrupt rises, and then puts back every flip that is still in place.

    A rewrite before any read would otherwise leave no flip to meet, and the
    interrupt rises two cycles after the read that met it, long before a
    restarted word writes these memories again.
    """

    def __init__(self, bench, places, restore=True):
        self.bench = bench
        self.places = list(places)
        self.restore = restore
        self.flips = 0
        self.seen = False
        self.values = {}
        for array, address in self.places:
            self._flip(array, address)
        self.task = cocotb.start_soon(self._run())

    def _flip(self, array, address):
        value = int(array[address].value) ^ parity_bit(array)
        array[address].value = value
        self.values[(id(array), address)] = value
        self.flips += 1

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.irq.value):
                self.seen = True
                if self.restore:
                    self.put_back()
                return
            for array, address in self.places:
                if int(array[address].value) != self.values[(id(array), address)]:
                    self._flip(array, address)

    def put_back(self):
        for array, address in self.places:
            value = self.values[(id(array), address)]
            if int(array[address].value) == value:
                array[address].value = value ^ parity_bit(array)

    def stop(self):
        self.task.cancel()


# Stimulus
def model_word(fields, llrs):
    """The word a fresh model makes of one codeword of LLRs."""
    model = TopModel(soft_engines=True)
    model.table.write(0, fields.with_(depth=1))
    model.commit(0)
    model.accept_beats(frame_beats([llrs], profile=0))
    return model.words[0]


def competitor_words(fields, rng, count, limit=5000):
    """Faded words that the soft path releases OK with a kept candidate of the last pass other than d."""
    generator = np.random.default_rng(rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2
    out = []
    for _ in range(limit):
        _, llrs = faded(fields, generator, errors=int(generator.integers(t, 2 * t - 1)))
        word = model_word(fields, llrs)
        if word.soft is None or word.soft.status != "OK":
            continue
        d = [int(v) for v in word.soft.word]
        others = [c for c in word.soft.trace[-1].candidates if [int(v) for v in c] != d]
        if others:
            out.append(llrs)
            if len(out) == count:
                return out
    raise AssertionError(f"no word with a competitor in {limit} tries")


def candidate_set(word):
    """d first, then the other distinct words of C, as lists of symbols."""
    words = [[int(v) for v in word.soft.word]]
    for candidate in word.soft.trace[-1].candidates:
        candidate = [int(v) for v in candidate]
        if candidate not in words:
            words.append(candidate)
    return words
