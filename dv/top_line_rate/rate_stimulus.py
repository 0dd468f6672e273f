"""Copies and back-to-back frames for the top-level line-rate tests, and their input and latency figures."""

import sys
from dataclasses import dataclass
from pathlib import Path

DV_DIR = Path(__file__).resolve().parents[1]
for _folder in (DV_DIR / "top", DV_DIR / "top_tp", DV_DIR / "top_tp_targets"):
    if str(_folder) not in sys.path:
        sys.path.insert(0, str(_folder))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import targets_stimulus as stim  # noqa: E402
from model import channel  # noqa: E402
from model.combining import saturating_add  # noqa: E402
from model.hard import STATUS_OK  # noqa: E402

from codes import encode  # noqa: E402
from combine_bench import copy_beats  # noqa: E402
from tb import random_message, standard_setup, start_bench  # noqa: E402
from traffic import random_frame  # noqa: E402

ACCEPT_TARGET = 0.98
LATENCY_TARGET = 600
ESCALATE_EVERY = 16
WEAK = 2
STRONG = 20
DRAWS = 40

# With b_latency 0 the subordinate raises bvalid in the cycle that follows the rising edge taking a burst's
# last W beat, and the next edge takes the response. Every step of b_latency raises it one cycle later.
# test_response_timing_* check this on the pins.
IMMEDIATE_RESPONSE = 0
# the two frame buffer banks take the first two frames without a stall
WARMUP_FRAMES = 2
CONSUMER_PERIOD = 4


def split(llrs, copies):
    """LLRs of ``copies`` copies whose sums are exactly ``llrs``: each value shared out as evenly as integers go."""
    llrs = np.asarray(llrs, dtype=np.int64)
    base = np.floor_divide(llrs, copies)
    remainder = llrs - base * copies
    return [base + (remainder > copy) for copy in range(copies)]


def escalating_copies(fields, rng, copies):
    """Copies of one word whose sums escalate and are rescued.

    With MAX_LIST 1 the engine rescues the sums. With MAX_LIST 0 the
    fallback's first test position repairs them. Equal copies would not do,
    because the engine does not rescue the same errors at twice their
    weight, so the copies share out the LLRs of a word of the planned kind.
    """
    if fields.max_list:
        kind, judged = stim.ENGINE_OK, fields
    else:
        kind, judged = stim.HANDOVER_OK, fields.with_(max_list=1, tp_eta=max(1, fields.tp_eta))
    for _ in range(DRAWS):
        llrs = stim.escalating_word(judged, rng, kind)
        parts = split(llrs, copies)
        sums = parts[0]
        for part in parts[1:]:
            sums = saturating_add(sums, part)
        if np.array_equal(sums, llrs) and stim.kind_of(judged, sums) == kind:
            return parts
    raise RuntimeError(f"no {kind} word over {copies} copies in {DRAWS} draws")


def weak_errors(fields, rng, codeword, errors):
    positions = rng.choice(fields.n, errors, replace=False) if errors else []
    return channel.plant_errors(channel.clean_llrs(codeword, STRONG), codeword, positions, rng, magnitude=WEAK)


