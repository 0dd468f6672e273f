"""Words for the fallback tests, checked against the model before they are sent."""

import sys
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import numpy as np  # noqa: E402

from model import channel  # noqa: E402
from model import hard as hard_decoder  # noqa: E402
from model.profiles import CompiledProfile  # noqa: E402
from model.test_pattern import OUTCOME_NO_PATTERN, OUTCOME_OK, tp_decode  # noqa: E402
from model.top_model import frame_beats  # noqa: E402

from codes import encode  # noqa: E402

SCREEN = 0x18
STRONG = 20
WEAK = 3
COPY_MIN = -32
COPY_MAX = 31

# Word kinds
CLEAN = "clean"
RESCUED = "rescued"
HOPELESS = "hopeless"


def message(rng, k):
    return [int(v) for v in rng.integers(0, 256, k)]


def codeword(fields, rng):
    return np.asarray(encode(fields, message(rng, fields.k)), dtype=np.int64)


def hard_outcome(fields, llrs, screen=SCREEN):
    profile = CompiledProfile(fields)
    hard = hard_decoder.hard_decisions(llrs)
    reliability = hard_decoder.reliabilities(llrs)
    return hard_decoder.decode(profile, [int(v) for v in hard], [int(v) for v in reliability], screen)


def fallback_outcome(fields, llrs, eta, screen=SCREEN):
    return tp_decode(CompiledProfile(fields), llrs, eta, screen)


def clean_word(fields, rng, errors=None):
    """Up to t weak symbol errors, so the hard path ends the word OK."""
    t = (fields.n - fields.k) // 2
    sent = codeword(fields, rng)
    count = int(rng.integers(0, t + 1)) if errors is None else errors
    positions = rng.choice(fields.n, count, replace=False)
    return channel.plant_errors(channel.clean_llrs(sent, STRONG), sent, positions, rng, magnitude=WEAK)


def rescued_word(fields, rng):
    """t + 1 symbol errors, one of them a single wrong bit at the word's least reliable LLR.

    The hard decoder cannot correct t + 1 errors. Every pattern that takes the
    second choice at test position 0 inverts that bit and leaves t errors, so
    the fallback finds the sent codeword, under half of the patterns.
    """
    t = (fields.n - fields.k) // 2
    sent = codeword(fields, rng)
    positions = [int(p) for p in rng.choice(fields.n, t + 1, replace=False)]
    llrs = channel.plant_errors(channel.clean_llrs(sent, STRONG), sent, positions[1:], rng, magnitude=WEAK)
    first = positions[0]
    bit = int(rng.integers(0, 8))
    wrong = int(sent[first]) ^ (1 << bit)
    llrs[first] = np.where(channel.symbol_bits([wrong])[0] == 1, -STRONG, STRONG)
    llrs[first][bit] = -1 if wrong >> bit & 1 else 1
    return llrs


def hopeless_word(fields, rng):
    """t + 4 symbol errors at one weak magnitude, none a single wrong bit, so no pattern decodes."""
    t = (fields.n - fields.k) // 2
    sent = codeword(fields, rng)
    llrs = channel.clean_llrs(sent, STRONG)
    for position in rng.choice(fields.n, t + 4, replace=False):
        while True:
            wrong = int(sent[position]) ^ int(rng.integers(1, 256))
            if bin(wrong ^ int(sent[position])).count("1") >= 2:
                break
        llrs[position] = np.where(channel.symbol_bits([wrong])[0] == 1, -WEAK, WEAK)
    return llrs


def make_word(fields, rng, kind, eta):
    """LLRs of one word of the given kind, drawn again until the model agrees with the kind."""
    for _ in range(50):
        if kind == CLEAN:
            llrs = clean_word(fields, rng)
            if hard_outcome(fields, llrs).status == hard_decoder.STATUS_OK:
                return llrs
            continue
        llrs = rescued_word(fields, rng) if kind == RESCUED else hopeless_word(fields, rng)
        if hard_outcome(fields, llrs).status == hard_decoder.STATUS_OK:
            continue
        outcome = fallback_outcome(fields, llrs, eta).outcome
        if outcome == (OUTCOME_OK if kind == RESCUED else OUTCOME_NO_PATTERN):
            return llrs
    raise RuntimeError(f"no {kind} word in 50 draws")


def plan_words(fields, rng, kinds, eta):
    return [make_word(fields, rng, kind, eta) for kind in kinds]


def send_words(bench, index, fields, llrs, tag=0):
    """Frames of ``fields.depth`` words each, tags counting up from ``tag``."""
    depth = fields.depth
    for start in range(0, len(llrs), depth):
        bench.send_beats(frame_beats(llrs[start:start + depth], tag=(tag + start // depth) & 0xFFFF, profile=index))


def escalating_kinds(flags, rescued_share=3):
    """Word kinds of an escalation plan: of every ``rescued_share`` + 1 escalations one is hopeless."""
    kinds, count = [], 0
    for flag in flags:
        if not flag:
            kinds.append(CLEAN)
            continue
        kinds.append(HOPELESS if count % (rescued_share + 1) == rescued_share else RESCUED)
        count += 1
    return kinds


def awgn_word(fields, rng, sigma):
    """A word of BPSK over AWGN, clipped to the port's LLR range."""
    return channel.awgn_llrs(codeword(fields, rng), sigma, rng)
