"""The dv/top bench with the soft path: two data writes per escalated word and model outcomes of the soft path.

The bench itself lives in dv/top/tb.py and is imported, not copied. This
module only changes what the soft path changes: which word a data burst
belongs to (a slot can be written twice), the admissible write sequences of
each outcome, outcomes that depend on timing (bypass, timeout) and the final
checks, where WORDS_ESCALATED and WORDS_SCREENED are now compared.
"""

import sys
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

import cover_points as coverage  # noqa: E402
import tb  # noqa: E402
from model.hard import PATH_BYPASS, PATH_SOFT  # noqa: E402
from model.records import FLAG_TIMEOUT, Record  # noqa: E402
from model.top_model import STATISTICS, TopModel, slot_beats  # noqa: E402
from tb import AXI_OKAY, PROD_IDX, IRQ_STATUS, SLOT_BASE, Bench, CheckError  # noqa: E402

WATCHDOG = tb.WATCHDOG


def burst_message(burst, k):
    """The k message bytes of a data burst, by strobe (None where a byte is not strobed)."""
    out = []
    for i in range(k):
        data, strobe, _ = burst.beats[i // 16]
        lane = i % 16
        out.append(data >> (8 * lane) & 0xFF if strobe >> lane & 1 else None)
    return out


class SoftBench(Bench):
    """Bench with a TopModel that has soft engines."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.model = TopModel(soft_engines=True)
        self.writes = {}
        # seqs whose escalation may be bypassed (queue full under the bypass policy)
        self.bypass_admissible = set()
        self.bypassed = []
        self.timed_out = []
        self.record_cycles = {}

    async def reset(self, *args, **kwargs):
        await super().reset(*args, **kwargs)
        self.writes = {}
        self.bypass_admissible = set()
        self.bypassed = []
        self.timed_out = []
        self.record_cycles = {}

    # Admissible data writes
    @staticmethod
    def sequences(word):
        """Write sequences the specification allows for the word's outcome."""
        first = word.writes[0] if word.writes else list(word.slot)
        if word.outcome == "soft":
            return [[first, list(word.slot)]]
        if word.outcome in ("bypass", "timeout"):
            # the final content is what the hard path wrote; a repeat of it is allowed
            return [[first], [first, first]]
        return [[first]]

    def admissible(self, word):
        sequences = self.sequences(word)
        if word.seq in self.bypass_admissible and word.outcome == "soft":
            first = sequences[0][0]
            sequences += [[first], [first, first]]
        return sequences

    def _data_burst(self, burst, size):
        index = (burst.address - SLOT_BASE) // 256
        self.check((burst.address - SLOT_BASE) % 256 == 0, f"data burst at {burst.address:#x} not on a slot")
        # the word of a slot is the oldest one without a record (the window keeps the others out)
        seq = next((s for s in range(len(self.records), len(self.model.words)) if s % size == index), None)
        if seq is None:
            self.check(False, f"data write at {burst.address:#x} matches no word without a record")
            return
        burst.seq = seq
        self.data_bursts.append(burst)
        word = self.model.words[seq]
        writes = self.writes.setdefault(seq, [])
        writes.append(burst)
        self.check(((seq - burst.cons_at_issue) & 0xFFFFFFFF) < size,
                   f"word {seq}: data write issued with CONS_IDX {burst.cons_at_issue}, outside the window")
        expected = slot_beats(word.slot)
        if burst.length != len(expected):
            self.check(False, f"word {seq}: data burst of {burst.length} beats, expected {len(expected)}")
            return
        for beat, ((_, strobe, _), (_, want_strobe)) in enumerate(zip(burst.beats, expected)):
            self.check(strobe == want_strobe, f"word {seq} beat {beat}: wstrb {strobe:#06x}, expected {want_strobe:#06x}")
        if getattr(word, "slot_unchecked", False):
            return
        position = len(writes) - 1
        content = burst_message(burst, word.k)
        allowed = [s[position] for s in self.admissible(word) if len(s) > position]
        self.check(bool(allowed), f"word {seq}: data write {position + 1}, outcome {word.outcome} allows fewer")
        if allowed:
            self.check(content in allowed, f"word {seq}: data write {position + 1} holds {bytes(content).hex()}, "
                       f"allowed {[bytes(a).hex() for a in allowed]}")

    def _record_burst(self, burst, size):
        seq = len(self.records)
        record = Record.unpack(burst.beats[0][0])
        self.record_cycles[seq] = burst.aw_cycle
        if seq < len(self.model.words):
            word = self.model.words[seq]
            # timing-dependent outcome, admitted for this word and seen on the bus
            if record.path == PATH_BYPASS and word.outcome == "soft" and seq in self.bypass_admissible:
                self.model.mark_bypassed(word)
                self.bypassed.append(seq)
            if word.outcome == "timeout":
                self.timed_out.append(seq)
                for name in word.loose_fields:
                    # not fixed by the specification: taken as seen, within range
                    value = getattr(record, name)
                    self.check(value <= word.profile.max_list,
                               f"record {seq}: timeout with {name} {value} over the profile's maximum list size")
                    setattr(word.record, name, value)
            self._check_writes(word)
        super()._record_burst(burst, size)

    def _check_writes(self, word):
        if getattr(word, "slot_unchecked", False):
            return
        bursts = self.writes.get(word.seq, [])
        contents = [burst_message(b, word.k) for b in bursts]
        self.check(contents in self.sequences(word),
                   f"word {word.seq} ({word.outcome}): {len(contents)} data writes do not match the outcome")
        for earlier, later in zip(bursts, bursts[1:]):
            self.check(earlier.aw_cycle < later.aw_cycle,
                       f"word {word.seq}: second data write issued before the first")
        # the slot's content when the record is issued is the model's final slot
        if contents:
            self.check(contents[-1] == list(word.slot), f"word {word.seq}: slot holds "
                       f"{bytes(contents[-1]).hex()} at its record, expected {bytes(word.slot).hex()}")

    # Final checks, with two writes for escalated words
    async def finish(self, stats=True, irq=True, skip_stats=()):
        for _ in range(50):
            await RisingEdge(self.dut.clk)
        self.check(len(self.records) == len(self.model.words),
                   f"{len(self.records)} records for {len(self.model.words)} words")
        for word in self.model.words:
            count = len(self.writes.get(word.seq, []))
            allowed = {len(s) for s in self.admissible(word)}
            self.check(count in allowed, f"word {word.seq} ({word.outcome}): {count} data writes, "
                       f"allowed {sorted(allowed)}")
        okay = sum(1 for b in self.record_bursts if b.response == AXI_OKAY)
        produced = await self.read(PROD_IDX)
        self.check(produced == okay, f"PROD_IDX {produced}, expected {okay}")
        if stats:
            for name, address in STATISTICS.items():
                if name in skip_stats:
                    continue
                value = await self.read(address)
                self.check(value == self.model.stats[name], f"{name} reads {value}, expected {self.model.stats[name]}")
        if irq:
            status = await self.read(IRQ_STATUS)
            self.check(status == self.model.irq_status,
                       f"IRQ_STATUS {status:#x}, expected {self.model.irq_status:#x}")
        coverage.export()
        if self.errors:
            raise CheckError(f"{len(self.errors)} checks failed, first: {self.errors[0]}")


async def start_soft_bench(dut, **options):
    bench = SoftBench(dut, **options)
    await bench.start()
    return bench


def escalated(bench):
    return [w for w in bench.model.words if w.escalated]


def soft_path(word):
    return word.record.path == PATH_SOFT


def timed_out(word):
    return bool(word.record.flags & FLAG_TIMEOUT)


async def wait_cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)


def start_consumer(bench, period=16, lag=0):
    bench.consumer = cocotb.start_soon(bench.run_consumer(period, lag))
    return bench.consumer