class CopyPlan:
    """Tags of ``copies`` copies each, sent back to back, with one released word in 16 escalating.

    Every copy of a word that stays on the hard path carries its own 0 to t
    weak errors.
    """

    def __init__(self, bench, fields, copies, tags, seed):
        self.bench = bench
        self.fields = fields
        self.copies = copies
        self.tags = tags
        self.rng = np.random.default_rng(seed)
        self.escalating = [i % ESCALATE_EVERY == ESCALATE_EVERY - 1 for i in range(tags * fields.depth)]

    def send(self):
        fields, rng = self.fields, self.rng
        t = (fields.n - fields.k) // 2
        for tag in range(self.tags):
            codewords = [encode(fields, random_message(self.bench.rng, fields.k)) for _ in range(fields.depth)]
            shared = {}
            for cw in range(fields.depth):
                if self.escalating[tag * fields.depth + cw]:
                    shared[cw] = escalating_copies(fields, rng, self.copies)
            for copy in range(self.copies):
                llrs = [shared[cw][copy] if cw in shared else weak_errors(fields, rng, codewords[cw],
                                                                     int(rng.integers(0, t + 1)))
                        for cw in range(fields.depth)]
                self.bench.send_beats(copy_beats(llrs, tag, copy, int(copy == self.copies - 1), 0))

    def check_outcomes(self):
        """Each planned escalation escalated and completed OK, and no other word escalated."""
        bench = self.bench
        words = bench.model.words
        bench.check(len(words) == len(self.escalating), f"{len(words)} words for {len(self.escalating)} planned")
        for word, escalating in zip(words, self.escalating):
            bench.check(word.escalated == escalating,
                        f"stimulus: word {word.seq} escalated {word.escalated}, planned {escalating}")
            record = bench.records[word.seq] if word.seq < len(bench.records) else None
            bench.check(record is not None and record.status == STATUS_OK, f"word {word.seq}: record {record}")
        return sum(self.escalating)


def input_figures(bench, skip_beats, start_beat=0):
    """Accept fraction from beat ``start_beat`` on, and cycles without a beat after the first ``skip_beats``."""
    cycles = bench.monitor.soft_cycles[start_beat:]
    span = cycles[-1] - cycles[0] + 1
    after = cycles[skip_beats:]
    stalled = (after[-1] - after[0] + 1) - len(after) if after else 0
    return len(cycles) / span, len(cycles), span, stalled


def ring_use(bench):
    """Most ring entries in use when a record was issued, from the CONS_IDX the record saw."""
    return max(((seq - burst.cons_at_issue) & 0xFFFFFFFF for seq, burst in enumerate(bench.record_bursts)),
               default=0)


def tag_latency(bench, fields, copies, tags):
    """Cycles from the last beat of each tag's last copy to the first W beat of its codeword 0."""
    beats = fields.n * fields.depth
    cycles = bench.monitor.soft_cycles
    latency = []
    for tag in range(tags):
        seq = tag * fields.depth
        writes = bench.writes.get(seq, [])
        last = (tag + 1) * copies * beats - 1
        if not writes or last >= len(cycles):
            bench.check(False, f"tag {tag}: codeword 0 has no data write")
            continue
        bench.check(bench.model.words[seq].tag == tag and bench.model.words[seq].cw == 0,
                    f"word {seq} is not codeword 0 of tag {tag}")
        latency.append(writes[0].w_cycles[0] - cycles[last])
    return latency


# Single copies of a short code

@dataclass
class RateFigures:
    label: str
    steady: float
    overall: float
    last_quarter: float

    @property
    def worst(self):
        return min(self.steady, self.overall, self.last_quarter)

    def __str__(self):
        return (f"{self.label}: {self.steady:.4f} after the first {WARMUP_FRAMES} frames, {self.overall:.4f} over "
                f"all, {self.last_quarter:.4f} in the last quarter")


def quarters(bench, start_beat):
    """Accept fraction over each quarter of the beats from ``start_beat``, to show whether the rate drifts."""
    cycles = bench.monitor.soft_cycles[start_beat:]
    size = len(cycles) // 4
    if size < 2:
        return []
    parts = [cycles[index * size:(index + 1) * size] for index in range(4)]
    return [len(part) / (part[-1] - part[0] + 1) for part in parts]


