"""Words for the soft-path tests: AWGN words, weak and reliable planted errors, planted miscorrections."""

import sys
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import numpy as np  # noqa: E402

from model import channel  # noqa: E402
from model.field import field  # noqa: E402
from model.profiles import CompiledProfile  # noqa: E402

from codes import encode  # noqa: E402

STRONG = 31
WEAK = 2


def message(rng, k):
    return [int(v) for v in rng.integers(0, 256, k)]


def planted(fields, rng, weak=0, reliable=0, strong=20, weak_magnitude=WEAK):
    """(codeword, LLRs) with ``weak`` low-magnitude and ``reliable`` full-magnitude symbol errors."""
    codeword = encode(fields, message(rng, fields.k))
    llrs = channel.clean_llrs(codeword, strong)
    positions = rng.choice(fields.n, weak + reliable, replace=False)
    llrs = channel.plant_errors(llrs, codeword, positions[:weak], rng, magnitude=weak_magnitude)
    llrs = channel.plant_errors(llrs, codeword, positions[weak:], rng, magnitude=STRONG)
    return codeword, llrs


def faded(fields, rng, errors, top=6):
    """A faded word: every LLR of magnitude 1 to ``top``, ``errors`` symbols wrong at magnitude 1 or 2."""
    codeword = encode(fields, message(rng, fields.k))
    bits = channel.symbol_bits(codeword)
    llrs = np.where(bits == 1, -1, 1) * rng.integers(1, top + 1, bits.shape)
    positions = rng.choice(fields.n, errors, replace=False)
    for position in positions:
        value = int(codeword[position]) ^ int(rng.integers(1, 256))
        flipped = channel.symbol_bits([value])[0]
        llrs[position] = np.where(flipped == 1, -1, 1) * rng.integers(1, 3, 8)
    return codeword, llrs.astype(np.int64)


def miscorrection(fields, rng, strong=STRONG, weak_magnitude=WEAK):
    """A planted miscorrection: sent c, hard decisions t from another codeword c' on reliable positions.

    c' = c + beta x^j g(x), a codeword at distance n - k + 1 = 2t + 1 from c. The
    hard word takes c' on t + 1 of those positions (weak LLRs) and keeps c on
    the other t (reliable LLRs), so the hard decoder corrects it to c' with t
    corrections on reliable positions, where the screen fires.
    Returns (c, c', LLRs).
    """
    profile = CompiledProfile(fields)
    gf = field(fields.poly)
    n, nk, t = fields.n, fields.n - fields.k, (fields.n - fields.k) // 2
    sent = encode(fields, message(rng, fields.k))
    j = int(rng.integers(0, fields.k))
    beta = int(rng.integers(1, 256))
    other = list(sent)
    support = []
    for i, coefficient in enumerate(profile.generator):       # highest degree first
        degree = j + nk - i
        stream = n - 1 - degree
        other[stream] ^= int(gf.mul_table[beta, coefficient])
        support.append(stream)
    order = rng.permutation(support)
    wrong, kept = [int(s) for s in order[:t + 1]], [int(s) for s in order[t + 1:]]
    llrs = channel.clean_llrs(sent, strong)
    for s in wrong:
        bits = channel.symbol_bits([other[s]])[0]
        llrs[s] = np.where(bits == 1, -weak_magnitude, weak_magnitude)
    assert len(kept) == t
    return sent, other, llrs


def reliability_metric(llrs, word):
    """M of soft_pass.rst (Selection): |LLR| summed over the bits where the word leaves the hard decisions."""
    llrs = np.asarray(llrs)
    hard_bits = (llrs < 0).astype(np.int64)
    bits = channel.symbol_bits(word)
    return int((np.abs(llrs) * (bits != hard_bits)).sum())
