"""Reference for the solver tests: fields and codewords from galois, a textbook
Berlekamp-Massey with inverses, and the Forney check of an evaluator."""

import importlib
import random
import sys
from functools import lru_cache

import numpy as np


def import_without_rewriting(name):
    """cocotb has pytest rewrite the asserts of every *.py file it imports, and
    the rewritten asserts break galois's numba kernels, so we import galois
    with the rewriting hook taken off the import path."""
    hooks = [finder for finder in sys.meta_path if type(finder).__name__ == "AssertionRewritingHook"]
    for hook in hooks:
        sys.meta_path.remove(hook)
    try:
        return importlib.import_module(name)
    finally:
        sys.meta_path[0:0] = hooks


galois = import_without_rewriting("galois")

SYM_W = 8
NK_MAX = 32
T_MAX = 16
RED_CONSTS = 7
NK_W = 6

EXHAUSTIVE_POLYS = [0x11D, 0x12B, 0x163, 0x187, 0x1F5]
PRIMITIVE_POLYS = [int(p) for p in galois.primitive_polys(2, SYM_W)]


@lru_cache(maxsize=None)
def field(poly):
    # Pure Python arithmetic: numba's compile time, over ten seconds per
    # field, would dominate these tests
    return galois.GF(2**SYM_W, irreducible_poly=poly, primitive_element=2,
                     compile="python-calculate")


@lru_cache(maxsize=None)
def red_constants(poly):
    """x^(8+i) mod p(x), i < 7, as galois computes them."""
    p = galois.Poly.Int(poly)
    return tuple(int(galois.Poly.Degrees([SYM_W + i]) % p) for i in range(RED_CONSTS))


def pack(values, width=SYM_W):
    return sum(int(v) << (width * i) for i, v in enumerate(values))


def unpack(value, count, width=SYM_W):
    mask = (1 << width) - 1
    return [(value >> (width * i)) & mask for i in range(count)]


class Tables:
    """Log and antilog tables of one field, taken from galois."""

    def __init__(self, poly):
        gf = field(poly)
        self.exp = [int(v) for v in gf(2) ** np.arange(255)]
        self.log = [0] * 256
        for power, value in enumerate(self.exp):
            self.log[value] = power

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp[(self.log[a] + self.log[b]) % 255]

    def inv(self, a):
        assert a != 0
        return self.exp[(-self.log[a]) % 255]

    def pow_alpha(self, e):
        return self.exp[e % 255]

    def poly_eval(self, coefs, x):
        """coefs in ascending order"""
        acc = 0
        for c in reversed(coefs):
            acc = self.mul(acc, x) ^ c
        return acc

    def poly_mul(self, a, b):
        out = [0] * (len(a) + len(b) - 1)
        for i, ai in enumerate(a):
            if ai:
                for j, bj in enumerate(b):
                    out[i + j] ^= self.mul(ai, bj)
        return out


@lru_cache(maxsize=None)
def tables(poly):
    return Tables(poly)


@lru_cache(maxsize=None)
def rs_code(poly, nk, fcr):
    """Full-length code; shorter words are encoded as shortened codewords."""
    return galois.ReedSolomon(255, 255 - nk, field=field(poly), c=fcr)


def codeword(poly, n, nk, fcr, rng):
    code = rs_code(poly, nk, fcr)
    gf = field(poly)
    message = gf([rng.randrange(256) for _ in range(n - nk)])
    word = [int(v) for v in code.encode(message)]
    assert len(word) == n
    return word


def syndromes(poly, word, fcr, nk):
    """S_i = r(alpha^(fcr+i)), word[0] being the coefficient of x^(n-1)."""
    gf = field(poly)
    points = gf(2) ** (fcr + np.arange(nk))
    values = galois.Poly(gf(word))(points)
    return [int(v) for v in values] + [0] * (NK_MAX - nk)


def error_syndromes(poly, n, fcr, nk, errors):
    """Syndromes of an error pattern {stream index: value} alone, which are those
    of any codeword plus the errors."""
    tab = tables(poly)
    out = [0] * NK_MAX
    for pos, value in errors.items():
        log_x = n - 1 - pos
        for i in range(nk):
            out[i] ^= tab.mul(value, tab.pow_alpha(log_x * (fcr + i)))
    return out


