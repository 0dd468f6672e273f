"""GF(2^8) tables built directly from the field polynomial (galois takes seconds per field)."""

from functools import lru_cache

import numpy as np

NONZERO = 255


class Field:
    def __init__(self, poly):
        full = 0x100 | (poly & 0xFF)
        self.poly = full
        self.exp = np.zeros(2 * NONZERO, dtype=np.int64)
        self.log = np.full(256, -1, dtype=np.int64)
        value = 1
        for power in range(NONZERO):
            self.exp[power] = value
            self.log[value] = power
            value <<= 1
            if value & 0x100:
                value ^= full
        if value != 1 or (self.log[1:] < 0).any():
            raise ValueError(f"field polynomial {full:#x} is not primitive")
        self.exp[NONZERO:] = self.exp[:NONZERO]
        logs = self.log[1:]
        self.mul_table = np.zeros((256, 256), dtype=np.int64)
        self.mul_table[1:, 1:] = self.exp[(logs[:, None] + logs[None, :]) % NONZERO]
        self.inv_table = np.zeros(256, dtype=np.int64)
        self.inv_table[1:] = self.exp[(-logs) % NONZERO]

    def mul(self, a, b):
        return self.mul_table[a, b]

    def div(self, a, b):
        if b == 0:
            raise ZeroDivisionError("division by zero in GF(2^8)")
        return self.mul_table[a, self.inv_table[b]]

    def alpha_pow(self, e):
        return self.exp[np.asarray(e) % NONZERO]

    def poly_eval(self, coefficients, x):
        """Horner's rule, coefficients lowest degree first."""
        acc = 0
        for c in reversed([int(v) for v in coefficients]):
            acc = int(self.mul_table[acc, x]) ^ c
        return acc

    def poly_mul(self, a, b):
        out = np.zeros(len(a) + len(b) - 1, dtype=np.int64)
        b = np.asarray(b, dtype=np.int64)
        for i, c in enumerate(a):
            if c:
                out[i:i + len(b)] ^= self.mul_table[int(c), b]
        return out

    def poly_from_roots(self, roots):
        out = np.array([1], dtype=np.int64)
        for r in roots:
            out = self.poly_mul(out, [int(r), 1])
        return out

    def poly_deriv(self, coefficients):
        out = np.asarray(coefficients, dtype=np.int64)[1:].copy()
        out[1::2] = 0
        return out


@lru_cache(maxsize=None)
def field(poly):
    return Field(poly)
