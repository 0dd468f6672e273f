"""Test-pattern fallback model against reedsolo, full word comparison and the specification's cases."""

import functools

import numpy as np
import pytest
import reedsolo

from model import encoder, hard
from model import test_pattern as tp
from model.profiles import CompiledProfile, ProfileFields
from sizes import scaled

# (n, k, poly, fcr)
SHAPES = {
    "rs255_223": (255, 223, 0x1D, 0),
    "rs40_32": (40, 32, 0x1D, 0),
    "rs24_12": (24, 12, 0x1D, 0),
    "rs60_44_poly2b_fcr112": (60, 44, 0x2B, 112),
    "rs17_9_poly87_fcr1": (17, 9, 0x87, 1),
    "rs40_36": (40, 36, 0x1D, 0),
    "rs40_38": (40, 38, 0x1D, 0),
    "rs12_8_poly4d_fcr3": (12, 8, 0x4D, 3),
    "rs3_1": (3, 1, 0x1D, 0),
    "rs255_253": (255, 253, 0x1D, 0),
}


def compiled(n, k, poly, fcr, erase_en=1, erase_max=None, ext_en=0, beta=0):
    if erase_max is None:
        erase_max = n - k - 2
    return CompiledProfile(ProfileFields(poly=poly, fcr=fcr, n=n, k=k, depth=1, erase_en=erase_en,
                                         erase_max=erase_max, ext_en=ext_en, beta=beta))


def bits_of(symbol):
    return [(symbol >> b) & 1 for b in range(8)]


def sums_of(symbols, magnitudes):
    """LLR sums that decide ``symbols``, each bit with its magnitude (0 gives +0, deciding 0)."""
    out = []
    for symbol, row in zip(symbols, magnitudes):
        out.append([-int(m) if bit else int(m) for bit, m in zip(bits_of(int(symbol)), row)])
    return out


# Rebuild of a position

def test_rebuild_against_bitwise_rules():
    rng = np.random.default_rng(11)
    for erase_en in (0, 1):
        sums = rng.integers(-128, 128, (300, 8))
        sums[rng.random((300, 8)) < 0.2] = 0
        sums[::7] = 0
        sums[3::11] = rng.choice([-128, 0, 127, -1, 1], (len(sums[3::11]), 8))
        got = tp.tp_rebuild(sums.tolist(), erase_en)
        for j, row in enumerate(sums.tolist()):
            symbol = sum(1 << b for b in range(8) if row[b] < 0)
            least = min(abs(v) for v in row)
            first = next(b for b in range(8) if abs(row[b]) == least)
            assert got.hard[j] == symbol
            assert got.reliability[j] == least
            assert got.erased[j] == bool(erase_en and all(v == 0 for v in row))
            assert got.flip[j] == 1 << first


def test_rebuild_corners():
    rows = [[0] * 8, [-128] * 8, [127] * 8, [5, -5, 5, -5, 5, -5, 5, -5], [0, 0, 0, 0, 0, 0, 0, 1],
            [9, 9, 9, 9, 9, 9, 9, -3], [-128, 127, -128, 127, -128, 127, -128, -127]]
    got = tp.tp_rebuild(rows, 1)
    assert got.hard == [0, 255, 0, 0xAA, 0, 0x80, 0x55 | 0x80]
    assert got.reliability == [0, 128, 127, 5, 0, 3, 127]
    assert got.erased == [True, False, False, False, False, False, False]
    assert got.flip == [1, 1, 1, 1, 1, 0x80, 2]
    assert tp.tp_rebuild(rows, 0).erased == [False] * len(rows)
    with pytest.raises(ValueError):
        tp.tp_rebuild([[128] + [0] * 7], 1)


# Test positions

def test_positions_against_sorted_reference():
    rng = np.random.default_rng(12)
    for _ in range(scaled(400, 100)):
        n = int(rng.integers(3, 80))
        rel = rng.integers(0, int(rng.choice([3, 20, 129])), n).tolist()
        erased = (rng.random(n) < rng.random() * 0.5).tolist()
        open_count = n - sum(erased)
        for eta in range(0, min(4, open_count) + 1):
            ranked = sorted((r, j) for j, (r, e) in enumerate(zip(rel, erased)) if not e)
            assert tp.tp_test_positions(rel, erased, eta) == [j for _, j in ranked[:eta]]


def test_positions_ties_and_limits():
    assert tp.tp_test_positions([7] * 10, [False] * 10, 4) == [0, 1, 2, 3]
    erased = [True, False, True, False, False, True]
    assert tp.tp_test_positions([0, 9, 0, 9, 3, 0], erased, 3) == [4, 1, 3]
    with pytest.raises(ValueError):
        tp.tp_test_positions([0, 1, 2], [True, True, False], 2)
    with pytest.raises(ValueError):
        tp.tp_test_positions([0] * 8, [False] * 8, 5)


