"""Helpers shared by the test-pattern unit benches."""

import random

from model import profiles

RED_CONSTS = 7


def red_constants(poly):
    """x^(8+i) mod p(x) for i < 7, the multipliers' reduction inputs."""
    full = 0x100 | (poly & 0xFF)
    value = poly & 0xFF
    out = []
    for _ in range(RED_CONSTS):
        out.append(value)
        value <<= 1
        if value & 0x100:
            value ^= full
    return out


def pack(values, width=8):
    return sum((int(value) & ((1 << width) - 1)) << (width * index) for index, value in enumerate(values))


def unpack(value, count, width=8):
    mask = (1 << width) - 1
    return [(value >> (width * index)) & mask for index in range(count)]


def code(poly, fcr, n, k, erase_en=0, erase_max=0):
    fields = profiles.ProfileFields(poly=poly & 0xFF, fcr=fcr, n=n, k=k, depth=1,
                                    erase_en=erase_en, erase_max=erase_max)
    return profiles.CompiledProfile(fields)


def label(profile):
    return (f"RS({profile.n},{profile.k}) poly {0x100 | profile.poly:#x} fcr {profile.fcr}"
            f"{' erase_en' if profile.erase_en else ''}")


def seeded(name):
    return random.Random(f"{random.getrandbits(32)}-{name}")
