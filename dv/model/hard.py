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


def erasure_locator(profile, erased):
    """Gamma(x) = prod (1 - X_s x) over the erased stream indices s, X_s = alpha^(n-1-s), lowest degree first."""
    gf = profile.gf
    gamma = [1]
    for s in erased:
        point = int(gf.alpha_pow(profile.n - 1 - s))
        gamma = [int(c) for c in gf.poly_mul(gamma, [1, point])]
    return gamma


def errata_berlekamp_massey(gf, syndrome, gamma):
    """Berlekamp-Massey started from the erasure locator, step for step as the specification writes it.

    Returns Psi lowest degree first (trailing zeros kept off) and its length L.
    """
    nk = len(syndrome)
    f = len(gamma) - 1
    psi = list(gamma)
    b = list(gamma)
    length = f
    for r in range(f + 1, nk + 1):
        delta = 0
        for j in range(length + 1):
            if j < len(psi) and r - 1 - j >= 0:
                delta ^= int(gf.mul(psi[j], syndrome[r - 1 - j]))
        shifted = [0] + b
        if delta == 0:
            b = shifted
            continue
        size = max(len(psi), len(shifted))
        update = [(psi[i] if i < len(psi) else 0) ^ (int(gf.mul(delta, shifted[i])) if i < len(shifted) else 0)
                  for i in range(size)]
        if 2 * length <= r - 1 + f:
            inverse = int(gf.div(1, delta))
            b = [int(gf.mul(c, inverse)) for c in psi]
            length = r - length + f
        else:
            b = shifted
        psi = update
    while len(psi) > 1 and psi[-1] == 0:
        psi.pop()
    while len(b) > 1 and b[-1] == 0:
        b.pop()
    return psi, length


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
    # erasures: stream indices, f, and the limit that stops decoding
    erased: list = field(default_factory=list)
    erasures: int = 0
    erase_limit: bool = False
    # f = n - k - 2 and not final OK: FAILED on the hard path, never escalated
    guard_stop: bool = False
    locator: list = field(default_factory=list)

    @property
    def escalation(self):
        """The word leaves the hard path for an engine or the fallback (when its profile has one)."""
        return self.status != STATUS_OK and not self.erase_limit and not self.guard_stop

    def message(self, k):
        return self.word[:k]


def erased_positions(llrs, erase_en):
    """Stream indices whose eight LLR sums are all 0, on a profile with ERASE_EN; none otherwise."""
    if not erase_en:
        return []
    llrs = np.asarray(llrs, dtype=np.int64).reshape(-1, 8)
    return [int(s) for s in np.flatnonzero(~llrs.any(axis=1))]


def decode(profile, hard, reliability, screen_threshold, erased=(), erase_max=None, erasure_guard=True):
    """Outcome of the hard decoder: errors and erasures, as the specification's algorithm.

    ``erased`` lists the erased stream indices (empty without ERASE_EN) and
    ``erase_max`` the snapshot's limit (None takes the profile's, or no limit
    without ERASE_EN). ``word`` holds the symbols the data slot receives: the
    corrected word, or the hard decisions when the locator was rejected.
    ``erasure_guard`` False leaves out the erasure guard (L <= n - k - 2 at
    f >= 1, and no escalation at f = n - k - 2), for the fallback's patterns
    and for the release-rule study.
    """
    result = _decode(profile, hard, reliability, screen_threshold, erased, erase_max, erasure_guard)
    nk = profile.nk
    if (erasure_guard and 1 <= result.erasures == nk - 2 and result.status != STATUS_OK
            and not result.erase_limit):
        result.guard_stop = True
        result.escalates = False
    return result


def _decode(profile, hard, reliability, screen_threshold, erased, erase_max, erasure_guard):
    gf = profile.gf
    n, fcr, nk = profile.n, profile.fcr, profile.nk
    hard = [int(symbol) for symbol in hard]
    erased = sorted(int(s) for s in erased)
    f = len(erased)
    if erase_max is None:
        erase_max = getattr(profile, "erase_max", 0) if getattr(profile, "erase_en", 0) else n
    syndrome = syndromes(profile, hard)
    result = HardResult(status=STATUS_OK, path=PATH_HARD, word=list(hard), syndromes=syndrome, erased=erased,
                        erasures=f)

    # Over the limit the locator is rejected whatever the syndromes, and the word never escalates
    if f > erase_max:
        result.erase_limit = True
        result.locator_rejected = True
        result.status = STATUS_FAILED
        return result
    if not any(syndrome):
        return result

    psi, length = errata_berlekamp_massey(gf, syndrome, erasure_locator(profile, erased))
    degree = len(psi) - 1
    result.locator = psi
    result.locator_degree = degree
    result.linear_complexity = length
    accepted = degree == length and 2 * length - f <= nk
    if erasure_guard and f >= 1 and length > nk - 2:
        accepted = False

    # roots at stream indices below n, X_s = alpha^(n-1-s)
    positions = []
    if accepted:
        for s in range(n):
            if int(gf.poly_eval(psi, int(gf.alpha_pow(-(n - 1 - s))))) == 0:
                positions.append(s)
    result.roots = len(positions)
    if not accepted or len(positions) != length:
        result.locator_rejected = True
        result.status = STATUS_FAILED
        result.escalates = True
        return result

    # Forney with Omega = S(x) Psi(x) mod x^(n-k)
    omega = gf.poly_mul(syndrome, psi)[:nk]
    derivative = gf.poly_deriv(psi)
    corrected = list(hard)
    for s in positions:
        exponent = n - 1 - s
        x_inv = int(gf.alpha_pow(-exponent))
        numerator = gf.mul(int(gf.poly_eval(omega, x_inv)), int(gf.alpha_pow(exponent * (1 - fcr))))
        denominator = int(gf.poly_eval(derivative, x_inv))
        if denominator == 0:
            result.locator_rejected = True
            result.status = STATUS_FAILED
            result.escalates = True
            return result
        value = int(gf.div(int(numerator), denominator))
        corrected[s] ^= value
        if value:
            result.error_positions.append(s)
    result.word = corrected
    result.corrected = len(result.error_positions)

    if any(syndromes(profile, corrected)):
        result.recheck_failed = True
        result.status = STATUS_FAILED
        result.escalates = True
        result.corrected = 0
        return result

    # the screen looks at corrections outside erased positions only
    erased_set = set(erased)
    watched = [s for s in result.error_positions if s not in erased_set]
    if watched and all(int(reliability[s]) >= screen_threshold for s in watched):
        result.screened = True
        result.status = STATUS_FAILED
        result.escalates = True
        result.corrected = 0
    return result
