"""Hard decoder of a word: syndromes, locator, roots, Forney, re-check and screen."""

from dataclasses import dataclass, field

import numpy as np

STATUS_OK = 0
STATUS_FAILED = 1
STATUS_ABORTED = 2

PATH_HARD = 0
PATH_SOFT = 1
PATH_BYPASS = 2
PATH_NONE = 3


def hard_decisions(llrs):
    """Hard symbols of an n x 8 array of bit LLRs (bit b of the symbol is 1 when LLR b < 0)."""
    llrs = np.asarray(llrs, dtype=np.int64).reshape(-1, 8)
    bits = (llrs < 0).astype(np.int64)
    return (bits << np.arange(8)).sum(axis=1)


def reliabilities(llrs):
    """Smallest |LLR| of each symbol, 0 to 128."""
    llrs = np.asarray(llrs, dtype=np.int64).reshape(-1, 8)
    return np.abs(llrs).min(axis=1)


def syndromes(profile, word):
    """S_i = r(alpha^(fcr+i)), i < n - k, with word[0] the coefficient of x^(n-1)."""
    gf = profile.gf
    coefficients = np.asarray(word, dtype=np.int64)[::-1]
    return [int(gf.poly_eval(coefficients, root)) for root in profile.roots]


def berlekamp_massey(gf, sequence):
    """Shortest LFSR of the syndromes: connection polynomial lowest degree first, and its length L."""
    locator = [1]
    previous = [1]
    length = 0
    shift = 1
    last_discrepancy = 1
    for step, symbol in enumerate(sequence):
        discrepancy = symbol
        for i in range(1, length + 1):
            if i < len(locator):
                discrepancy ^= int(gf.mul(locator[i], sequence[step - i]))
        if discrepancy == 0:
            shift += 1
            continue
        scale = int(gf.div(discrepancy, last_discrepancy))
        update = [0] * shift + [int(gf.mul(scale, c)) for c in previous]
        candidate = [a ^ b for a, b in zip(locator + [0] * (len(update) - len(locator)),
                                          update + [0] * (len(locator) - len(update)))]
        if 2 * length <= step:
            previous = locator
            length = step + 1 - length
            last_discrepancy = discrepancy
            shift = 1
        else:
            shift += 1
        locator = candidate
    while len(locator) > 1 and locator[-1] == 0:
        locator.pop()
    return locator, length


@dataclass
class HardResult:
    status: int
    path: int
    screened: bool = False
    corrected: int = 0
    word: list = field(default_factory=list)
    syndromes: list = field(default_factory=list)
    locator_degree: int = 0
    linear_complexity: int = 0
    roots: int = 0
    locator_rejected: bool = False
    recheck_failed: bool = False
    escalates: bool = False
    error_positions: list = field(default_factory=list)

    def message(self, k):
        return self.word[:k]


def decode(profile, hard, reliability, screen_threshold):
    """Outcome of the hard decoder in a build without a soft engine.

    ``word`` holds the symbols the data slot receives: the corrected word, or the
    hard decisions when the locator was rejected.
    """
    gf = profile.gf
    n, t, fcr = profile.n, profile.t, profile.fcr
    hard = [int(symbol) for symbol in hard]
    syndrome = syndromes(profile, hard)
    result = HardResult(status=STATUS_OK, path=PATH_HARD, word=list(hard), syndromes=syndrome)
    if not any(syndrome):
        return result

    # The linear complexity can exceed the locator's degree, which rejects the locator.
    locator, length = berlekamp_massey(gf, syndrome)
    degree = len(locator) - 1
    result.locator_degree = degree
    result.linear_complexity = length

    # roots at degrees below n, X = alpha^d
    positions = []
    if length <= t and degree == length:
        for d in range(n):
            if int(gf.poly_eval(locator, int(gf.alpha_pow(-d)))) == 0:
                positions.append(d)
    result.roots = len(positions)
    if length > t or degree != length or len(positions) != degree:
        result.locator_rejected = True
        result.status = STATUS_FAILED
        result.escalates = True
        return result

    # Forney with omega = S(x) locator(x) mod x^(n-k)
    omega = gf.poly_mul(syndrome, locator)[:profile.nk]
    derivative = gf.poly_deriv(locator)
    corrected = list(hard)
    for d in positions:
        x_inv = int(gf.alpha_pow(-d))
        numerator = gf.mul(int(gf.poly_eval(omega, x_inv)), int(gf.alpha_pow(d * (1 - fcr))))
        denominator = int(gf.poly_eval(derivative, x_inv))
        if denominator == 0:
            result.locator_rejected = True
            result.status = STATUS_FAILED
            result.escalates = True
            return result
        value = int(gf.div(int(numerator), denominator))
        stream = n - 1 - d
        corrected[stream] ^= value
        if value:
            result.error_positions.append(stream)
    result.error_positions.sort()
    result.word = corrected
    result.corrected = len(result.error_positions)

    if any(syndromes(profile, corrected)):
        result.recheck_failed = True
        result.status = STATUS_FAILED
        result.escalates = True
        result.corrected = 0
        return result

    reliable = all(int(reliability[s]) >= screen_threshold for s in result.error_positions)
    if result.error_positions and reliable:
        result.screened = True
        result.status = STATUS_FAILED
        result.escalates = True
        result.corrected = 0
    return result
