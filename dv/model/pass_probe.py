"""Inside view of the soft passes of a word: interpolation results and the factorizer's root tree."""

from dataclasses import dataclass, field

import numpy as np

from . import channel
from . import hard as hard_decoder
from . import soft_pass as sp
from .encoder import encode
from .profiles import CompiledProfile, ProfileFields


@dataclass
class Node:
    level: int
    prefix: list
    roots: dict          # root of P(0, z) -> its multiplicity, every root including those not followed
    followed: list


@dataclass
class PassView:
    list_size: int
    element: np.ndarray
    nodes: list
    series: list
    candidates: int

    @property
    def no_roots(self):
        return not self.series

    def through_repeated(self, series):
        """Whether the series' path passes a root of multiplicity 2 or more below the root node."""
        for node in self.nodes:
            if node.level >= 1 and series[:node.level - 1] == node.prefix:
                gamma = series[node.level - 1]
                if gamma in node.followed and node.roots[gamma] >= 2:
                    return True
        return False

    def repeated(self, deepest_first=True):
        """(level, root, multiplicity) of every followed root of multiplicity 2 or more."""
        found = [(node.level, gamma, node.roots[gamma]) for node in self.nodes
                 for gamma in node.followed if node.roots[gamma] >= 2]
        return sorted(found, reverse=deepest_first)


@dataclass
class WordView:
    llrs: np.ndarray
    fields: object
    hard: object
    soft: object
    passes: list = field(default_factory=list)

    @property
    def escalates(self):
        return self.hard.status != hard_decoder.STATUS_OK

    def without_repeated_roots(self):
        """The soft result of a factorizer that drops every branch below a repeated root."""
        original = sp.factor

        def pruned(code, element):
            nodes, series = root_tree(code, element)
            tree = PassView(0, element, nodes, series, 0)
            return [s for s in series if not tree.through_repeated(s)]

        # soft_decode looks the factorizer up in its module at each pass
        sp.factor = pruned
        try:
            return sp.soft_decode(self.llrs, soft_profile(self.fields), self.hard.syndromes)
        finally:
            sp.factor = original

    def repeated_root_decides(self):
        other = self.without_repeated_roots()
        return ((other.status, other.word, other.list_size, other.passes)
                != (self.soft.status, self.soft.word, self.soft.list_size, self.soft.passes))


def multiplicity(gf, coeffs, gamma):
    """Multiplicity of gamma as a root of the polynomial, lowest degree first."""
    coeffs = [int(c) for c in np.trim_zeros(np.asarray(coeffs, dtype=np.int64), "b")]
    count = 0
    while len(coeffs) > 1 and int(gf.poly_eval(coeffs, gamma)) == 0:
        # synthetic division by (z + gamma)
        quotient = [0] * (len(coeffs) - 1)
        carry = 0
        for degree in range(len(coeffs) - 1, 0, -1):
            carry = coeffs[degree] ^ int(gf.mul(carry, gamma))
            quotient[degree - 1] = carry
        coeffs = quotient
        count += 1
    return count


def root_tree(code, element):
    """The factorizer's search over one interpolation result, as soft_pass.factor runs it."""
    gf = code.gf
    depth = code.nk
    nodes = []
    series_found = []

    def descend(poly, level, prefix):
        poly = sp._strip(poly)
        z_poly = poly[:, 0]
        everything = sp._z_roots(gf, z_poly)
        roots = {gamma: multiplicity(gf, z_poly, gamma) for gamma in everything}
        followed = [gamma for gamma in everything if gamma == 0 or level > 0]
        nodes.append(Node(level, prefix, roots, followed))
        for gamma in followed:
            series = prefix + [gamma] if level else prefix
            if level == depth:
                series_found.append(series)
            else:
                descend(sp._shift(gf, poly, gamma), level + 1, series)

    descend(sp._reverse(element), 0, [])
    return nodes, series_found


def soft_profile(fields):
    return {"poly": fields.poly, "fcr": fields.fcr, "n": fields.n, "k": fields.k, "budget": fields.budget,
            "max_list": fields.max_list, "stop_rule": "B" if fields.stop_rule else "A"}


def view(llrs, fields, screen_threshold=0x18):
    """Hard result, soft result and the root tree of every pass the soft pass runs."""
    profile = CompiledProfile(fields)
    hard = hard_decoder.hard_decisions(llrs)
    reliability = hard_decoder.reliabilities(llrs)
    hard_result = hard_decoder.decode(profile, hard, reliability, screen_threshold)
    soft = sp.soft_decode(llrs, soft_profile(fields), hard_result.syndromes)
    out = WordView(np.asarray(llrs), fields, hard_result, soft)

    code = sp.Code(fields.poly, fields.fcr, fields.n, fields.k)
    rel = sp.reliabilities(llrs)
    order = sp.sort_positions(rel)
    enc = sp.reencode(code, rel, order, np.asarray(hard_result.syndromes, dtype=np.int64))
    for entry in soft.trace:
        if entry.reused:
            continue
        assignment = sp.assign(rel, order, fields.k, entry.list_size, entry.budget)
        interp = sp.interpolate(code, rel, order, assignment, enc, entry.list_size)
        element = interp.elements[interp.chosen]
        nodes, series = root_tree(code, element)
        if series != entry.series:
            raise AssertionError("root tree disagrees with the soft pass model's factorizer")
        out.passes.append(PassView(entry.list_size, element, nodes, series, len(entry.candidates)))
    return out


def noisy_word(fields, seed, index, sigma):
    """(codeword, LLRs) of word ``index`` of a fixed-seed stream: BPSK over AWGN at ``sigma``."""
    rng = np.random.default_rng([seed, index])
    profile = CompiledProfile(fields)
    codeword = encode(profile, [int(v) for v in rng.integers(0, 256, fields.k)])
    return codeword, channel.awgn_llrs(codeword, sigma, rng)


def first_of_each(kinds, fields, seed, sigma, limit):
    """First index below ``limit`` of every kind, over the escalating words of a fixed-seed stream."""
    profile = CompiledProfile(fields)
    first = {}
    for index in range(limit):
        codeword, llrs = noisy_word(fields, seed, index, sigma)
        hard = hard_decoder.decode(profile, hard_decoder.hard_decisions(llrs), hard_decoder.reliabilities(llrs), 0x18)
        if hard.status == hard_decoder.STATUS_OK:
            continue
        word_view = view(llrs, fields)
        for name, wanted in kinds.items():
            if name not in first and wanted(codeword, word_view):
                first[name] = index
        if len(first) == len(kinds):
            break
    return first


# Words of the corner-case tests
SEARCH_FIELDS = ProfileFields(poly=0x1D, fcr=1, n=16, k=8, depth=1, budget=200, max_list=4, stop_rule=0)
SEARCH_SEED = 11
SEARCH_SIGMA = 0.55

def repeated_below_root(word):
    return any(level >= 1 for p in word.passes for level, _, _ in p.repeated())


KINDS = {
    "no_series_any_pass": lambda codeword, word: all(p.no_roots for p in word.passes),
    "no_series_first_pass_rescued": lambda codeword, word: (word.passes[0].no_roots
                                                            and word.soft.word == list(codeword)),
    "repeated_root_below_root_node": lambda codeword, word: repeated_below_root(word),
    "repeated_root_decides": lambda codeword, word: repeated_below_root(word) and word.repeated_root_decides(),
}
FIRST = {"no_series_any_pass": 195, "no_series_first_pass_rescued": 8, "repeated_root_below_root_node": 310,
         "repeated_root_decides": 1179}
