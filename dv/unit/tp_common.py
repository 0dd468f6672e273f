"""Helpers shared by the test-pattern unit benches."""

import random

from model import profiles
from model import test_pattern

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


def tp_decode_guarded(profile, sums, eta, screen_threshold):
    """The model's tp_decode under the erasure guard (interface specification,
    Test-pattern fallback, Decoding of a pattern). On a word with f >= 1 a pattern
    whose codeword differs from h in more than n - k - 2 - f positions that are not
    erased gives no codeword. Such a pattern comes back with decoded False and guarded
    True, and keeps its codeword and roots for the benches that check the beats in
    front of the collector. A model that applies the guard itself gives the same
    codewords."""
    decode = test_pattern.decode_pattern

    def guarded(profile, positions, erased, word, syndromes, pattern, sums):
        outcome = decode(profile, positions, erased, word, syndromes, pattern, sums)
        if outcome.guarded and outcome.codeword is None:
            # the model drops a guarded pattern's codeword, which the beat checks still need
            result = test_pattern.hard_decoder.decode(profile, word, positions.reliability, test_pattern.NO_SCREEN,
                                                      erased, erase_max=profile.n, erasure_guard=False)
            outcome.codeword = list(result.word)
        elif outcome.decoded and profile.erase_en and erased:
            marks = set(erased)
            distance = sum(1 for j, (symbol, hard) in enumerate(zip(outcome.codeword, positions.hard))
                           if symbol != hard and j not in marks)
            if distance > profile.nk - 2 - len(erased):
                outcome.decoded = False
                outcome.guarded = True
        return outcome

    test_pattern.decode_pattern = guarded
    try:
        return test_pattern.tp_decode(profile, sums, eta, screen_threshold)
    finally:
        test_pattern.decode_pattern = decode


def beat_decoded(outcome):
    """Whether the pattern stage marks the pattern decoded, before the collector's guard."""
    return outcome.decoded or getattr(outcome, "guarded", False)
