"""Reference Reed-Solomon errors-and-erasures decoder for the root search and
correction tests.

Field arithmetic uses log tables built here from p(x), and the errata locator
follows the Berlekamp-Massey form of the interface specification (Erasures).
Codewords and the final decode of correctable words come from galois and
reedsolo, so the checks are independent of this file.
"""

import random
import sys

import numpy as np


def _import_without_rewrite(name):
    """Import a module past cocotb's assertion rewriting, which breaks the
    asserts inside galois's JIT-compiled functions."""
    hooks = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
    for hook in hooks:
        sys.meta_path.remove(hook)
    try:
        module = __import__(name)
    finally:
        sys.meta_path[:0] = hooks
    return module


galois = _import_without_rewrite("galois")
reedsolo = _import_without_rewrite("reedsolo")

SYM_W = 8
RED_CONSTS = 7
NK_MAX = 32


class Field:
    """GF(2^8) with p(x) = x^8 + poly and alpha = x."""

    def __init__(self, poly):
        self.poly = poly & 0xFF
        self.exp = [0] * 512
        self.log = [0] * 256
        value = 1
        for power in range(255):
            self.exp[power] = value
            self.log[value] = power
            value <<= 1
            if value & 0x100:
                value ^= 0x100 | self.poly
        if value != 1 or len(set(self.exp[:255])) != 255:
            raise ValueError(f"x is not primitive for poly 0x{poly:x}")
        for power in range(255, 512):
            self.exp[power] = self.exp[power - 255]

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp[self.log[a] + self.log[b]]

    def inv(self, a):
        return self.exp[(255 - self.log[a]) % 255]

    def power(self, exponent):
        return self.exp[exponent % 255]

    def red(self):
        """x^(8+i) mod p(x), i = 0..6."""
        return [self.power(SYM_W + i) for i in range(RED_CONSTS)]

    def poly_eval(self, coefs, x):
        """coefs[i] is the coefficient of x^i."""
        result = 0
        for coef in reversed(coefs):
            result = self.mul(result, x) ^ coef
        return result


class Code:
    """An (n, k) profile over one field, with its galois codec."""

    def __init__(self, poly, fcr, n, k):
        self.gf = Field(poly)
        self.poly = poly & 0xFF
        self.fcr = fcr
        self.n = n
        self.k = k
        self.nk = n - k
        self.t = self.nk // 2
        # galois runs in pure Python here. Its JIT kernels took about ten seconds
        # to compile per field, far longer than the few dozen words a test
        # decodes, and the results are the same.
        galois_field = galois.GF(2**8, irreducible_poly=0x100 | self.poly, primitive_element=2,
                                 compile="python-calculate")
        self.field = galois_field
        # The mother code of length 255 takes shortened words as they are
        self.rs = galois.ReedSolomon(255, 255 - self.nk, field=galois_field, alpha=galois_field(2), c=fcr)

    def profile(self):
        roots = [self.gf.power(self.fcr + i) for i in range(self.nk)]
        roots += [0] * (NK_MAX - len(roots))
        return {
            "poly": self.poly,
            "fcr": self.fcr,
            "n": self.n,
            "k": self.k,
            "nk": self.nk,
            "t": self.t,
            "red": self.gf.red(),
            "alpha_fcr": self.gf.power(self.fcr),
            "alpha_1mfcr": self.gf.power(1 - self.fcr),
            "alpha_top": self.gf.power(self.n - 1),
            "roots": roots,
        }

    def encode(self, message):
        codeword = self.rs.encode(self.field(message))
        return [int(x) for x in np.asarray(codeword)]

    def galois_decode(self, received):
        message, errors = self.rs.decode(self.field(received), errors=True)
        return [int(x) for x in np.asarray(message)], int(errors)

    def reedsolo_decode(self, received, erased):
        """Errors-and-erasures decode by reedsolo; the corrected n symbols or None."""
        reedsolo.init_tables(prim=0x100 | self.poly, generator=2, c_exp=8)
        try:
            message, ecc, _ = reedsolo.rs_correct_msg(bytearray(received), self.nk, fcr=self.fcr,
                                                       generator=2, erase_pos=list(erased))
        except reedsolo.ReedSolomonError:
            return None
        return list(message) + list(ecc)

    def syndromes(self, word):
        """S_i = r(alpha^(fcr+i)), stream index 0 is the highest position."""
        result = []
        for i in range(self.nk):
            root = self.gf.power(self.fcr + i)
            value = 0
            for symbol in word:
                value = self.gf.mul(value, root) ^ symbol
            result.append(value)
        return result


