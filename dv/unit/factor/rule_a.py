"""Soft decoding of a word on a profile with ERASE_EN, for the selector and engine benches.

Rule A then counts the winner's differences from the hard decisions only at
positions whose LLR sums are not all zero, and compares them with n' - tau',
where n' = n - f and tau' is the smallest integer with tau'^2 > (k - 1) n'
(interface specification, Erasures, Soft path). A pass's winner_distance is
that count, and the corrected count stays over all n positions. With f >= 1
the erasure guard drops a candidate whose count is over n - k - 2 - f, as one
with a nonzero syndrome is dropped (Erasures, Erasure guard, and soft pass,
Candidate rebuild). The decoding itself is the model's, with the guard laid
over its rebuild here."""

import dataclasses

import numpy as np

from model import soft_pass as sp
from unit.factor import factor_env as env


def erased_positions(llr):
    """Stream indices whose eight LLR sums are all zero."""
    llr = np.asarray(llr, dtype=np.int64)
    return np.flatnonzero(~np.any(llr != 0, axis=1))


def informative_distance(llr, word):
    """Differences from the hard decisions over the positions that are not erased."""
    llr = np.asarray(llr, dtype=np.int64)
    informative = np.any(llr != 0, axis=1)
    return int(np.count_nonzero((np.asarray(word) != sp.hard_decisions(llr)) & informative))


def threshold(n, k, erasures):
    """n' - tau' of rule A for f erasures."""
    informative_n = n - erasures
    return informative_n - sp.agreement_threshold(informative_n, k)


def guard_limit(nk, erasures):
    """n - k - 2 - f of the erasure guard, or None for a word without erasures."""
    return nk - 2 - erasures if erasures >= 1 else None


def within_guard(llr, word, nk, erasures):
    limit = guard_limit(nk, erasures)
    return limit is None or informative_distance(llr, word) <= limit


def soft_decode(llr, prof, erase_en=False, erasures=0):
    """The model's soft_decode with the profile's ERASE_EN set as given. The model
    counts f from the all-zero positions, so erasures must agree with the LLRs.
    On a word with erasures a rebuilt word beyond the guard comes back as None,
    which the model drops like a word with a nonzero syndrome. A model that
    applies the guard itself gives the same result."""
    prof = dataclasses.replace(sp.Profile.coerce(prof), erase_en=bool(erase_en))
    if erase_en:
        assert len(erased_positions(llr)) == erasures, "request f differs from the LLRs"
    if not erase_en or erasures == 0:
        return sp.soft_decode(llr, prof)
    rebuild = sp.rebuild
    nk = prof.n - prof.k

    def guarded(code, enc, series):
        word = rebuild(code, enc, series)
        if word is not None and not within_guard(llr, word, nk, erasures):
            return None
        return word

    sp.rebuild = guarded
    try:
        return sp.soft_decode(llr, prof)
    finally:
        sp.rebuild = rebuild


def erased_word(code, rng, erasures, errors):
    """LLRs of a random codeword with erased positions (all sums zero) and weak symbol
    errors elsewhere, so the engine can find the codeword. Returns the LLRs and the codeword."""
    word = env.codeword(code, rng)
    bits = (word[:, None] >> np.arange(8)) & 1
    llr = (1 - 2 * bits) * rng.integers(30, 110, size=bits.shape)
    positions = rng.permutation(code.n)
    for s in positions[erasures:erasures + errors]:
        flip = int(rng.integers(1, 256))
        for b in range(8):
            if flip >> b & 1:
                llr[s, b] = -np.sign(llr[s, b]) * int(rng.integers(1, 12))
    llr[positions[:erasures]] = 0
    return llr.astype(np.int64), word