def random_errors(n, count, rng):
    positions = rng.sample(range(n), count)
    return {pos: rng.randrange(1, 256) for pos in positions}


def plant_errors(word, count, rng):
    """Returns the received word and {stream index: error value}."""
    errors = random_errors(len(word), count, rng)
    received = list(word)
    for pos, value in errors.items():
        received[pos] ^= value
    return received, errors


def berlekamp_massey(poly, seq):
    """Connection polynomial (ascending, Lambda_0 = 1) and linear complexity."""
    tab = tables(poly)
    conn = [1]
    prev = [1]
    length = 0
    shift = 1
    prev_disc = 1
    for step, value in enumerate(seq):
        disc = value
        for i in range(1, length + 1):
            if i < len(conn):
                disc ^= tab.mul(conn[i], seq[step - i])
        if disc == 0:
            shift += 1
            continue
        scale = tab.mul(disc, tab.inv(prev_disc))
        update = [0] * shift + [tab.mul(scale, c) for c in prev]
        new = [0] * max(len(conn), len(update))
        for i, c in enumerate(conn):
            new[i] ^= c
        for i, c in enumerate(update):
            new[i] ^= c
        if 2 * length <= step:
            prev = conn
            length = step + 1 - length
            prev_disc = disc
            shift = 1
        else:
            shift += 1
        conn = new
    while len(conn) > 1 and conn[-1] == 0:
        conn.pop()
    return conn, length


def locator_from_positions(poly, n, positions):
    """prod(1 - X_j x), X_j = alpha^(n-1-index), ascending coefficients."""
    tab = tables(poly)
    loc = [1]
    for pos in positions:
        loc = tab.poly_mul(loc, [1, tab.pow_alpha(n - 1 - pos)])
    return loc


def normalize(poly, coefs):
    tab = tables(poly)
    assert coefs[0] != 0, "Lambda_0 is zero"
    scale = tab.inv(coefs[0])
    out = [tab.mul(scale, c) for c in coefs]
    while len(out) > 1 and out[-1] == 0:
        out.pop()
    return out


def evaluator(poly, synd, loc, nk):
    """S(x) Lambda(x) mod x^nk"""
    prod = tables(poly).poly_mul(synd[:nk], loc)
    return (prod + [0] * nk)[:nk]


def forney(poly, loc, omega, fcr, n, pos):
    """e = X^(1-fcr) Omega(X^-1) / Lambda'(X^-1) for the error at stream index pos."""
    tab = tables(poly)
    x = tab.pow_alpha(n - 1 - pos)
    x_inv = tab.inv(x)
    derivative = [loc[i] if i % 2 == 1 else 0 for i in range(1, len(loc))]
    den = tab.poly_eval(derivative, x_inv)
    if den == 0:
        return None
    num = tab.mul(tab.pow_alpha((1 - fcr) * tab.log[x]), tab.poly_eval(omega, x_inv))
    return tab.mul(num, tab.inv(den))


def random_profile(rng, polys=EXHAUSTIVE_POLYS, nk=None, n=None):
    poly = rng.choice(polys)
    fcr = rng.choice([0, 1, 120, rng.randrange(256)])
    if nk is None:
        most = NK_MAX // 2 if n is None else min(NK_MAX // 2, (n - 1) // 2)
        nk = 2 * rng.randint(1, most)
    if n is None:
        n = 255 if rng.random() < 0.3 else rng.randint(nk + 1, 255)
    return poly, fcr, nk, n


def seeded_rng(seed_text):
    return random.Random(f"{random.getrandbits(32)}-{seed_text}")


# Errors and erasures

reedsolo = import_without_rewriting("reedsolo")

ERASE_POINTS = 32
ERASE_CNT_W = 8


def erasure_points(poly, n, positions):
    """X_s = alpha^(n-1-s) of the erased stream indices, in the order given."""
    tab = tables(poly)
    return [tab.pow_alpha(n - 1 - pos) for pos in positions]


