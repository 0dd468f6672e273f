"""Test-pattern fallback: the Chase decoding of one word, its outcome and its record."""

from collections import namedtuple
from dataclasses import dataclass, field, replace

import numpy as np

from . import extrinsic
from . import hard as hard_decoder
from .hard import PATH_SOFT, STATUS_FAILED, STATUS_OK
from .records import FIELDS, FLAG_POISONED, FLAG_RETRIED, FLAG_SCREENED, FLAG_TIMEOUT, Record

ETA_MAX = 4
CANDIDATES = 5

ROUTE_NONE = 0
ROUTE_BYPASS = 1
ROUTE_LIST_ZERO = 2
ROUTE_ENGINE_FAILURE = 3

OUTCOME_OK = "ok"
OUTCOME_NO_PATTERN = "no_pattern"
OUTCOME_SCREENED = "screened"
OUTCOME_RECHECK = "recheck"

# Columns of the rebuilt word, one entry per stream index
TpPositions = namedtuple("TpPositions", "hard reliability erased flip")


def tp_rebuild(sums, erase_en):
    """Hard decision, reliability, erasure mark and second-choice flip of every position.

    ``sums`` holds n lists of eight signed LLR sums. The flip is the one-hot
    symbol of the bit with the smallest magnitude, the lowest bit on a tie.
    """
    sums = np.asarray(sums, dtype=np.int64).reshape(-1, 8)
    if sums.size and (sums.min() < -128 or sums.max() > 127):
        raise ValueError("LLR sum outside -128..127")
    magnitude = np.abs(sums)
    hard = [int(v) for v in hard_decoder.hard_decisions(sums)]
    reliability = [int(v) for v in magnitude.min(axis=1)]
    marked = set(hard_decoder.erased_positions(sums, erase_en))
    erased = [j in marked for j in range(len(hard))]

    # argmin takes the first, that is the lowest, bit of a tie
    flip = [1 << int(b) for b in magnitude.argmin(axis=1)]
    return TpPositions(hard, reliability, erased, flip)


def tp_test_positions(rel, erased, eta):
    """The eta least reliable positions that are not erased, lower stream index on a tie."""
    if not 0 <= eta <= ETA_MAX:
        raise ValueError(f"eta {eta} outside 0..{ETA_MAX}")
    if len(rel) != len(erased):
        raise ValueError("reliability and erasure lists differ in length")
    open_positions = [j for j in range(len(rel)) if not erased[j]]
    if len(open_positions) < eta:
        raise ValueError(f"{len(open_positions)} positions are not erased, fewer than eta = {eta}")
    return sorted(open_positions, key=lambda j: (int(rel[j]), j))[:eta]


def tp_syndrome_deltas(profile, tests):
    """For each test position (index, flip), the n - k syndrome changes flip X^(FCR+i), X = alpha^(n-1-index)."""
    gf = profile.gf
    deltas = []
    for index, flip in tests:
        if not 0 <= index < profile.n:
            raise ValueError(f"test position {index} outside the word")
        exponent = profile.n - 1 - index
        powers = gf.alpha_pow(exponent * (profile.fcr + np.arange(profile.nk, dtype=np.int64)))
        deltas.append([int(gf.mul(int(flip), int(power))) for power in powers])
    return deltas


# Decoding of the patterns

# The screen applies to the winner alone, so the patterns are decoded with a
# threshold that no reliability (0 to 128) reaches.
NO_SCREEN = 129


@dataclass
class PatternDecode:
    pattern: int
    word: list
    syndromes: list
    decoded: bool
    codeword: list = None
    metric: int = None
    # L, deg Psi and the roots below n (not searched, so 0, when the locator is rejected)
    length: int = 0
    degree: int = 0
    roots: int = 0
    # decoded, but beyond the erasure guard, so it counts as undecoded
    guarded: bool = False


@dataclass
class Codeword:
    pattern: int
    metric: int
    word: list
    patterns: list = field(default_factory=list)