def poly_mul(gf, a, b):
    result = [0] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        for j, y in enumerate(b):
            result[i + j] ^= gf.mul(x, y)
    return result


def errata_solver(code, syndromes, erased):
    """Psi, Omega = S Psi mod x^(n-k) and L, as the specification's
    Berlekamp-Massey started from the erasure locator Gamma."""
    gf = code.gf
    nk = code.nk
    gamma = [1]
    for s in erased:
        gamma = poly_mul(gf, gamma, [1, gf.power(code.n - 1 - s)])
    f = len(erased)
    psi = list(gamma)
    prev = list(gamma)
    length = f

    def syndrome(i):
        return syndromes[i] if 0 <= i < nk else 0

    for r in range(f + 1, nk + 1):
        delta = 0
        for j in range(min(length, len(psi) - 1) + 1):
            delta ^= gf.mul(psi[j], syndrome(r - 1 - j))
        shifted = [0] + prev
        if delta == 0:
            prev = shifted
            continue
        update = [0] * max(len(psi), len(shifted))
        for j, c in enumerate(psi):
            update[j] ^= c
        for j, c in enumerate(shifted):
            update[j] ^= gf.mul(delta, c)
        if 2 * length <= r - 1 + f:
            inverse = gf.inv(delta)
            prev = [gf.mul(c, inverse) for c in psi]
            length = r - length + f
        else:
            prev = shifted
        psi = update
    omega = [0] * nk
    for i, s in enumerate(syndromes[:nk]):
        for j, c in enumerate(psi):
            if i + j < nk:
                omega[i + j] ^= gf.mul(s, c)
    while len(psi) > 1 and psi[-1] == 0:
        psi.pop()
    return psi, omega, length


def solver_outputs(code, syndromes, erased=(), scale=1):
    """What the solver hands over: Psi (33 terms) and Omega (32) scaled by one
    nonzero factor, and L. Terms past 32 of a locator with more than 32
    erasures are dropped, as the unit then only looks at f."""
    gf = code.gf
    psi, omega, length = errata_solver(code, syndromes, sorted(erased))
    psi_out = [gf.mul(scale, c) for c in psi[: NK_MAX + 1]]
    psi_out += [0] * (NK_MAX + 1 - len(psi_out))
    omega_out = [gf.mul(scale, c) for c in omega[:NK_MAX]] + [0] * (NK_MAX - len(omega))
    return psi_out, omega_out, length


def reference_decode(code, psi, omega, length, erasures=0, erase_en=False, erase_max=0):
    """Locator acceptance, roots and Forney values on the solver's outputs.

    Returns (accepted, {stream index: value}), with accepted covering the
    erasure limit, 2L - f <= n - k, the erasure guard (L <= n - k - 2 when
    f >= 1), deg Psi = L and a root count of L.
    """
    gf = code.gf
    n = code.n
    degree = max((j for j, c in enumerate(psi) if c), default=-1)
    if erase_en and erasures > erase_max:
        return False, {}
    if degree != length or 2 * length - erasures > code.nk:
        return False, {}
    if erasures >= 1 and length > code.nk - 2:
        return False, {}
    derivative = [psi[j] if j % 2 == 1 else 0 for j in range(1, len(psi))]
    values = {}
    for index in range(n):
        point = gf.power(n - 1 - index)
        point_inv = gf.inv(point)
        if gf.poly_eval(psi, point_inv) != 0:
            continue
        denominator = gf.poly_eval(derivative, point_inv)
        numerator = gf.mul(gf.power((1 - code.fcr) * (n - 1 - index)), gf.poly_eval(omega, point_inv))
        values[index] = gf.mul(numerator, gf.inv(denominator)) if denominator else 0
    if len(values) != length:
        return False, {}
    return True, values


def llrs_for(symbol, magnitudes):
    """Bit LLRs with the signs of symbol from magnitudes 1..128; a positive
    LLR stops at 127, so only a 1 bit can reach the reliability 128."""
    values = []
    for b in range(SYM_W):
        magnitude = magnitudes[b]
        values.append(-magnitude if (symbol >> b) & 1 else min(magnitude, 127))
    return values


def reliability(llrs):
    return min(abs(value) for value in llrs)


def random_magnitudes(rng, low, high):
    return [rng.randint(low, high) for _ in range(SYM_W)]


def pack(values, width):
    result = 0
    for i, value in enumerate(values):
        result |= (value & ((1 << width) - 1)) << (width * i)
    return result


def random_errors(rng, code, count):
    positions = rng.sample(range(code.n), count)
    return {p: rng.randint(1, 255) for p in positions}


def make_rng(seed):
    return random.Random(seed)
