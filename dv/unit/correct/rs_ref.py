"""Reference Reed-Solomon hard decoder for the root search and correction tests.

Field arithmetic uses log tables built here from p(x); codewords and the final
decode of correctable words come from galois, so the two are independent.
"""

import random
import sys

import numpy as np


def _import_galois():
    """Import galois past cocotb's assertion rewriting, which breaks the
    asserts inside galois's JIT-compiled functions."""
    hooks = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
    for hook in hooks:
        sys.meta_path.remove(hook)
    try:
        import galois  # noqa: PLC0415
    finally:
        sys.meta_path[:0] = hooks
    return galois


galois = _import_galois()

SYM_W = 8
RED_CONSTS = 7
T_MAX = 16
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
        galois_field = galois.GF(2**8, irreducible_poly=0x100 | self.poly, primitive_element=2)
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
            "roots": roots,
        }

    def encode(self, message):
        codeword = self.rs.encode(self.field(message))
        return [int(x) for x in np.asarray(codeword)]

    def galois_decode(self, received):
        message, errors = self.rs.decode(self.field(received), errors=True)
        return [int(x) for x in np.asarray(message)], int(errors)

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


def berlekamp_massey(gf, syndromes):
    """Return (Lambda coefficients, L) with Lambda(0) = 1."""
    lam = [1]
    prev = [1]
    length = 0
    shift = 1
    prev_disc = 1
    for r, _ in enumerate(syndromes):
        disc = syndromes[r]
        for i in range(1, length + 1):
            if i < len(lam):
                disc ^= gf.mul(lam[i], syndromes[r - i])
        if disc == 0:
            shift += 1
            continue
        scale = gf.mul(disc, gf.inv(prev_disc))
        update = [0] * shift + [gf.mul(scale, c) for c in prev]
        new = [0] * max(len(lam), len(update))
        for i, c in enumerate(lam):
            new[i] ^= c
        for i, c in enumerate(update):
            new[i] ^= c
        if 2 * length <= r:
            prev = lam
            length = r + 1 - length
            prev_disc = disc
            shift = 1
        else:
            shift += 1
        lam = new
    while len(lam) > 1 and lam[-1] == 0:
        lam.pop()
    return lam, length


def solver_outputs(code, syndromes, scale=1):
    """What the solver hands over: scaled Lambda (17), Omega (16), L."""
    gf = code.gf
    lam, length = berlekamp_massey(gf, syndromes)
    omega = [0] * code.nk
    for i, s in enumerate(syndromes):
        for j, c in enumerate(lam):
            if i + j < code.nk:
                omega[i + j] ^= gf.mul(s, c)
    lam_out = [gf.mul(scale, c) for c in lam[: T_MAX + 1]] + [0] * (T_MAX + 1 - min(len(lam), T_MAX + 1))
    omega_out = [gf.mul(scale, c) for c in omega[:T_MAX]] + [0] * (T_MAX - min(len(omega), T_MAX))
    return lam_out, omega_out, length


def reference_decode(code, lam, omega, length):
    """Locator check, Chien search and Forney on the solver's outputs.

    Returns (accepted, {stream index: error value}).
    """
    gf = code.gf
    n = code.n
    degree = max((j for j, c in enumerate(lam) if c), default=-1)
    if length > code.t or degree != length:
        return False, {}
    errors = {}
    for position in range(n):
        x_inv = gf.power(-position)
        if gf.poly_eval(lam, x_inv) != 0:
            continue
        x = gf.power(position)
        derivative = [lam[j] if j % 2 == 1 else 0 for j in range(1, len(lam))]
        denominator = gf.poly_eval(derivative, x_inv)
        numerator = gf.mul(gf.power((1 - code.fcr) * position), gf.poly_eval(omega, x_inv))
        value = gf.mul(numerator, gf.inv(denominator)) if denominator else 0
        errors[n - 1 - position] = value
    if len(errors) != length:
        return False, {}
    return True, errors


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