@dataclass
class TpResult:
    positions: TpPositions
    erased: list
    tests: list
    flips: list
    deltas: list
    syndromes: list
    patterns: list
    codewords: list
    winner: Codeword = None
    candidates: list = field(default_factory=list)
    screened: bool = False
    status: int = STATUS_FAILED
    outcome: str = OUTCOME_NO_PATTERN
    corrected: int = 0
    sent: list = field(default_factory=list)
    slot: list = field(default_factory=list)
    recheck: list = field(default_factory=list)
    extrinsic: np.ndarray = None

    @property
    def found(self):
        """TP_FOUND: the distinct codewords found."""
        return len(self.codewords)

    @property
    def decoded(self):
        return self.winner is not None


def pattern_word(hard, tests, flips, pattern):
    """Pattern p: the second choice at test position i when bit i of p is set, h elsewhere."""
    word = list(hard)
    for i, (index, flip) in enumerate(zip(tests, flips)):
        if pattern >> i & 1:
            word[index] ^= flip
    return word


def decode_pattern(profile, positions, erased, word, syndromes, pattern, sums):
    """One pattern through the hard path's errors-and-erasures decoder, without its screen.

    The locator rules are deg Psi = L and 2L - f <= n - k. On a word with
    f >= 1 the erasure guard then drops a codeword that moves more than
    n - k - 2 - f positions of h that are not erased.
    """
    result = hard_decoder.decode(profile, word, positions.reliability, NO_SCREEN, erased, erase_max=profile.n,
                                 erasure_guard=False)
    if result.syndromes != syndromes:
        raise RuntimeError(f"pattern {pattern}: syndromes from the deltas differ from the pattern's own")
    outcome = PatternDecode(pattern=pattern, word=word, syndromes=syndromes, decoded=not result.locator_rejected)

    # zero syndromes leave Psi at Gamma, with L = f and the erasures as roots
    if any(syndromes):
        outcome.length = result.linear_complexity
        outcome.degree = result.locator_degree
        outcome.roots = result.roots
    else:
        outcome.length = outcome.degree = outcome.roots = len(erased)
    if outcome.decoded and erased:
        moved = sum(1 for j, symbol in enumerate(result.word)
                    if symbol != positions.hard[j] and not positions.erased[j])
        if moved > profile.nk - 2 - len(erased):
            outcome.decoded = False
            outcome.guarded = True
    if outcome.decoded:
        outcome.codeword = list(result.word)
        outcome.metric = extrinsic.metric(sums, outcome.codeword)
    return outcome