def pack_erasures(count, points):
    """erasures_t: the count above the first 32 points, zeros past them."""
    shown = list(points[:ERASE_POINTS]) + [0] * (ERASE_POINTS - min(len(points), ERASE_POINTS))
    return (count << (SYM_W * ERASE_POINTS)) | pack(shown)


def errata_solver(poly, synd, nk, points):
    """Berlekamp-Massey started from the erasure locator, as the interface
    specification writes it, with true inverses. Returns Psi (ascending,
    trailing zeros dropped) and L."""
    tab = tables(poly)
    f = len(points)
    gamma = [1]
    for x in points:
        gamma = tab.poly_mul(gamma, [1, x])
    psi = list(gamma)
    prev = list(gamma)
    length = f

    def s(i):
        return synd[i] if 0 <= i < nk else 0

    for r in range(f + 1, nk + 1):
        disc = 0
        for j in range(min(length, len(psi) - 1) + 1):
            disc ^= tab.mul(psi[j], s(r - 1 - j))
        shifted = [0] + prev
        if disc == 0:
            prev = shifted
            continue
        new = [0] * max(len(psi), len(shifted))
        for i, c in enumerate(psi):
            new[i] ^= c
        for i, c in enumerate(shifted):
            new[i] ^= tab.mul(disc, c)
        if 2 * length <= r - 1 + f:
            scale = tab.inv(disc)
            prev = [tab.mul(scale, c) for c in psi]
            length = r - length + f
        else:
            prev = shifted
        psi = new
    while len(psi) > 1 and psi[-1] == 0:
        psi.pop()
    return psi, length


def scale_by(poly, coefs, factor):
    tab = tables(poly)
    return [tab.mul(factor, c) for c in coefs]


def chien_roots(poly, n, psi):
    """Stream indices s < n with Psi(X_s^-1) = 0."""
    tab = tables(poly)
    return [pos for pos in range(n) if tab.poly_eval(psi, tab.inv(tab.pow_alpha(n - 1 - pos))) == 0]


def errata_correct(poly, n, fcr, psi, omega, received):
    """Corrected word from Psi and Omega by the specification's Forney
    formula, or None when a root has no value."""
    word = list(received)
    for pos in chien_roots(poly, n, psi):
        value = forney(poly, psi, omega, fcr, n, pos)
        if value is None:
            return None
        word[pos] ^= value
    return word


def reedsolo_decode(poly, fcr, nk, received, erased):
    """reedsolo's errors-and-erasures decoder on the same received word, or
    None when it gives up."""
    reedsolo.init_tables(prim=poly, generator=2, c_exp=SYM_W)
    try:
        message, parity, _ = reedsolo.rs_correct_msg(
            bytearray(received), nk, fcr=fcr, generator=2, erase_pos=list(erased))
    except reedsolo.ReedSolomonError:
        return None
    return list(message) + list(parity)


@lru_cache(maxsize=None)
def generator_poly(poly, nk, fcr):
    """prod(x - alpha^(fcr+i)), i < nk, from galois, ascending coefficients."""
    gf = field(poly)
    roots = galois.Poly.Roots(gf(2) ** (fcr + np.arange(nk)))
    return tuple(int(c) for c in reversed(roots.coeffs))


def product_codeword(poly, n, nk, fcr, rng):
    """m(x) g(x) for a random m of degree below n - nk, highest coefficient
    first like codeword(). Much faster than galois's encoder, which would
    dominate the erasure tests."""
    message = [rng.randrange(256) for _ in range(n - nk)]
    product = tables(poly).poly_mul(message, list(generator_poly(poly, nk, fcr)))
    return list(reversed((product + [0] * n)[:n]))


def table_syndromes(poly, word, fcr, nk):
    """S_i = r(alpha^(fcr+i)) by Horner's rule over the log tables."""
    tab = tables(poly)
    out = [0] * NK_MAX
    for i in range(nk):
        point = tab.pow_alpha(fcr + i)
        acc = 0
        for symbol in word:
            acc = tab.mul(acc, point) ^ symbol
        out[i] = acc
    return out