def check_responses(bench, delay, label):
    """Every response raised ``delay`` cycles after the immediate one, or as soon as the one before it was taken.

    Logs how many responses came later than planned, from an AW after the last W beat or a response held by
    bready low, and the cycles bready held raised responses.
    """
    bursts = [burst for burst in bench.monitor.bursts if burst.b_cycle >= 0]
    previous = -1
    after_aw = behind = held = 0
    for burst in bursts:
        done = max(burst.aw_cycle, burst.w_cycles[-1])
        planned = done + delay
        expected = max(planned, previous)
        bench.check(burst.b_raised == expected, f"bench: response at {burst.address:#x} raised after cycle "
                    f"{burst.b_raised}, expected {expected} (last W beat {burst.w_cycles[-1]}, delay {delay})")
        after_aw += burst.aw_cycle > burst.w_cycles[-1]
        behind += previous > planned
        held += burst.b_cycle - burst.b_raised - 1
        previous = burst.b_cycle
    late = [burst.b_cycle - burst.w_cycles[-1] - 1 for burst in bursts]
    bench.dut._log.info("%s %d responses taken %d to %d cycles after the immediate one (planned %d), %d with AW "
                        "after the last W beat, %d behind a held response, bready low for %d cycles under bvalid",
                        label, len(bursts), min(late, default=-1), max(late, default=-1), delay, after_aw, behind,
                        held)


async def run_short_code(dut, fields, frames, delay, label, history=None):
    """``frames`` single-copy frames of ``fields`` back to back, each response ``delay`` cycles later than the
    immediate one, with the input rate checked against the target.

    The figures go into ``history`` before the checks, and the worst run in it is logged.
    """
    bench = await start_bench(dut, b_latency=IMMEDIATE_RESPONSE + delay)
    # records come as often as every third cycle, so CONS_IDX follows closely
    await standard_setup(bench, {0: fields}, consumer=False)
    bench.consumer = cocotb.start_soon(bench.run_consumer(period=CONSUMER_PERIOD))
    frame = fields.n * fields.depth
    for number in range(frames):
        bench.send_beats(random_frame(bench, 0, fields, tag=number & 0xFFFF))
    await bench.drain(bound=5000)

    fraction, beats, span, stalled = input_figures(bench, 0)
    steady, steady_beats, steady_span, _ = input_figures(bench, 0, WARMUP_FRAMES * frame)
    by_quarter = quarters(bench, WARMUP_FRAMES * frame)
    figures = RateFigures(label, steady, fraction, by_quarter[-1] if by_quarter else steady)
    words = bench.model.words
    failed = [word.seq for word in words
              if word.seq >= len(bench.records) or bench.records[word.seq].status != STATUS_OK]
    dut._log.info("%s accept fraction %.4f after the first %d frames (%d beats in %d cycles, target >= %.2f)",
                  label, steady, WARMUP_FRAMES, steady_beats, steady_span, ACCEPT_TARGET)
    dut._log.info("%s accept fraction %.4f over all %d frames (%d beats in %d cycles, target >= %.2f)", label,
                  fraction, frames, beats, span, ACCEPT_TARGET)
    dut._log.info("%s cycles without a beat: %d, ring entries in use at most %d of %d (reported only)", label,
                  stalled, ring_use(bench), 1 << bench.ring_log2)
    dut._log.info("%s accept fraction by quarter of the frames after the first %d: %s", label, WARMUP_FRAMES,
                  " ".join(f"{value:.4f}" for value in by_quarter))
    check_responses(bench, delay, label)
    if history is not None:
        history.append(figures)
        dut._log.info("worst of the %d runs so far: %s", len(history), min(history, key=lambda run: run.worst))
    bench.check(len(words) == frames * fields.depth, f"{len(words)} words for {frames} frames")
    bench.check(not any(word.escalated for word in words), "stimulus: a word escalates")
    # a ring near full would hold the output back for the bench's sake, not the block's
    bench.check(ring_use(bench) <= (1 << bench.ring_log2) // 2, f"stimulus: ring {ring_use(bench)} entries in use")
    bench.check(not failed, f"stimulus: words {failed[:8]} not completed OK")
    # the last quarter too, because a rate that falls as the run goes on still averages above the target
    bench.check(figures.worst >= ACCEPT_TARGET, f"accept fraction {steady:.4f} after the first {WARMUP_FRAMES} "
                f"frames, {fraction:.4f} over all and {figures.last_quarter:.4f} in the last quarter, target "
                f"{ACCEPT_TARGET}")
    await bench.finish()
