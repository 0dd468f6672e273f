"""Profiles, figures and record checks shared by the fallback's top-level tests."""

import sys
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

from model import extrinsic  # noqa: E402
from model.hard import PATH_BYPASS, PATH_SOFT, STATUS_FAILED, STATUS_OK  # noqa: E402
from model.profiles import CompiledProfile, ProfileFields  # noqa: E402
from model.test_pattern import tp_decode  # noqa: E402
from model.top_model import STATISTICS  # noqa: E402

import cover_points as coverage  # noqa: E402
from tb import EXT_FILL, RING_BASE  # noqa: E402

ACCEPT_TARGET = 0.98
LATENCY_TARGET = 600

# RS(255,223) at depth 8, the line-rate shape
RS255 = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256)
LIST_ZERO = RS255.with_(max_list=0, overload=0, ext_en=1, beta=16, tp_eta=4)
LIST_ONE = RS255.with_(max_list=1, overload=0, tp_eta=4)

TP_QUEUE_DEPTH = 4

COUNTERS = ("TP_TAKEN", "TP_OK", "TP_SCREENED", "TP_FAILED", "TP_TURNED_AWAY", "WORDS_ESCALATED")


async def counters(bench, names=COUNTERS):
    return {name: await bench.read(STATISTICS[name]) for name in names}


# Input and output timing

def accept_figures(bench, start_beat=0, skip_beats=0):
    """(accept fraction, cycles without a beat) over the beats from ``start_beat``, and the cycles
    without a beat after the first ``skip_beats`` of them."""
    cycles = bench.monitor.soft_cycles[start_beat:]
    span = cycles[-1] - cycles[0] + 1
    later = cycles[skip_beats:]
    later_gaps = (later[-1] - later[0] + 1 - len(later)) if later else 0
    return len(cycles) / span, span - len(cycles), later_gaps


def frame_latencies(bench, words, depth):
    """Cycles from each frame's last accepted beat to the first W beat of its words' data writes."""
    out = []
    cycles = bench.monitor.soft_cycles
    for start in range(0, len(words), depth):
        frame = words[start:start + depth]
        last = max(cycles[word.last_beat] for word in frame)
        first = min(bench.writes[word.seq][0].w_cycles[0] for word in frame if bench.writes.get(word.seq))
        out.append(first - last)
    return out


def hard_write_gaps(bench, words):
    """Cycles between the first W beats of consecutive words' first data writes (the hard path's)."""
    starts = [bench.writes[word.seq][0].w_cycles[0] for word in words if bench.writes.get(word.seq)]
    return [later - earlier for earlier, later in zip(starts, starts[1:])]


# Records

def record_of(bench, word):
    return bench.records[word.seq]


def turned_away(record):
    return record.status == STATUS_FAILED and record.path == PATH_BYPASS and record.tp_route == 0


def by_fallback(record):
    return record.path == PATH_SOFT and record.tp_route != 0


def route_counts(bench, words):
    counts = {"engine": 0, "fallback": 0, "turned_away": 0, "hard": 0}
    for word in words:
        record = record_of(bench, word)
        if by_fallback(record):
            counts["fallback"] += 1
        elif turned_away(record):
            counts["turned_away"] += 1
        elif record.path == PATH_SOFT:
            counts["engine"] += 1
        else:
            counts["hard"] += 1
    return counts


def check_order(bench, first_seq=0):
    """Every word has exactly one record, at its own place in sequence order."""
    bench.check(len(bench.records) == len(bench.model.words),
                f"{len(bench.records)} records for {len(bench.model.words)} words")
    for seq, record in enumerate(bench.records[first_seq:], start=first_seq):
        bench.check(record.seq == seq, f"record {seq} carries sequence number {record.seq}")


