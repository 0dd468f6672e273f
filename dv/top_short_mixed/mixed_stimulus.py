"""Short codes mixed with long ones at the soft input: profiles, frames, and the order and slot checks."""

import sys
from dataclasses import dataclass, field
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import numpy as np  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

from model import channel  # noqa: E402
from model.flush import ABORTED  # noqa: E402
from model.hard import STATUS_ABORTED, STATUS_OK  # noqa: E402
from model.profiles import ProfileFields  # noqa: E402
from model.top_model import beat_index, flag_beats, frame_beats, tuser_fields  # noqa: E402

from codes import encode  # noqa: E402
from tb import burst_message  # noqa: E402

STRONG = 20
WEAK = 2

# Long codes
RS255 = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256, max_list=0, tp_eta=4)
RS40 = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=1, budget=256, max_list=1, tp_eta=0)
RS16 = ProfileFields(poly=0x2B, fcr=1, n=16, k=8, depth=4, budget=256, max_list=1, tp_eta=4, ext_en=1, beta=20)
LONG = {0: RS255, 1: RS40, 2: RS16}


def short(n, k, depth, poly, fcr, max_list, tp_eta, ext_en=0):
    budget = 20 if k == 1 else 64
    return ProfileFields(poly=poly, fcr=fcr, n=n, k=k, depth=depth, budget=budget, max_list=max_list,
                         tp_eta=tp_eta, ext_en=ext_en, beta=12 * ext_en)


# Short codes, each with its own field polynomial and FCR so that constants taken from the wrong
# profile give wrong data. RS(3,1) takes TP_ETA 3 at most.
SHORT = {
    3: short(3, 1, 1, 0x63, 200, 1, 0),
    4: short(3, 1, 2, 0x5F, 7, 0, 3),
    5: short(3, 1, 8, 0x1D, 255, 0, 0),
    6: short(4, 2, 1, 0x65, 254, 0, 4),
    7: short(4, 2, 2, 0x69, 0, 1, 4, ext_en=1),
    8: short(4, 2, 8, 0x71, 120, 0, 0),
    9: short(6, 2, 1, 0x87, 5, 0, 0),
    10: short(6, 2, 2, 0x8D, 33, 1, 0),
    11: short(6, 2, 8, 0xA9, 1, 0, 4, ext_en=1),
    12: short(8, 4, 1, 0xC3, 99, 1, 4),
    13: short(8, 4, 2, 0xCF, 2, 0, 4),
    14: short(8, 4, 8, 0xE7, 77, 1, 0),
}

PROFILES = {**LONG, **SHORT}


def with_erasures(fields):
    """ERASE_EN at the largest ERASE_MAX, with TP_ETA kept within n - ERASE_MAX."""
    erase_max = fields.n - fields.k - 2
    return fields.with_(erase_en=1, erase_max=erase_max, tp_eta=min(fields.tp_eta, fields.n - erase_max))


ERASE_PROFILES = {**LONG, **{index: with_erasures(fields) for index, fields in SHORT.items()}}


