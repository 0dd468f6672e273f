"""Checks of the pass probe, and of the words it found for the corner-case tests."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import pass_probe as probe  # noqa: E402
from model import soft_pass as sp  # noqa: E402
from model.gf import field  # noqa: E402


def test_multiplicity_against_products():
    gf = field(0x1D)
    rng = np.random.default_rng(5)
    for _ in range(40):
        roots = {int(r): int(m) for r, m in zip(rng.choice(256, 3, replace=False), rng.integers(1, 5, 3))}
        poly = gf.poly_mul(gf.poly_from_roots([r for r, m in roots.items() for _ in range(m)]),
                           [int(rng.integers(1, 256))])
        for gamma in range(256):
            assert probe.multiplicity(gf, poly, gamma) == roots.get(gamma, 0)


def test_root_tree_agrees_with_factor():
    fields = probe.SEARCH_FIELDS
    for index in range(6):
        _, llrs = probe.noisy_word(fields, probe.SEARCH_SEED, index, probe.SEARCH_SIGMA)
        word = probe.view(llrs, fields)
        code = sp.Code(fields.poly, fields.fcr, fields.n, fields.k)
        for entry in word.passes:
            assert entry.series == sp.factor(code, entry.element)
            top = [node for node in entry.nodes if node.level == fields.n - fields.k]
            assert sum(len(node.followed) for node in top) == len(entry.series)


def test_probe_words_are_the_first_of_their_kind():
    found = probe.first_of_each(probe.KINDS, probe.SEARCH_FIELDS, probe.SEARCH_SEED, probe.SEARCH_SIGMA,
                                max(probe.FIRST.values()) + 1)
    assert found == probe.FIRST

