"""Words for the extrinsic tests, chosen by running the model on candidates drawn from a fixed seed."""

import sys
from dataclasses import dataclass
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import numpy as np  # noqa: E402

from model import channel, extrinsic  # noqa: E402
from model import hard as hard_decoder  # noqa: E402
from model.field import field  # noqa: E402
from model.profiles import CompiledProfile  # noqa: E402
from model.soft_pass import soft_decode_memo  # noqa: E402
from model.top_model import frame_beats  # noqa: E402

from codes import encode  # noqa: E402

SCREEN = 0x18
COPY_MIN = -32
COPY_MAX = 31


def soft_profile(fields):
    return {"poly": fields.poly, "fcr": fields.fcr, "n": fields.n, "k": fields.k, "budget": fields.budget,
            "max_list": fields.max_list, "stop_rule": "B" if fields.stop_rule else "A"}


def message(rng, k):
    return [int(v) for v in rng.integers(0, 256, k)]


def codeword(fields, rng):
    return np.asarray(encode(fields, message(rng, fields.k)), dtype=np.int64)


def signed(symbols, magnitudes):
    """LLRs of the given symbols with per-bit magnitudes, clipped to the 6-bit port range."""
    bits = channel.symbol_bits(symbols)
    return np.clip(np.where(bits == 1, -magnitudes, magnitudes), COPY_MIN, COPY_MAX).astype(np.int64)


def codeword_pair(fields, rng):
    """c and c' = c + a x^j g(x), which differ in exactly n - k + 1 positions (returned in order)."""
    profile = CompiledProfile(fields)
    gf = field(fields.poly)
    n, nk = fields.n, fields.n - fields.k
    first = codeword(fields, rng)
    second = first.copy()
    j = int(rng.integers(0, fields.k))
    scale = int(rng.integers(1, 256))
    for i, coefficient in enumerate(profile.generator):
        second[n - 1 - (j + nk - i)] ^= int(gf.mul_table[scale, coefficient])
    support = [int(s) for s in np.flatnonzero(first != second)]
    return first, second, support


def between(fields, rng, kept=(1, 32), moved=(1, 31)):
    """A word between two codewords: the hard decisions take c' on t + 1 positions of their
    difference at ``moved`` magnitudes and keep c on the others at ``kept`` magnitudes, so the hard
    decoder goes to c' and the screen or a soft pass decides."""
    first, second, support = codeword_pair(fields, rng)
    t = (fields.n - fields.k) // 2
    llrs = signed(first, np.full((fields.n, 8), 31))
    order = [int(s) for s in rng.permutation(support)]
    lo, hi = int(rng.integers(kept[0], kept[1] + 1)), kept[1]
    for s in order[:t + 1]:
        llrs[s] = signed([second[s]], rng.integers(moved[0], moved[1] + 1, (1, 8)))[0]
    for s in order[t + 1:]:
        llrs[s] = signed([first[s]], rng.integers(lo, hi + 1, (1, 8)))[0]
    return llrs


def faded(fields, rng, errors, top=6):
    """Every LLR of magnitude 1 to ``top``, ``errors`` symbols wrong at magnitude 1 or 2."""
    sent = codeword(fields, rng)
    llrs = signed(sent, rng.integers(1, top + 1, (fields.n, 8)))
    for position in rng.choice(fields.n, errors, replace=False):
        value = int(sent[position]) ^ int(rng.integers(1, 256))
        llrs[position] = signed([value], rng.integers(1, 3, (1, 8)))[0]
    return llrs


def mixed(fields, rng, words=5, top=3):
    """Hard decisions taken position by position from ``words`` random codewords, every LLR of
    magnitude 1 to ``top``. At a small k the soft pass then often keeps several of them."""
    sources = [codeword(fields, rng) for _ in range(words)]
    pick = rng.integers(0, words, fields.n)
    hard = np.array([sources[pick[j]][j] for j in range(fields.n)])
    return signed(hard, rng.integers(1, top + 1, (fields.n, 8)))


def planted(fields, rng, errors, strong=20, magnitude=2):
    sent = codeword(fields, rng)
    llrs = channel.clean_llrs(sent, strong)
    positions = rng.choice(fields.n, errors, replace=False) if errors else []
    return channel.plant_errors(llrs, sent, positions, rng, magnitude=magnitude)


@dataclass
class Outcome:
    """What the model does with one word (lambda as decoded, so copies already summed)."""
    hard_status: int
    screened: bool
    escalates: bool
    status: str
    list_size: int
    reused: bool
    early: bool
    candidates: int
    gap: int
    extreme: bool
    values: np.ndarray
    word: np.ndarray = None
    others: list = None

    @property
    def tie(self):
        return self.gap == 0

    @property
    def far(self):
        return self.gap is not None and self.gap > 127


