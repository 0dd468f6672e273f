"""Frames with lock-loss bursts and planted errors for the erasure tests."""

import sys
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import numpy as np  # noqa: E402
import reedsolo  # noqa: E402

from model import channel  # noqa: E402
from model.field import field  # noqa: E402
from model.hard import STATUS_OK  # noqa: E402
from model.profiles import CompiledProfile  # noqa: E402
from model.top_model import beat_index, flag_beats, frame_beats  # noqa: E402

import codes  # noqa: E402
from codes import encode  # noqa: E402

STRONG = 31
WEAK = 2


def message(rng, k):
    return [int(v) for v in rng.integers(0, 256, k)]


def codeword(fields, rng):
    return encode(fields, message(rng, fields.k))


def reach(fields, f):
    """Most errors the hard decoder corrects beside f erasures: 2e + f <= n - k, and with f >= 1 at most
    n - k - 2 - f by the erasure guard, which leaves none at f = n - k - 2."""
    nk = fields.n - fields.k
    errors = max(0, (nk - f) // 2)
    return min(errors, max(0, nk - 2 - f)) if f >= 1 else errors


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


# Words at the erasure guard

def errata_decode(fields, word, erased):
    """reedsolo's errors-and-erasures decoding of the n symbols, or None when it gives up."""
    try:
        _, full, _ = codes.codec(fields.n, fields.k, fields.poly, fields.fcr).decode(
            bytearray(int(v) for v in word), erase_pos=list(erased) or None)
    except reedsolo.ReedSolomonError:
        return None
    return [int(v) for v in full]


def informative_distance(word, other, erased):
    erased = set(erased)
    return sum(1 for j, (a, b) in enumerate(zip(word, other)) if j not in erased and int(a) != int(b))


def sign_llrs(symbols, magnitudes):
    """LLRs that decide ``symbols``, bit by bit with the given magnitudes."""
    bits = channel.symbol_bits(symbols)
    return np.where(bits == 1, -magnitudes, magnitudes).astype(np.int64)


def guard_limit_word(fields, rng):
    """A word at f = n - k - 2 one weak informative symbol from a codeword that was not sent.

    E holds n - k - 2 positions and p0, p1, p2 three more. x is the codeword
    that is 0 outside E and p0, p1, p2 and nonzero at p0, from decoding the
    word that is 0 except at p0 with E, p1 and p2 erased, and c2 = c1 + x.
    The word carries c2's symbols at p0 and p1 and c1's everywhere else,
    every bit with an LLR magnitude of 20 to 31, except p2 with 1 to 3.
    Returns c1, c2, the LLRs as sent (E keeps c1's LLRs, which the flag
    zeroes) and E.
    """
    n, nk = fields.n, fields.n - fields.k
    while True:
        positions = [int(j) for j in rng.permutation(n)[:nk + 1]]
        erased, (p0, p1, p2) = sorted(positions[:nk - 2]), positions[nk - 2:]
        single = [0] * n
        single[p0] = int(rng.integers(1, 256))
        x = errata_decode(fields, single, erased + [p1, p2])
        if x is not None and sum(1 for v in x if v) == nk + 1:
            break
    c1 = codeword(fields, rng)
    c2 = [a ^ b for a, b in zip(c1, x)]
    symbols = [c2[j] if j in (p0, p1) else c1[j] for j in range(n)]
    magnitudes = rng.integers(20, 32, (n, 8))
    magnitudes[p2] = rng.integers(1, 4, 8)
    return c1, c2, sign_llrs(symbols, magnitudes), erased


def beyond_guard_engine_word(fields, rng, f, tries=200):
    """A word with f erasures whose sent codeword lies g + 1 informative symbols from the hard decisions,
    g = n - k - 2 - f, that the hard path fails and an engine without the guard releases.

    The g + 1 wrong symbols differ in one bit of magnitude 1. Returns the
    codeword, the LLRs as sent and the erased positions.
    """
    from model import hard as hard_decoder
    from model import soft_pass

    profile = CompiledProfile(fields)
    soft = {"poly": fields.poly, "fcr": fields.fcr, "n": fields.n, "k": fields.k, "budget": fields.budget,
            "max_list": fields.max_list, "stop_rule": "AB"[fields.stop_rule], "erase_en": True}
    errors = fields.n - fields.k - 1 - f
    for _ in range(tries):
        sent = codeword(fields, rng)
        order = [int(j) for j in rng.permutation(fields.n)]
        erased, wrong = sorted(order[:f]), order[f:f + errors]
        llrs = channel.clean_llrs(sent, int(rng.integers(20, 32)))
        for j in wrong:
            bit = int(rng.integers(0, 8))
            llrs[j, bit] = -1 if llrs[j, bit] > 0 else 1
        stored = np.array(llrs)
        stored[erased] = 0
        hard = hard_decoder.hard_decisions(stored)
        if hard_decoder.decode(profile, hard, hard_decoder.reliabilities(stored), 0x18, erased,
                               fields.erase_max).status == STATUS_OK:
            continue
        unguarded = soft_pass.soft_decode(stored, dict(soft, erasure_guard=False))
        if unguarded.status == "OK" and informative_distance(unguarded.word, hard, erased) > errors - 1:
            return sent, llrs, erased
    raise RuntimeError(f"no word beyond the guard at f = {f} in {tries} tries")


def beyond_guard_fallback_word(fields, rng, f):
    """A word with f erasures that the fallback, without the guard, decodes to the sent codeword
    g + 1 informative symbols from the hard decisions, by the pattern that flips its weak bits.

    (n - k - f) // 2 strong wrong symbols stay in that pattern, the limit of
    its reach, and the rest of the g + 1 are single bits of magnitude 1 at
    the least reliable positions. Returns the codeword, the LLRs as sent and
    the erased positions.
    """
    nk = fields.n - fields.k
    reach = (nk - f) // 2
    weak_bits = nk - 1 - f - reach
    if not 1 <= weak_bits <= fields.tp_eta:
        raise ValueError(f"f = {f} needs {weak_bits} test positions, TP_ETA is {fields.tp_eta}")
    sent = codeword(fields, rng)
    order = [int(j) for j in rng.permutation(fields.n)]
    erased = sorted(order[:f])
    wrong = order[f:f + reach]
    flipped = order[f + reach:f + reach + weak_bits]
    llrs = channel.plant_errors(channel.clean_llrs(sent, 30), sent, wrong, rng, magnitude=30)
    for j in flipped:
        bit = int(rng.integers(0, 8))
        llrs[j, bit] = -1 if llrs[j, bit] > 0 else 1
    return sent, llrs, erased
