"""Frames with lock-loss bursts and planted errors for the erasure tests."""

import sys
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import numpy as np  # noqa: E402

from model import channel  # noqa: E402
from model.field import field  # noqa: E402
from model.hard import STATUS_OK  # noqa: E402
from model.profiles import CompiledProfile  # noqa: E402
from model.top_model import beat_index, flag_beats, frame_beats  # noqa: E402

from codes import encode  # noqa: E402

STRONG = 31
WEAK = 2


def message(rng, k):
    return [int(v) for v in rng.integers(0, 256, k)]


def codeword(fields, rng):
    return encode(fields, message(rng, fields.k))


def reach(fields, f):
    """Most errors the hard decoder corrects beside f erasures (2e + f <= n - k)."""
    return max(0, (fields.n - fields.k - f) // 2)


class FramePlan:
    """One frame: codewords, their LLRs as sent, and the beats that carry ERASE.

    The LLRs of a flagged beat go out as they are (the block zeroes them), so a
    profile without ERASE_EN decodes them as received.
    """

    def __init__(self, fields, rng):
        self.fields = fields
        self.rng = rng
        self.codewords = [codeword(fields, rng) for _ in range(fields.depth)]
        self.llrs = [channel.clean_llrs(c, int(rng.integers(12, 32))) for c in self.codewords]
        self.flagged = set()
        self.errors = [[] for _ in range(fields.depth)]

    def erase_symbols(self, cw, symbols, noise=True):
        """Flag the beats of these symbols of codeword ``cw``; with ``noise`` their LLRs are random garbage."""
        for symbol in symbols:
            self.flagged.add(beat_index(self.fields.depth, cw, symbol))
            if noise:
                self.llrs[cw][symbol] = self.rng.integers(-32, 32, 8)

    def erase_burst(self, start, length, noise=True):
        """A lock loss over beats start to start + length - 1 of the frame."""
        depth = self.fields.depth
        for beat in range(start, min(start + length, depth * self.fields.n)):
            self.erase_symbols(beat % depth, [beat // depth], noise)

    def erased_symbols(self, cw):
        depth = self.fields.depth
        return sorted(beat // depth for beat in self.flagged if beat % depth == cw)

    def plant(self, cw, count, magnitude=WEAK, avoid=()):
        """``count`` wrong symbols on positions of codeword ``cw`` that are neither flagged nor in ``avoid``."""
        taken = set(self.erased_symbols(cw)) | set(self.errors[cw]) | set(avoid)
        free = [s for s in range(self.fields.n) if s not in taken]
        positions = [int(s) for s in self.rng.choice(free, count, replace=False)] if count else []
        self.llrs[cw] = channel.plant_errors(self.llrs[cw], self.codewords[cw], positions, self.rng,
                                             magnitude=magnitude)
        self.errors[cw] += positions
        return positions

    def beats(self, tag=0, index=0, copy=0, last_copy=1):
        beats = frame_beats(self.llrs, tag=tag, profile=index, copy=copy, last_copy=last_copy)
        return flag_beats(beats, self.flagged)

    def send(self, bench, tag=0, index=0):
        bench.note_sent(tag, self.codewords)
        bench.send_beats(self.beats(tag=tag, index=index))


def late_lock_frame(fields, rng, f, wrong, magnitude):
    """A lock loss that erases f symbols of every word, and a lock detector ``wrong`` symbols late: the next
    ``wrong`` symbols of each word carry garbage LLRs without the flag. Returns the plan and the garbage
    positions of each word."""
    plan = FramePlan(fields, rng)
    depth = fields.depth
    plan.llrs = [channel.clean_llrs(c, magnitude) for c in plan.codewords]
    start = int(rng.integers(0, depth * (fields.n - f - wrong) + 1))
    start -= start % depth
    plan.erase_burst(start, depth * f)
    garbage = [[] for _ in range(depth)]
    for beat in range(start + depth * f, start + depth * (f + wrong)):
        plan.llrs[beat % depth][beat // depth] = rng.integers(-32, 32, 8)
        garbage[beat % depth].append(beat // depth)
    return plan, garbage


def counts_by_symbols(plan, counts, start=None):
    """Each codeword cw gets counts[cw] erasures on consecutive symbols from one start symbol, which is
    one lock loss whose edges fall at different codewords of the interleave."""
    fields = plan.fields
    top = max(counts)
    if start is None:
        start = int(plan.rng.integers(0, fields.n - top + 1))
    for cw, count in enumerate(counts):
        plan.erase_symbols(cw, range(start, start + count))
    return start


def miscorrection_with_erasures(fields, rng, f, screen_weak=False):
    """A codeword c and LLRs whose hard decoding with f erasures gives another codeword c'.

    c' = c + beta x^j g(x) differs from c in exactly n - k + 1 positions. f of
    them are flagged, b = (n - k - f) // 2 keep c on reliable LLRs, and the
    rest take c' on weak LLRs. The decoder then corrects b reliable positions
    and the erasures to c', and the screen fires. With ``screen_weak`` the b
    positions get reliability 0 (one LLR bit of 0), and it stays quiet.
    Returns (c, c', llrs, flagged symbols).
    """
    profile = CompiledProfile(fields)
    gf = field(fields.poly)
    n, nk = fields.n, fields.n - fields.k
    while True:
        c = np.asarray(codeword(fields, rng), dtype=np.int64)
        shift = int(rng.integers(0, n - nk))
        beta = int(rng.integers(1, 256))
        generator = np.zeros(n, dtype=np.int64)
        # generator highest degree first; x^shift g(x) in stream order
        g = [int(gf.mul(beta, v)) for v in profile.generator]
        start = n - 1 - shift - nk
        generator[start:start + nk + 1] = g
        other = c ^ generator
        differ = [int(s) for s in np.flatnonzero(other != c)]
        if len(differ) == nk + 1:
            break
    differ = [differ[i] for i in rng.permutation(len(differ))]
    erased = sorted(differ[:f])
    kept = differ[f:f + (nk - f) // 2]
    moved = differ[f + (nk - f) // 2:]
    llrs = channel.clean_llrs(c, 20)
    for s in kept:
        llrs[s] = channel.clean_llrs([int(c[s])], STRONG)[0]
        if screen_weak:
            llrs[s][0] = 0
    for s in moved:
        llrs[s] = channel.clean_llrs([int(other[s])], WEAK)[0]
    for s in erased:
        llrs[s] = rng.integers(-32, 32, 8)
    return [int(v) for v in c], [int(v) for v in other], llrs, erased


def model_ok(word):
    return word.record.status == STATUS_OK


def released(word):
    if word.outcome == "soft" and word.soft is not None:
        return list(word.soft.word)
    if word.result is not None:
        return list(word.result.word)
    return list(word.hard)