def classify(fields, llrs, screen=SCREEN):
    llrs = np.asarray(llrs, dtype=np.int64)
    profile = CompiledProfile(fields)
    hard = [int(v) for v in hard_decoder.hard_decisions(llrs)]
    reliability = [int(v) for v in hard_decoder.reliabilities(llrs)]
    result = hard_decoder.decode(profile, hard, reliability, screen)
    escalates = result.status != hard_decoder.STATUS_OK and fields.max_list >= 1
    outcome = Outcome(result.status, result.screened, escalates, "", 0, False, False, 0, None, False, None)
    if not escalates:
        outcome.status = "OK" if result.status == hard_decoder.STATUS_OK else "FAILED"
        if outcome.status == "OK":
            outcome.values = extrinsic.hard_extrinsic(llrs, result.word, fields.beta)
        return outcome
    soft = soft_decode_memo(llrs, soft_profile(fields), result.syndromes)
    outcome.status = soft.status
    outcome.list_size = soft.list_size
    outcome.reused = any(entry.reused for entry in soft.trace)
    if soft.status != "OK":
        return outcome
    word = np.asarray(soft.word)
    outcome.word = word
    last = soft.trace[-1].candidates
    outcome.early = not any(np.array_equal(word, c) for c in last)
    others = [c for c in last if not np.array_equal(word, c)]
    outcome.others = others
    outcome.candidates = 1 + len(others)
    if others:
        outcome.gap = min(extrinsic.metric(llrs, c) for c in others) - extrinsic.metric(llrs, word)
        differs = np.zeros((fields.n, 8), dtype=bool)
        bits = channel.symbol_bits(word)
        for other in others:
            differs |= channel.symbol_bits(other) != bits
        outcome.extreme = bool(((llrs == -128) & differs).any() or ((llrs >= 124) & differs).any())
    outcome.values = extrinsic.soft_extrinsic(llrs, soft, fields.beta)
    return outcome


def toward_tie(llrs, outcome):
    """The LLRs moved so that the nearest competitor's metric equals the released word's (one copy).

    Magnitudes rise where only d leaves the hard decisions and fall where only the competitor does,
    so the two metrics meet. The soft pass must be run again on the result, since the reliabilities
    changed."""
    llrs = np.array(llrs, dtype=np.int64)
    metrics = [extrinsic.metric(llrs, other) for other in outcome.others]
    other = outcome.others[int(np.argmin(metrics))]
    gap = min(metrics) - extrinsic.metric(llrs, outcome.word)
    hard_bits = (llrs < 0).astype(np.int64)
    word_bits = channel.symbol_bits(outcome.word)
    other_bits = channel.symbol_bits(other)
    raise_mask = (word_bits != hard_bits) & (other_bits == hard_bits)
    lower_mask = (other_bits != hard_bits) & (word_bits == hard_bits)
    for j, b in zip(*np.nonzero(lower_mask)):
        if gap <= 0:
            break
        step = max(0, min(gap, abs(int(llrs[j, b])) - 1))
        llrs[j, b] -= step * int(np.sign(llrs[j, b]))
        gap -= step
    for j, b in zip(*np.nonzero(raise_mask)):
        if gap <= 0:
            break
        step = max(0, min(gap, 31 - abs(int(llrs[j, b]))))
        llrs[j, b] += step * int(np.sign(llrs[j, b]) or 1)
        gap -= step
    return llrs


def search(fields, rng, make, wanted, count, tries, copies=1):
    """Up to ``count`` words from make(rng) whose outcome satisfies wanted(outcome).

    With ``copies`` > 1 every word is sent that many times, so it is judged on its summed LLRs.
    Returns (list of per-copy LLRs, outcomes).
    """
    found, outcomes = [], []
    for _ in range(tries):
        llrs = make(rng)
        summed = np.clip(llrs * copies, -128, 127)
        outcome = classify(fields, summed)
        if wanted(outcome):
            found.append(llrs)
            outcomes.append(outcome)
            if len(found) == count:
                break
    return found, outcomes


def send_words(bench, index, fields, llrs, tag, copies=1):
    """Words in frames of DEPTH codewords (the last frame padded with clean codewords), each frame
    sent as ``copies`` copies. Returns the next free tag."""
    depth = fields.depth
    rng = np.random.default_rng(tag)
    words = list(llrs)
    while len(words) % depth:
        words.append(channel.clean_llrs(codeword(fields, rng), 20))
    for start in range(0, len(words), depth):
        group = words[start:start + depth]
        for copy in range(copies):
            bench.send_beats(frame_beats(group, tag=tag & 0xFFFF, profile=index, copy=copy,
                                         last_copy=int(copy == copies - 1)))
        tag += 1
    return tag
