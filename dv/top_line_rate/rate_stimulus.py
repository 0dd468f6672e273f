"""Copies and back-to-back frames for the top-level line-rate tests, and their input and latency figures."""

import sys
from pathlib import Path

DV_DIR = Path(__file__).resolve().parents[1]
for _folder in (DV_DIR / "top", DV_DIR / "top_tp", DV_DIR / "top_tp_targets"):
    if str(_folder) not in sys.path:
        sys.path.insert(0, str(_folder))

import numpy as np  # noqa: E402

import targets_stimulus as stim  # noqa: E402
from model import channel  # noqa: E402
from model.combining import saturating_add  # noqa: E402
from model.hard import STATUS_OK  # noqa: E402

from codes import encode  # noqa: E402
from combine_bench import copy_beats  # noqa: E402
from tb import random_message  # noqa: E402

ACCEPT_TARGET = 0.98
LATENCY_TARGET = 600
ESCALATE_EVERY = 16
WEAK = 2
STRONG = 20
DRAWS = 40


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