# Syndrome deltas

@pytest.mark.parametrize("shape", sorted(SHAPES))
def test_deltas_are_syndromes_of_the_flip(shape):
    n, k, poly, fcr = SHAPES[shape]
    code = compiled(n, k, poly, fcr)
    rng = np.random.default_rng(n * 7 + fcr)
    for _ in range(scaled(20, 5)):
        word = rng.integers(0, 256, n).tolist()
        tests = [(int(j), 1 << int(rng.integers(0, 8))) for j in rng.choice(n, min(4, n), replace=False)]
        tests.append((n - 1, 0x80))
        tests.append((0, 1))
        deltas = tp.tp_syndrome_deltas(code, tests)
        base = hard.syndromes(code, word)
        assert len(deltas) == len(tests)
        for (index, flip), delta in zip(tests, deltas):
            flipped = list(word)
            flipped[index] ^= flip
            assert len(delta) == n - k
            assert [a ^ b for a, b in zip(base, delta)] == hard.syndromes(code, flipped)


def test_deltas_against_reedsolo_syndromes():
    for n, k, poly, fcr in SHAPES.values():
        code = compiled(n, k, poly, fcr)
        # the codec loads reedsolo's field tables, which rs_calc_syndromes reads
        reedsolo.RSCodec(nsym=n - k, nsize=255, fcr=fcr, prim=0x100 | poly, generator=2)
        for index in (0, n // 2, n - 1):
            for bit in (0, 7):
                single = [0] * n
                single[index] = 1 << bit
                reference = reedsolo.rs_calc_syndromes(bytearray(single), n - k, fcr, 2)[1:]
                assert tp.tp_syndrome_deltas(code, [(index, 1 << bit)]) == [list(reference)]


# Random words

def noisy_word(code, rng, errors, erasures, weak=3, strong=(20, 64)):
    """A sent codeword and the LLR sums of a received word.

    Half of the wrong symbols differ in one bit that is their least reliable,
    which a test pattern can repair. ``weak`` correct positions get one
    unreliable bit as decoys.
    """
    n = code.n
    sent = encoder.encode(code, rng.integers(0, 256, code.k).tolist())
    magnitudes = rng.integers(strong[0], strong[1], (n, 8))
    symbols = list(sent)
    order = rng.permutation(n)
    erased = sorted(int(j) for j in order[:erasures])
    wrong = [int(j) for j in order[erasures:erasures + errors]]
    decoys = [int(j) for j in order[erasures + errors:erasures + errors + weak]]
    for count, j in enumerate(wrong):
        if count % 2:
            symbols[j] ^= int(rng.integers(1, 256))
        else:
            bit = int(rng.integers(0, 8))
            symbols[j] ^= 1 << bit
            magnitudes[j, bit] = rng.integers(1, 6)
    for j in decoys:
        magnitudes[j, int(rng.integers(0, 8))] = rng.integers(1, 6)
    sums = np.array(sums_of(symbols, magnitudes), dtype=np.int64)
    sums[erased] = 0
    return sent, sums, erased


@functools.lru_cache(maxsize=None)
def reedsolo_codec(nk, fcr, poly):
    return reedsolo.RSCodec(nsym=nk, nsize=255, fcr=fcr, prim=0x100 | poly, generator=2)


def random_word(code, rng, erasures):
    """Random LLR sums with ``erasures`` all-zero rows and none elsewhere.

    On a code with little redundancy such words lie near several codewords,
    so different patterns decode to different codewords.
    """
    sums = rng.integers(-40, 41, (code.n, 8))
    sums[sums == 0] = 1
    erased = sorted(int(j) for j in rng.choice(code.n, erasures, replace=False))
    sums[erased] = 0
    return sums, erased


def between_word(code, rng, erasures, weak=3):
    """A word that pattern 0 decodes to one codeword and pattern 1 to another.

    c2 = c1 + w with w of weight n - k + 1, and w(j0) a single bit. The word
    takes c2 at (n - k - f) / 2 positions of w's support and c1 elsewhere,
    with the f erasures inside the rest of the support. j0 is the least
    reliable position and its least reliable bit is w(j0)'s, so the flip at
    test position 0 moves the word to within reach of c2.
    """
    n, k, nk = code.n, code.k, code.nk
    erasures -= erasures % 2
    while True:
        message = [0] * k
        message[int(rng.integers(0, k))] = int(rng.integers(1, 256))
        w = encoder.encode(code, message)
        support = [j for j in range(n) if w[j]]
        single = [j for j in support if bin(w[j]).count("1") == 1]
        if single:
            break
    assert len(support) == nk + 1
    j0 = int(rng.choice(single))
    rest = [j for j in rng.permutation(support).tolist() if j != j0]
    taken = rest[:(nk - erasures) // 2]
    erased = sorted(rest[(nk - erasures) // 2:(nk - erasures) // 2 + erasures])

    c1 = encoder.encode(code, rng.integers(0, 256, k).tolist())
    c2 = [a ^ b for a, b in zip(c1, w)]
    symbols = [c2[j] if j in taken else c1[j] for j in range(n)]
    magnitudes = rng.integers(20, 64, (n, 8))
    magnitudes[j0] = rng.integers(8, 64, 8)
    # a zero sum decides 0, so the bits that must keep their value get 1 or more
    magnitudes[j0, w[j0].bit_length() - 1] = rng.integers(1, 3)
    others = [j for j in range(n) if j != j0 and j not in erased]
    for j in rng.choice(others, min(weak, len(others)), replace=False):
        magnitudes[j, int(rng.integers(0, 8))] = rng.integers(3, 8)
    sums = np.array(sums_of(symbols, magnitudes), dtype=np.int64)
    sums[erased] = 0
    return c1, c2, sums, erased, j0


def word_of(code, rng, mode, eta, erase_en, weak=3):
    """(LLR sums, erased positions) of a word near the decoding radius or of random sums."""
    n = code.n
    erasures = int(rng.integers(0, code.erase_max + 1)) if erase_en and rng.random() < 0.6 else 0
    if mode == "mixed":
        mode = ("near", "between")[int(rng.integers(0, 2))]
    if mode == "random":
        return random_word(code, rng, erasures)
    if mode == "between":
        _, _, sums, erased, _ = between_word(code, rng, erasures, weak)
        return sums, erased
    errors = max(0, (code.nk - erasures) // 2 + int(rng.integers(-2, eta + 1)))
    _, sums, erased = noisy_word(code, rng, min(errors, n - erasures), erasures, weak=weak)
    return sums, erased


def reedsolo_decode(code, word, erased):
    """reedsolo's errors-and-erasures decoding of the n symbols, or None when it gives up."""
    codec = reedsolo_codec(code.nk, code.fcr, code.poly)
    try:
        _, full, _ = codec.decode(bytearray(int(v) for v in word), erase_pos=list(erased) or None)
    except reedsolo.ReedSolomonError:
        return None
    return [int(v) for v in full]


def within_reach(code, word, codeword, erased):
    """2e + f <= n - k, e counting the positions outside the erasures where the two differ."""
    erased = set(erased)
    errors = sum(1 for j in range(code.n) if j not in erased and word[j] != codeword[j])
    return 2 * errors + len(erased) <= code.nk


# (shape, erase_en, eta, word mode, words at full size, words at CI size)
REEDSOLO_RUNS = [
    ("rs255_223", 1, 4, "near", 24, 4),
    ("rs255_223", 0, 3, "near", 12, 2),
    ("rs40_32", 1, 4, "near", 120, 30),
    ("rs40_32", 0, 2, "near", 80, 20),
    ("rs24_12", 1, 4, "near", 160, 40),
    ("rs24_12", 0, 3, "near", 80, 20),
    ("rs60_44_poly2b_fcr112", 1, 3, "near", 120, 30),
    ("rs17_9_poly87_fcr1", 1, 4, "near", 160, 40),
    ("rs17_9_poly87_fcr1", 0, 1, "near", 80, 20),
    ("rs24_12", 1, 4, "between", 80, 20),
    ("rs40_32", 0, 3, "between", 80, 20),
    ("rs40_36", 1, 4, "random", 200, 50),
    ("rs40_38", 0, 4, "random", 200, 50),
    # random words with erasures at n - k = 4 decode only within the erasure guard's reach, which is
    # too rare for the check, so these are near the radius
    ("rs12_8_poly4d_fcr3", 1, 4, "near", 300, 80),
    ("rs3_1", 0, 3, "random", 400, 100),
]


@pytest.mark.parametrize("shape,erase_en,eta,mode,full,ci", REEDSOLO_RUNS)
def test_patterns_against_reedsolo(shape, erase_en, eta, mode, full, ci):
    n, k, poly, fcr = SHAPES[shape]
    code = compiled(n, k, poly, fcr, erase_en=erase_en)
    rng = np.random.default_rng(n * 1009 + k * 31 + erase_en * 7 + eta)
    counts = {"same codeword": 0, "both failed": 0, "reedsolo only, beyond reach": 0, "guard": 0}
    erased_words = 0
    for _ in range(scaled(full, ci)):
        sums, erased = word_of(code, rng, mode, eta, erase_en)
        erased_words += bool(erased)
        result = tp.tp_decode(code, sums, eta, 24)
        assert result.erased == erased
        for outcome in result.patterns:
            reference = reedsolo_decode(code, outcome.word, erased)
            label = (shape, erase_en, outcome.pattern, erased)
            moved = None if reference is None else sum(
                1 for j in range(n) if j not in erased and reference[j] != result.positions.hard[j])
            if outcome.guarded:
                # within reach, but more than n - k - 2 - f informative positions away from h
                assert reference is not None and within_reach(code, outcome.word, reference, erased), label
                assert erased and moved > code.nk - 2 - len(erased), label
                counts["guard"] += 1
            elif outcome.decoded:
                assert reference == outcome.codeword, label
                assert not erased or moved <= code.nk - 2 - len(erased), label
                counts["same codeword"] += 1
            elif reference is None:
                counts["both failed"] += 1
            else:
                # reedsolo bounds its errors-only locator by 2e - f <= n - k, not 2e + f, so
                # with erasures it can return a codeword out of reach that the spec rejects
                assert not within_reach(code, outcome.word, reference, erased), label
                counts["reedsolo only, beyond reach"] += 1
    print(shape, erase_en, eta, counts)
    assert counts["same codeword"] > 0 and counts["both failed"] > 0, counts
    assert not erase_en or erased_words > 0


# Signature rule of the collector

# (shape, erase_en, word mode, words at full size, words at CI size, kinds of pairs that must occur)
BOTH = ("equal", "different")
SIGNATURE_RUNS = [
    ("rs24_12", 1, "mixed", 300, 60, BOTH),
    ("rs17_9_poly87_fcr1", 0, "mixed", 200, 40, BOTH),
    ("rs17_9_poly87_fcr1", 1, "mixed", 200, 40, BOTH),
    ("rs60_44_poly2b_fcr112", 1, "mixed", 100, 20, BOTH),
    ("rs255_223", 1, "mixed", 20, 6, BOTH),
    # at n - k = 4 the erasure guard leaves at most one codeword to a word with erasures
    ("rs40_36", 1, "mixed", 400, 100, ("equal",)),
    ("rs40_38", 0, "random", 300, 80, BOTH),
    ("rs255_253", 0, "random", 20, 5, ("different",)),
    ("rs12_8_poly4d_fcr3", 1, "mixed", 300, 60, BOTH),
    ("rs3_1", 0, "mixed", 300, 60, BOTH),
]


@pytest.mark.parametrize("shape,erase_en,mode,full,ci,expected", SIGNATURE_RUNS)
def test_signature_rule_against_full_comparison(shape, erase_en, mode, full, ci, expected):
    n, k, poly, fcr = SHAPES[shape]
    code = compiled(n, k, poly, fcr, erase_en=erase_en)
    rng = np.random.default_rng(n * 17 + k + erase_en)
    pairs = {"equal": 0, "different": 0}
    erased_pairs = 0
    for count in range(scaled(full, ci)):
        eta = 1 + count % min(4, n)
        sums, erased = word_of(code, rng, mode, eta, erase_en, weak=int(rng.integers(0, 5)))
        result = tp.tp_decode(code, sums, eta, 24)
        decoded = [p for p in result.patterns if p.decoded]
        for i, first in enumerate(decoded):
            for second in decoded[i + 1:]:
                same_word = first.codeword == second.codeword
                same_signature = all(first.codeword[j] == second.codeword[j] for j in result.tests)
                assert same_word == same_signature, (shape, eta, first.pattern, second.pattern)
                pairs["equal" if same_word else "different"] += 1
                erased_pairs += bool(erased)
        # TP_FOUND counts the distinct full words
        assert result.found == len({tuple(p.codeword) for p in decoded})
    print(shape, erase_en, pairs, erased_pairs)
    assert all(pairs[kind] > 0 for kind in expected), pairs
    assert not erase_en or erased_pairs > 0


# Selection, screen and extrinsic recomputed from the pattern decodes

def bit_metric(sums, hard_word, word):
    return sum(abs(int(sums[j][b])) for j in range(len(word)) for b in range(8)
               if (word[j] >> b & 1) != (hard_word[j] >> b & 1))


def expected_extrinsic(sums, d, metric_d, others, beta):
    """e(j, b) of Extrinsic output, written out bit by bit."""
    values = np.zeros((len(d), 8), dtype=np.int64)
    for j in range(len(d)):
        for b in range(8):
            v = d[j] >> b & 1
            sign = 1 if v == 0 else -1
            rivals = [m for word, m in others if (word[j] >> b & 1) != v]
            if rivals:
                values[j, b] = max(-127, min(127, sign * (min(rivals) - metric_d) - int(sums[j][b])))
            else:
                values[j, b] = sign * beta
    return values


def check_selection(code, sums, result, threshold):
    """TP_FOUND, the winner, C, the screen and the outcome, from the pattern decodes alone.

    Returns True when two distinct codewords tied on M.
    """
    h = result.positions.hard
    first = {}
    for outcome in result.patterns:
        if outcome.decoded:
            assert outcome.metric == bit_metric(sums, h, outcome.codeword)
            first.setdefault(tuple(outcome.codeword), outcome.pattern)
    assert result.found == len(first)
    assert [(tuple(c.word), c.pattern) for c in result.codewords] == list(first.items())
    if not first:
        assert result.winner is None and result.outcome == tp.OUTCOME_NO_PATTERN
        assert result.status == hard.STATUS_FAILED and result.sent == h and result.extrinsic is None
        return False
    ranked = sorted((bit_metric(sums, h, list(word)), pattern, list(word)) for word, pattern in first.items())
    assert [(c.metric, c.pattern, c.word) for c in result.candidates] == ranked[:5]
    metric_d, _, d = ranked[0]
    changed = [j for j in range(code.n) if d[j] != h[j] and not result.positions.erased[j]]
    screened = bool(changed) and min(result.positions.reliability[j] for j in changed) >= threshold
    assert result.screened == screened
    if screened:
        assert result.status == hard.STATUS_FAILED and result.sent == h and result.extrinsic is None
    else:
        assert result.sent == d and result.slot == d[:code.k]
        assert result.status == hard.STATUS_OK
        assert result.corrected == sum(1 for j in range(code.n) if d[j] != h[j])
        others = [(word, m) for m, _, word in ranked[1:5]]
        assert np.array_equal(result.extrinsic, expected_extrinsic(sums, d, metric_d, others, code.beta))
    metrics = [m for m, _, _ in ranked]
    return len(set(metrics)) < len(metrics)


# (shape, erase_en, eta, word mode, LLR magnitude, words at full size, words at CI size, cases that must occur)
SELECTION_RUNS = [
    ("rs255_253", 0, 4, "random", 2, 40, 8, ("ties", "over five", "screened", "ok")),
    ("rs40_38", 0, 4, "random", 2, 300, 60, ("ties", "screened", "ok", "none")),
    ("rs40_36", 1, 4, "random", 2, 300, 60, ("screened", "ok", "none")),
    ("rs3_1", 0, 3, "mixed", 1, 400, 100, ("ties", "screened", "ok")),
    ("rs24_12", 1, 4, "mixed", 0, 200, 40, ("screened", "ok", "none")),
]


@pytest.mark.parametrize("shape,erase_en,eta,mode,magnitude,full,ci,expected", SELECTION_RUNS)
def test_selection_from_pattern_decodes(shape, erase_en, eta, mode, magnitude, full, ci, expected):
    n, k, poly, fcr = SHAPES[shape]
    code = compiled(n, k, poly, fcr, erase_en=erase_en, ext_en=1, beta=37)
    rng = np.random.default_rng(n * 3 + k * 5 + eta)
    seen = {"ties": 0, "over five": 0, "screened": 0, "ok": 0, "none": 0}
    for _ in range(scaled(full, ci)):
        sums, erased = word_of(code, rng, mode, eta, erase_en)
        if magnitude:
            # small magnitudes make ties in M and screens at a low threshold
            sums = np.sign(sums) * rng.integers(1, magnitude + 1, sums.shape)
        threshold = int(rng.choice([0, 1, 2, 24]))
        result = tp.tp_decode(code, sums, eta, threshold)
        seen["ties"] += check_selection(code, sums, result, threshold)
        seen["over five"] += result.found > 5
        seen["screened"] += result.screened
        seen["ok"] += result.status == hard.STATUS_OK
        seen["none"] += result.found == 0
    print(shape, seen)
    assert all(seen[case] > 0 for case in expected), seen


# Directed cases

def planted(code, rng, wrong=(), bit_errors=(), erased=(), magnitude=40, weak=None):
    """The sent codeword and sums with whole-symbol errors at ``wrong`` and single-bit errors.

    ``bit_errors`` maps a position to (bit, magnitude of that bit): the bit
    is inverted and carries the given magnitude. ``weak`` does the same for
    correct positions without inverting. Every other bit has ``magnitude``.
    """
    sent = encoder.encode(code, rng.integers(0, 256, code.k).tolist())
    symbols = list(sent)
    magnitudes = np.full((code.n, 8), magnitude, dtype=np.int64)
    for j in wrong:
        symbols[j] ^= int(rng.integers(1, 256))
    for j, (bit, size) in dict(bit_errors).items():
        symbols[j] ^= 1 << bit
        magnitudes[j, bit] = size
    for j, (bit, size) in dict(weak or {}).items():
        magnitudes[j, bit] = size
    sums = np.array(sums_of(symbols, magnitudes), dtype=np.int64)
    sums[list(erased)] = 0
    return sent, sums


@pytest.mark.parametrize("eta", [1, 2, 3, 4])
def test_eta_patterns_and_test_positions(eta):
    code = compiled(40, 32, 0x1D, 0)
    rng = np.random.default_rng(eta)
    weak = {17: (5, 1), 4: (0, 2), 30: (7, 3), 9: (2, 4), 11: (3, 5)}
    sent, sums = planted(code, rng, weak=weak)
    result = tp.tp_decode(code, sums, eta, 24)
    assert result.tests == [17, 4, 30, 9][:eta]
    assert result.flips == [1 << 5, 1 << 0, 1 << 7, 1 << 2][:eta]
    assert len(result.patterns) == 1 << eta
    for outcome in result.patterns:
        expected = list(sent)
        for i in range(eta):
            if outcome.pattern >> i & 1:
                expected[result.tests[i]] ^= result.flips[i]
        assert outcome.word == expected
        assert outcome.syndromes == hard.syndromes(code, expected)
        # at most four flipped symbols stay within reach of t = 4
        assert outcome.decoded and outcome.codeword == sent
    if eta >= 2:
        # the specification's example: pattern 3 inverts bit 5 of symbol 17 and bit 0 of symbol 4
        word = list(sent)
        word[17] ^= 1 << 5
        word[4] ^= 1
        assert result.patterns[3].word == word
    assert result.found == 1 and result.codewords[0].patterns == list(range(1 << eta))
    assert result.status == hard.STATUS_OK and result.winner.pattern == 0 and result.corrected == 0


def test_erasures_stay_erased_and_are_never_tested():
    code = compiled(40, 32, 0x1D, 0, erase_max=6)
    rng = np.random.default_rng(5)
    erased = [0, 1]
    # 4 errors and 2 erasures (10 > 8) fail on the hard path, pattern 1 leaves 3 errors (8), and the
    # codeword moves 4 informative positions, the erasure guard's g = 8 - 2 - 2
    sent, sums = planted(code, rng, wrong=[20, 33, 25], bit_errors={7: (6, 1)}, erased=erased, weak={12: (1, 3)})
    hard_result = hard.decode(code, hard.hard_decisions(sums), hard.reliabilities(sums), 24, erased, 6)
    assert hard_result.status == hard.STATUS_FAILED and hard_result.locator_rejected
    result = tp.tp_decode(code, sums, 2, 24)
    assert result.erased == erased
    assert result.tests == [7, 12] and result.flips == [1 << 6, 1 << 1]
    for outcome in result.patterns:
        assert all(outcome.word[j] == 0 for j in erased)
    assert [p.decoded for p in result.patterns] == [False, True, False, False]
    assert result.patterns[1].length == 3 + 2 and result.patterns[1].roots == 5
    assert result.winner.word == sent and result.winner.pattern == 1
    assert result.status == hard.STATUS_OK and result.slot == sent[:32]
    assert result.corrected == 4 + sum(1 for j in erased if sent[j])


def test_erasures_alone_are_not_screened():
    code = compiled(40, 32, 0x1D, 0, erase_max=6)
    rng = np.random.default_rng(6)
    erased = [5, 6, 7, 8, 9, 10]
    sent, sums = planted(code, rng, erased=erased, magnitude=100)
    result = tp.tp_decode(code, sums, 2, 0)
    assert result.winner.word == sent and result.winner.metric == 0
    assert not result.screened and result.status == hard.STATUS_OK
    # over ERASE_MAX the word never reaches the fallback
    with pytest.raises(ValueError):
        tp.tp_decode(compiled(40, 32, 0x1D, 0, erase_max=5), sums, 2, 0)


def test_equal_reliabilities_tie_by_index_and_lowest_bit():
    for erase_en, erased, tests in ((0, [], [0, 1, 2, 3]), (1, [0, 2], [1, 3, 4, 5])):
        code = compiled(24, 12, 0x1D, 0, erase_en=erase_en)
        rng = np.random.default_rng(7)
        sent, sums = planted(code, rng, erased=erased, magnitude=9)
        result = tp.tp_decode(code, sums, 4, 24)
        assert result.tests == tests
        assert result.flips == [1] * 4
        assert result.patterns[5].word[tests[0]] == result.positions.hard[tests[0]] ^ 1
        assert result.patterns[5].word[tests[2]] == result.positions.hard[tests[2]] ^ 1
        # without ERASE_EN the zero rows are not erased, so they are test positions
        assert result.positions.erased == [j in erased for j in range(24)]


def test_one_codeword_from_several_patterns():
    code = compiled(255, 223, 0x1D, 0)
    rng = np.random.default_rng(8)
    # 17 errors, two of them single-bit at the least reliable positions, and a weak correct position
    wrong = [int(j) for j in rng.choice(np.arange(20, 255), 15, replace=False)]
    sent, sums = planted(code, rng, wrong=wrong, bit_errors={3: (2, 1), 9: (4, 2)}, weak={15: (6, 3)})
    result = tp.tp_decode(code, sums, 3, 24)
    assert result.tests == [3, 9, 15]
    assert [p.decoded for p in result.patterns] == [False, True, True, True, False, False, False, True]
    assert result.found == 1
    assert result.codewords[0].pattern == 1 and result.codewords[0].patterns == [1, 2, 3, 7]
    assert result.winner.word == sent and result.status == hard.STATUS_OK
    assert result.corrected == 17


@pytest.mark.parametrize("erasures", [0, 2, 4])
def test_two_codewords_and_the_winner(erasures):
    code = compiled(24, 12, 0x1D, 0, ext_en=1, beta=50)
    rng = np.random.default_rng(16 + erasures)
    c1, c2, sums, erased, j0 = between_word(code, rng, erasures)
    result = tp.tp_decode(code, sums, 2, 24)
    assert result.erased == erased and result.tests[0] == j0
    assert result.patterns[0].codeword == c1 and result.patterns[1].codeword == c2
    h = result.positions.hard
    metrics = {tuple(c1): bit_metric(sums, h, c1), tuple(c2): bit_metric(sums, h, c2)}
    assert result.found >= 2
    d = result.winner.word
    assert metrics[tuple(d)] == min(metrics.values())
    assert result.status == hard.STATUS_OK and result.sent == d
    # the other codeword is in C, so the bits where it differs carry its distance
    other = c2 if d == c1 else c1
    assert other in [c.word for c in result.candidates[1:]]


def test_no_pattern_decoded():
    code = compiled(40, 32, 0x1D, 0, ext_en=1, beta=20)
    rng = np.random.default_rng(9)
    wrong = [int(j) for j in rng.choice(40, 8, replace=False)]
    _, sums = planted(code, rng, wrong=wrong, weak={j: (0, 1) for j in range(40) if j not in wrong})
    result = tp.tp_decode(code, sums, 2, 24)
    assert not any(p.decoded for p in result.patterns)
    assert result.found == 0 and result.winner is None and result.candidates == []
    assert result.status == hard.STATUS_FAILED and result.outcome == tp.OUTCOME_NO_PATTERN
    assert result.slot == result.positions.hard[:32] and result.extrinsic is None
    record = tp.tp_record(result, tp.ROUTE_LIST_ZERO, code)
    assert (record.status, record.path, record.tp_route, record.tp_found) == (hard.STATUS_FAILED, hard.PATH_SOFT, 2, 0)
    assert record.corrected == 0 and record.ext_valid == 0 and not record.flags & 1


@pytest.mark.parametrize("low", [None, 23, 24])
def test_screen_on_the_winner(low):
    code = compiled(40, 32, 0x1D, 0)
    rng = np.random.default_rng(10)
    # three reliable errors; the weak positions are correct, so every pattern gives the sent word
    wrong = [6, 19, 31]
    sent, sums = planted(code, rng, wrong=wrong, magnitude=40, weak={2: (3, 1), 25: (0, 2)})
    if low is not None:
        sums[19] = np.sign(sums[19]) * low
    result = tp.tp_decode(code, sums, 1, 24)
    assert result.found == 1 and result.winner.pattern == 0 and result.winner.word == sent
    assert result.codewords[0].patterns == [0, 1]
    hard_result = hard.decode(code, result.positions.hard, result.positions.reliability, 24)
    if low == 23:
        assert not result.screened and result.status == hard.STATUS_OK and result.corrected == 3
        assert not hard_result.screened
    else:
        # pattern 0 would release the correction that the hard path's screen refused
        assert hard_result.screened
        assert result.screened and result.status == hard.STATUS_FAILED
        assert result.outcome == tp.OUTCOME_SCREENED and result.slot == result.positions.hard[:32]
        record = tp.tp_record(result, tp.ROUTE_BYPASS, code)
        assert record.flags & 1 and record.status == hard.STATUS_FAILED and record.tp_found == 1


def nearest_codewords(codewords, word):
    """The codewords within distance 1 of the word."""
    return [c for c in codewords if sum(1 for x, y in zip(c, word) if x != y) <= 1]


def test_rs3_1_eta3_against_search():
    code = compiled(3, 1, 0x1D, 0, erase_en=0)
    rng = np.random.default_rng(13)
    # two single-bit errors: the hard word fails, flipping either or both decodes
    sent, sums = planted(code, rng, bit_errors={0: (3, 2), 2: (6, 1)}, weak={1: (5, 4)})
    result = tp.tp_decode(code, sums, 3, 24)
    assert result.tests == [2, 0, 1]
    assert not result.patterns[0].decoded
    assert result.winner.word == sent and result.winner.metric == 3
    assert result.winner.pattern == 1 and result.codewords[0].patterns == [1, 2, 3, 7]
    assert result.status == hard.STATUS_OK and result.corrected == 2
    # every pattern of random words against a search over all 256 codewords
    codewords = [encoder.encode(code, [a]) for a in range(256)]
    checked = 0
    for _ in range(scaled(400, 100)):
        sums = rng.integers(-6, 7, (3, 8))
        result = tp.tp_decode(code, sums, 3, 24)
        for outcome in result.patterns:
            near = nearest_codewords(codewords, outcome.word)
            assert len(near) <= 1
            assert outcome.decoded == bool(near)
            assert not near or outcome.codeword == near[0]
            checked += bool(near)
    assert checked > 0


def test_specification_example_rs255_223_17_errors():
    code = compiled(255, 223, 0x1D, 0, erase_en=0)
    rng = np.random.default_rng(14)
    wrong = [int(j) for j in rng.choice(np.arange(1, 255), 16, replace=False)]
    # the 17th error is bit 4 of symbol 0, its least reliable bit and the word's least reliable position
    sent, sums = planted(code, rng, wrong=wrong, bit_errors={0: (4, 1)}, magnitude=30, weak={100: (2, 3)})
    hard_result = hard.decode(code, hard.hard_decisions(sums), hard.reliabilities(sums), 24)
    assert hard_result.status == hard.STATUS_FAILED and hard_result.escalates
    result = tp.tp_decode(code, sums, 4, 24)
    assert result.tests[0] == 0 and result.flips[0] == 1 << 4
    assert not result.patterns[0].decoded
    assert result.patterns[1].decoded and result.patterns[1].codeword == sent
    assert result.winner.word == sent and result.winner.pattern == 1
    assert result.status == hard.STATUS_OK and result.corrected == 17 and result.slot == sent[:223]


# Record fields

def test_record_fields_by_route():
    code = compiled(40, 32, 0x1D, 0, ext_en=1, beta=10)
    rng = np.random.default_rng(15)
    sent, sums = planted(code, rng, wrong=[1, 2, 3, 4], bit_errors={30: (0, 1)})
    result = tp.tp_decode(code, sums, 2, 24)
    assert result.status == hard.STATUS_OK and result.corrected == 5
    base = tp.Record(seq=77, tag=0x1234, cw=2, profile=3, copies=2, k=32,
                     flags=tp.FLAG_RETRIED | tp.FLAG_TIMEOUT | tp.FLAG_SCREENED)
    for route in (1, 2, 3):
        record = tp.tp_record(result, route, code, base=base, list_size=3, passes=5)
        assert (record.status, record.path, record.tp_route, record.tp_found) == (0, 1, route, result.found)
        assert (record.list_size, record.passes) == ((3, 5) if route == 3 else (0, 0))
        # the hard path's screen and the retried flag stay, the timeout does not
        assert record.flags == tp.FLAG_RETRIED | tp.FLAG_SCREENED
        assert (record.seq, record.tag, record.cw, record.profile, record.copies) == (77, 0x1234, 2, 3, 2)
        assert record.corrected == 5 and record.ext_valid == 1 and record.erased == 0
        value = record.pack()
        assert value >> 105 & 3 == route and value >> 107 & 31 == result.found
        assert value >> 58 & 3 == 1 and value >> 72 & 0xFF == 5
        assert tp.TpRecord.unpack(record.to_bytes()) == record
    poisoned = tp.tp_record(result, 3, code, poisoned=True, retried=True)
    assert poisoned.status == hard.STATUS_FAILED and poisoned.corrected == 0 and poisoned.ext_valid == 0
    assert poisoned.flags == tp.FLAG_POISONED | tp.FLAG_RETRIED
    with pytest.raises(ValueError):
        tp.tp_record(result, 0, code)
    assert tp.TpRecord(tp_found=16).pack() >> 107 == 16
    with pytest.raises(ValueError):
        tp.TpRecord(tp_found=32).pack()
