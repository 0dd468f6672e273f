"""Reference codewords from reedsolo for the top-level tests."""

from functools import lru_cache

import reedsolo


@lru_cache(maxsize=None)
def codec(n, k, poly, fcr):
    return reedsolo.RSCodec(nsym=n - k, nsize=255, fcr=fcr, prim=0x100 | poly, generator=2)


def encode(fields, message):
    return list(codec(fields.n, fields.k, fields.poly, fields.fcr).encode(bytes(message)))


# (poly, fcr, n, k) of the 16 encoder profiles, each with its own field polynomial
ENCODER_SHAPES = [
    (0x1D, 0, 255, 223), (0x2B, 1, 255, 239), (0x2D, 112, 64, 48), (0x4D, 7, 40, 32),
    (0x5F, 200, 3, 1), (0x63, 11, 33, 1), (0x65, 254, 96, 64), (0x69, 0, 24, 22),
    (0x71, 120, 200, 168), (0x87, 5, 255, 253), (0x8D, 33, 17, 1), (0xA9, 1, 50, 18),
    (0xC3, 99, 30, 20), (0xCF, 2, 128, 96), (0xE7, 77, 5, 3), (0xF5, 255, 60, 28),
]
