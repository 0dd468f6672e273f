"""GF(2^8) arithmetic on plain integers and NumPy arrays."""

from functools import lru_cache

import numpy as np

ORDER = 256
NONZERO = 255


def full_poly(poly):
    """Accept the low byte (0x1D) or the full polynomial (0x11D)."""
    poly = int(poly)
    if poly < 0x100:
        poly |= 0x100
    if not 0x100 <= poly < 0x200:
        raise ValueError(f"field polynomial 0x{poly:x} is not of degree 8")
    return poly


class Field:
    """One GF(2^8) with alpha = x, built from a primitive polynomial of degree 8."""

    def __init__(self, poly):
        self.poly = full_poly(poly)

        # Powers of x by shift and reduce, without galois, whose compiled kernels
        # take seconds in every process and for every new polynomial. The
        # polynomial is primitive exactly when x reaches all 255 nonzero elements.
        powers = []
        value = 1
        for _ in range(NONZERO):
            powers.append(value)
            value <<= 1
            if value & 0x100:
                value ^= self.poly
        if value != 1 or len(set(powers)) != NONZERO:
            raise ValueError(f"field polynomial 0x{self.poly:x} is not primitive")
        self.exp = np.zeros(2 * NONZERO, dtype=np.int64)
        self.exp[:NONZERO] = powers
        self.exp[NONZERO:] = self.exp[:NONZERO]
        self.log = np.full(ORDER, -1, dtype=np.int64)
        self.log[self.exp[:NONZERO]] = np.arange(NONZERO)

        # full product table keeps the hot loops in NumPy
        logs = self.log[1:]
        self.mul_table = np.zeros((ORDER, ORDER), dtype=np.int64)
        self.mul_table[1:, 1:] = self.exp[(logs[:, None] + logs[None, :]) % NONZERO]
        self.inv_table = np.zeros(ORDER, dtype=np.int64)
        self.inv_table[1:] = self.exp[(-logs) % NONZERO]

    # scalars and arrays alike
    def mul(self, a, b):
        return self.mul_table[a, b]

    def inv(self, a):
        if np.any(np.asarray(a) == 0):
            raise ZeroDivisionError("inverse of zero in GF(2^8)")
        return self.inv_table[a]

    def div(self, a, b):
        return self.mul_table[a, self.inv(b)]

    def alpha_pow(self, e):
        return self.exp[np.asarray(e) % NONZERO]

    def pow(self, a, e):
        if e == 0:
            return 1
        if a == 0:
            return 0
        return int(self.exp[(int(self.log[a]) * e) % NONZERO])

    # polynomials as coefficient arrays, index = degree
    def poly_eval(self, coeffs, x):
        """Evaluate at a scalar or an array of points by Horner's rule."""
        x = np.asarray(x, dtype=np.int64)
        acc = np.zeros_like(x)
        for c in reversed(list(np.asarray(coeffs, dtype=np.int64))):
            acc = self.mul_table[acc, x] ^ c
        return acc

    def poly_mul(self, a, b):
        a = np.asarray(a, dtype=np.int64)
        b = np.asarray(b, dtype=np.int64)
        out = np.zeros(len(a) + len(b) - 1, dtype=np.int64)
        for i, c in enumerate(a):
            if c:
                out[i:i + len(b)] ^= self.mul_table[c, b]
        return out

    def poly_from_roots(self, roots):
        """prod (x - r), lowest degree first."""
        out = np.array([1], dtype=np.int64)
        for r in roots:
            out = self.poly_mul(out, [int(r), 1])
        return out

    def poly_deriv(self, coeffs):
        coeffs = np.asarray(coeffs, dtype=np.int64)
        out = coeffs[1:].copy()
        out[1::2] = 0
        return out


@lru_cache(maxsize=None)
def field(poly):
    return Field(full_poly(poly))


def binom_odd(a, r):
    """C(a, r) mod 2 by Lucas' theorem."""
    return (r & ~a) == 0 and r <= a