def reach(fields, erased):
    """Errors that the hard path corrects beside ``erased`` erasures (2e + f <= n - k, and the erasure guard)."""
    nk = fields.n - fields.k
    errors = max(0, (nk - erased) // 2)
    return max(0, min(errors, nk - 2 - erased)) if erased else errors


@dataclass
class PlannedWord:
    tag: int
    cw: int
    profile: int
    codeword: list
    message: list
    errors: int
    erased: list = field(default_factory=list)
    # within the hard decoder's reach: the sent message is the only right answer
    decodable: bool = True

    @property
    def key(self):
        return self.tag, self.profile, self.cw


@dataclass
class PlannedFrame:
    index: int
    fields: ProfileFields
    tag: int
    words: list
    beats: list


class MixedTraffic:
    """Frames of several profiles queued back to back, every one under its own tag.

    Each word carries 0 to t weak errors, or with the probability
    ``beyond_share`` t + 1 to 2t, past the hard path's reach. With ``erase`` a
    word of an ERASE_EN profile also gets 0 to ERASE_MAX + 1 flagged symbols
    of garbage, and its errors are drawn against the reach left beside them.
    Flagged beats on other profiles keep their LLRs, which the block must
    decode as received.
    """

    def __init__(self, bench, profiles, seed, erase=False, first_tag=0):
        self.bench = bench
        self.profiles = profiles
        self.rng = np.random.default_rng(seed)
        self.erase = erase
        self.tag = first_tag
        self.frames = []
        self.beyond = 0

    def word(self, fields, tag, cw, beyond_share):
        rng = self.rng
        n, k = fields.n, fields.k
        t = (n - k) // 2
        message = [int(v) for v in rng.integers(0, 256, k)]
        codeword = encode(fields, message)
        llrs = channel.clean_llrs(codeword, STRONG)
        erased = []
        if self.erase and fields.erase_en:
            erased = sorted(int(s) for s in rng.choice(n, int(rng.integers(0, fields.erase_max + 2)), replace=False))
            for symbol in erased:
                llrs[symbol] = rng.integers(-32, 32, 8)
        limit = reach(fields, len(erased))
        over = len(erased) > fields.erase_max if fields.erase_en else False
        if rng.random() < beyond_share:
            errors = int(rng.integers(limit + 1, min(n - len(erased), max(limit + 1, 2 * t)) + 1))
            self.beyond += 1
        else:
            errors = int(rng.integers(0, limit + 1))
        free = [s for s in range(n) if s not in erased]
        positions = rng.choice(free, min(errors, len(free)), replace=False) if errors else []
        llrs = channel.plant_errors(llrs, codeword, positions, rng, magnitude=WEAK)
        planned = PlannedWord(tag=tag, cw=cw, profile=0, codeword=codeword, message=message, errors=len(positions),
                              erased=erased, decodable=not over and len(positions) <= limit)
        return planned, llrs

    def frame(self, index, beyond_share):
        fields = self.profiles[index]
        tag = self.tag & 0xFFFF
        self.tag += 1
        words, llrs = [], []
        for cw in range(fields.depth):
            planned, values = self.word(fields, tag, cw, beyond_share)
            planned.profile = index
            words.append(planned)
            llrs.append(values)
        flagged = [beat_index(fields.depth, word.cw, symbol) for word in words for symbol in word.erased]
        if self.erase and not fields.erase_en and self.rng.random() < 0.5:
            # a lock loss on a profile without ERASE_EN, whose beats decode as sent
            start = int(self.rng.integers(0, fields.depth * fields.n))
            flagged = range(start, min(start + 2 * fields.depth, fields.depth * fields.n))
        beats = flag_beats(frame_beats(llrs, tag=tag, profile=index), flagged)
        planned = PlannedFrame(index=index, fields=fields, tag=tag, words=words, beats=beats)
        self.frames.append(planned)
        self.bench.note_sent(tag, [word.codeword for word in words])
        return planned

    def send(self, order, beyond_share):
        """Queue one frame of each profile index in ``order``; the source sends them without a gap."""
        sent = []
        for index in order:
            fields = self.profiles[index]
            share = beyond_share if fields.n <= 40 else beyond_share / 8
            planned = self.frame(index, share)
            self.bench.send_beats(planned.beats)
            sent.append(planned)
        return sent

    def planned(self):
        return {word.key: word for frame in self.frames for word in frame.words}


def mixed_order(rng, short_runs, run_length, longs=(0, 1, 2)):
    """Profile indices: runs of short frames with a long frame between runs, the long codes in turn."""
    shorts = sorted(SHORT)
    order = []
    for run in range(short_runs):
        order += [int(v) for v in rng.choice(shorts, run_length)]
        if run < short_runs - 1:
            order.append(longs[run % len(longs)])
    return order


class SofLog:
    """Tag and profile of every SOF beat the soft input took, in order."""

    def __init__(self, bench):
        self.bench = bench
        self.frames = []
        bench.monitor.on_soft_beat.append(self._beat)

    def _beat(self, beat, cycle):
        fields = tuser_fields(beat[1])
        if fields["sof"]:
            self.frames.append((fields["tag"], fields["profile"], cycle))

    def clear(self):
        self.frames = []

    def expected_words(self, profiles):
        """(tag, profile, codeword index) of every word, in the order the frames opened."""
        return [(tag, index, cw) for tag, index, _ in self.frames if index in profiles
                for cw in range(profiles[index].depth)]


def check_order(bench, sof_log, profiles):
    """One record per word, in sequence order, and the words in the order their frames were taken."""
    expected = sof_log.expected_words(profiles)
    seen = [(record.tag, record.profile, record.cw) for record in bench.records]
    bench.check([record.seq for record in bench.records] == list(range(len(bench.records))),
                "records are not in sequence order from 0")
    bench.check(len(seen) == len(expected), f"{len(seen)} records for {len(expected)} words of the frames taken")
    wrong = next((i for i, (a, b) in enumerate(zip(seen, expected)) if a != b), None)
    if wrong is not None:
        bench.check(False, f"record {wrong} is (tag, profile, cw) {seen[wrong]}, expected {expected[wrong]}")
    counts = {}
    for key in seen:
        counts[key] = counts.get(key, 0) + 1
    repeated = [key for key, count in counts.items() if count > 1]
    bench.check(not repeated, f"words with more than one record: {repeated[:8]}")
    return len(seen)


def check_sent_messages(bench, planned):
    """Words within the hard decoder's reach are OK and their slot holds the message sent.

    This compares the block with reedsolo's codewords directly, beside the
    model comparison of the bench. Returns the number of words checked.
    """
    checked = 0
    for record in bench.records:
        word = planned.get((record.tag, record.profile, record.cw))
        if word is None or not word.decodable or record.status == STATUS_ABORTED:
            continue
        model = bench.model.words[record.seq] if record.seq < len(bench.model.words) else None
        if model is not None and (model.incomplete or getattr(model, "flush", None) == ABORTED):
            continue
        message = word.message
        bench.check(record.status == STATUS_OK,
                    f"record {record.seq} (tag {record.tag}, cw {record.cw}, {word.errors} errors, "
                    f"{len(word.erased)} erased): status {record.status}, expected OK")
        bench.check(record.erased == len(word.erased),
                    f"record {record.seq}: ERASED {record.erased}, {len(word.erased)} symbols were flagged")
        writes = bench.writes.get(record.seq, [])
        if not writes:
            bench.check(False, f"record {record.seq}: no data write")
            continue
        slot = burst_message(writes[-1], record.k)
        bench.check(slot == message, f"record {record.seq} (tag {record.tag}, cw {record.cw}): slot "
                    f"{bytes(b or 0 for b in slot).hex()}, sent {bytes(message).hex()}")
        checked += 1
    return checked


def check_erase_limits(bench, planned):
    """ERASED and ERASE_LIMIT of every OK or FAILED record follow from the flags sent."""
    for record in bench.records:
        word = planned.get((record.tag, record.profile, record.cw))
        if word is None or record.status == STATUS_ABORTED:
            continue
        fields = bench.model.words[record.seq].profile.fields
        over = int(bool(fields.erase_en) and len(word.erased) > fields.erase_max)
        bench.check(record.erased == len(word.erased) and record.erase_limit == over,
                    f"record {record.seq}: ERASED {record.erased}, ERASE_LIMIT {record.erase_limit}, "
                    f"expected {len(word.erased)} and {over}")


def accept_figures(bench, frames, start_cycle):
    """Fraction of cycles that took a beat, over every frame, the long and the short frames, and each code.

    A frame's span runs from the cycle after the previous frame's last beat to
    its own last beat, so the wait at its SOF counts against it.
    """
    cycles = [cycle for cycle in bench.monitor.soft_cycles if cycle > start_cycle]
    spans = {}
    position = 0
    previous = cycles[0] - 1 if cycles else 0
    for frame in frames:
        beats = len(frame.beats)
        last = cycles[position + beats - 1]
        fields = frame.fields
        code = f"RS({fields.n},{fields.k}) depth {fields.depth}"
        for name in ("all", "short" if fields.n <= 8 else "long", code):
            total = spans.setdefault(name, [0, 0])
            total[0] += beats
            total[1] += last - previous
        previous = last
        position += beats
    return {name: (beats / span if span else 0.0, beats, span) for name, (beats, span) in spans.items()}


def longest_wait(bench, frames, start_cycle):
    """The frame whose SOF waited longest after the previous frame's last beat: (number, cycles)."""
    cycles = [cycle for cycle in bench.monitor.soft_cycles if cycle > start_cycle]
    worst = (0, 0)
    position = 0
    for number, frame in enumerate(frames):
        if number:
            worst = max(worst, (cycles[position] - cycles[position - 1] - 1, number), key=lambda item: item[0])
        position += len(frame.beats)
    return worst[1], worst[0]


async def wait_cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)