def tp_decode(profile, sums, eta, screen_threshold):
    """The fallback's decoding of one word from its LLR sums, as far as its release.

    ``profile`` is a compiled profile (its ERASE_EN, ERASE_MAX and BETA are
    used), ``eta`` the snapshot's TP_ETA (1 to 4) and ``screen_threshold``
    SCREEN_THR. The extrinsic values are given for every word released OK,
    and they are the slot's content on a profile with EXT_EN.
    """
    if not 1 <= eta <= ETA_MAX:
        raise ValueError(f"TP_ETA {eta} outside 1..{ETA_MAX}")
    sums = np.asarray(sums, dtype=np.int64).reshape(-1, 8)
    n, k = profile.n, profile.k
    if sums.shape[0] != n:
        raise ValueError(f"{sums.shape[0]} positions for n = {n}")
    positions = tp_rebuild(sums, profile.erase_en)
    erased = [j for j in range(n) if positions.erased[j]]
    if profile.erase_en and len(erased) > profile.erase_max:
        raise ValueError(f"f = {len(erased)} over ERASE_MAX {profile.erase_max}: the word never reaches the fallback")

    # test positions and syndromes of every pattern
    tests = tp_test_positions(positions.reliability, positions.erased, eta)
    flips = [positions.flip[j] for j in tests]
    deltas = tp_syndrome_deltas(profile, list(zip(tests, flips)))
    syndromes = hard_decoder.syndromes(profile, positions.hard)
    patterns = []
    for pattern in range(1 << eta):
        pattern_syndromes = list(syndromes)
        for i, delta in enumerate(deltas):
            if pattern >> i & 1:
                pattern_syndromes = [a ^ b for a, b in zip(pattern_syndromes, delta)]
        word = pattern_word(positions.hard, tests, flips, pattern)
        patterns.append(decode_pattern(profile, positions, erased, word, pattern_syndromes, pattern, sums))

    # distinct codewords, each under its lowest pattern
    distinct = {}
    for outcome in patterns:
        if not outcome.decoded:
            continue
        key = tuple(outcome.codeword)
        if key not in distinct:
            distinct[key] = Codeword(outcome.pattern, outcome.metric, outcome.codeword)
        distinct[key].patterns.append(outcome.pattern)
    codewords = list(distinct.values())
    result = TpResult(positions=positions, erased=erased, tests=tests, flips=flips, deltas=deltas,
                      syndromes=syndromes, patterns=patterns, codewords=codewords)
    result.sent = list(positions.hard)
    result.slot = result.sent[:k]
    if not codewords:
        return result

    # winner and candidate set
    ranked = sorted(codewords, key=lambda c: (c.metric, c.pattern))
    result.winner = ranked[0]
    result.candidates = ranked[:CANDIDATES]
    d = result.winner.word

    # screen on the winner, outside erased positions
    changed = [j for j in range(n) if d[j] != positions.hard[j] and not positions.erased[j]]
    if changed and all(positions.reliability[j] >= screen_threshold for j in changed):
        result.screened = True
        result.outcome = OUTCOME_SCREENED
        return result

    # release of d
    result.sent = list(d)
    result.slot = result.sent[:k]
    result.recheck = hard_decoder.syndromes(profile, d)
    if any(result.recheck):
        result.outcome = OUTCOME_RECHECK
        return result
    result.status = STATUS_OK
    result.outcome = OUTCOME_OK
    result.corrected = sum(1 for j in range(n) if d[j] != positions.hard[j])
    result.extrinsic = extrinsic.extrinsic_word(sums, d, [c.word for c in result.candidates[1:]], profile.beta)
    return result


# Record of a fallback word

# The record layout carries TP_ROUTE and TP_FOUND itself, so these names stay
# only for the callers that used them
TP_FIELDS = FIELDS
TpRecord = Record


def tp_record(result, route, profile, base=None, list_size=0, passes=0, poisoned=False, retried=False):
    """Record of a word that the fallback completes, from its TpResult.

    ``base`` is the word's record as it reached the fallback (sequence,
    frame fields, COPIES, ERASED and the request's flags such as screened,
    retried and combined). LIST and PASSES are the engine's on the
    engine-failure route and 0 on the other two. ``poisoned`` marks a parity
    error that completes the word FAILED, ``retried`` that it was the word's
    second one.
    """
    if route not in (ROUTE_BYPASS, ROUTE_LIST_ZERO, ROUTE_ENGINE_FAILURE):
        raise ValueError(f"route {route} is not a fallback route")
    base = Record() if base is None else base
    record = replace(base)
    record.path = PATH_SOFT
    record.tp_route = route
    record.tp_found = result.found
    record.k = profile.k
    record.erased = len(result.erased)
    record.erase_limit = 0

    # the timeout of a watchdog abort stays with the engine
    record.flags &= ~FLAG_TIMEOUT
    if result.screened:
        record.flags |= FLAG_SCREENED
    if route == ROUTE_ENGINE_FAILURE:
        record.list_size = list_size
        record.passes = passes
    else:
        record.list_size = 0
        record.passes = 0

    record.status = result.status
    if poisoned:
        record.status = STATUS_FAILED
        record.flags |= FLAG_POISONED | (FLAG_RETRIED if retried else 0)
    record.corrected = result.corrected if record.status == STATUS_OK else 0
    record.ext_valid = int(record.status == STATUS_OK and bool(profile.ext_en))
    return record