class SlotCheck:
    """At every record of a fallback word released OK, its extrinsic slot against a fresh tp_decode.

    This runs beside the bench's own check, which takes its values from the
    model, and uses the word's LLR sums and the profile alone.
    """

    def __init__(self, bench, eta_of):
        self.bench = bench
        self.eta_of = eta_of
        self.checked = []
        bench.monitor.on_burst.append(self._burst)

    def _burst(self, burst):
        bench = self.bench
        size = 1 << bench.ring_log2
        if not RING_BASE <= burst.address < RING_BASE + 16 * size:
            return
        record = getattr(burst, "record", None)
        if record is None or record.seq >= len(bench.model.words):
            return
        word = bench.model.words[record.seq]
        if not (by_fallback(record) and record.status == STATUS_OK and word.profile.ext_en):
            return
        profile = CompiledProfile(word.profile.fields, word.profile.index)
        result = tp_decode(profile, word.llrs, self.eta_of(word), bench.model.screen_threshold)
        if result.extrinsic is None:
            bench.check(False, f"word {word.seq}: released OK by the fallback, which the model does not release")
            return
        index = word.seq % size
        n = word.profile.n
        memory = bench.ext_memory.get(index, bytearray([EXT_FILL]) * extrinsic.SLOT_BYTES)
        expected = extrinsic.slot_bytes(result.extrinsic)
        got = bytes(memory[:8 * n])
        if got != expected:
            diff = [i for i in range(8 * n) if got[i] != expected[i]]
            first = diff[0]
            bench.check(False, f"word {word.seq}: extrinsic byte {first} (e({first // 8}, {first % 8})) is "
                        f"{got[first]:#04x}, tp_decode gives {expected[first]:#04x}, {len(diff)} bytes differ")
        bench.check(record.tp_found == result.found,
                    f"word {word.seq}: TP_FOUND {record.tp_found}, tp_decode finds {result.found}")
        self.checked.append((word.seq, result.found, max(len(c.patterns) for c in result.codewords)))


def log_counters(dut, label, values):
    dut._log.info("%s %s", label, " ".join(f"{name} {value}" for name, value in values.items()))


class QueueWatch:
    """The fallback queue's occupancy, from the scheduler's tp_taken pulse and the fallback's start handshake.

    A word may be turned away only while the queue holds four words, which is
    checked in the cycle of the scheduler's tp_turned_away pulse.
    """

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.taken = dut.u_esc_sched.tp_taken
        self.turned_away = dut.u_esc_sched.tp_turned_away
        self.start_valid = dut.u_tp.sched_tp_start_valid
        self.start_ready = dut.u_tp.tp_sched_start_ready
        self.occupancy = 0
        self.entries = 0
        self.takes = 0
        self.away = 0
        self.away_with_room = []
        self.lowest = 0
        self.highest = 0
        self.full_cycles = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        bench = self.bench
        while True:
            await RisingEdge(bench.dut.clk)
            if bench.in_reset:
                continue
            taken = int(self.taken.value)
            start = int(self.start_valid.value) and int(self.start_ready.value)
            away = int(self.turned_away.value)
            if away:
                self.away += 1
                if self.occupancy < TP_QUEUE_DEPTH:
                    self.away_with_room.append((bench.cycle, self.occupancy))
                else:
                    coverage.sample_tp_queue_full("bypass")
            self.entries += taken
            self.takes += start
            self.occupancy += taken - start
            self.full_cycles += self.occupancy >= TP_QUEUE_DEPTH
            self.lowest = min(self.lowest, self.occupancy)
            self.highest = max(self.highest, self.occupancy)

    def check(self):
        bench = self.bench
        self.task.cancel()
        bench.check(0 <= self.lowest and self.highest <= TP_QUEUE_DEPTH,
                    f"fallback queue seen from {self.lowest} to {self.highest} words, over its {TP_QUEUE_DEPTH}")
        bench.check(not self.away_with_room,
                    f"{len(self.away_with_room)} words turned away while the fallback queue had room, first "
                    f"(cycle, words in the queue) {self.away_with_room[:1]}")
        bench.check(self.entries == self.takes, f"{self.entries} words entered the fallback queue, {self.takes} taken")

    def summary(self):
        return (f"{self.entries} entered, {self.takes} taken, {self.away} turned away, occupancy {self.lowest} to "
                f"{self.highest}, {self.full_cycles} cycles full")
