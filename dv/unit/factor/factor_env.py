"""Words, polynomials and packing shared by the factorizer and selector tests."""

import numpy as np

from model import channel
from model import soft_pass as sp

FIELD_POLYS = (0x11D, 0x12B, 0x165)


def unpack(value, layout):
    """Fields of a packed struct; packed arrays come back with element 0 first."""
    total = sum(width * count for _, width, count in layout)
    out = {}
    position = total
    for name, width, count in layout:
        elements = []
        for _ in range(count):
            position -= width
            elements.append((value >> position) & ((1 << width) - 1))
        out[name] = elements[::-1] if count > 1 else elements[0]
    return out


def pack_array(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def codeword(code, rng):
    """Random codeword as m(x) g(x), symbol s holding the coefficient of x^(n-1-s)."""
    gf = code.gf
    generator = gf.poly_from_roots(gf.alpha_pow(code.fcr + np.arange(code.nk)))
    message = rng.integers(0, 256, size=code.k)
    product = gf.poly_mul(message, generator)
    coeffs = np.zeros(code.n, dtype=np.int64)
    coeffs[:len(product)] = product[:code.n]
    word = coeffs[::-1].copy()
    assert not np.any(code.syndromes(word)), "generated word is not a codeword"
    return word


def noisy_llrs(code, rng, sigma):
    word = codeword(code, rng)
    return np.clip(channel.awgn_llrs(word, sigma, rng) * 2, -128, 127), word


def pass_polynomial(code, llr, list_size, budget):
    """Interpolation output of one pass by the model's earlier steps."""
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    enc = sp.reencode(code, rel, order, code.syndromes(rel.hard))
    assignment = sp.assign(rel, order, code.k, list_size, sp.pass_budget(budget, code.k, list_size))
    interp = sp.interpolate(code, rel, order, assignment, enc, list_size)
    return rel, order, enc, assignment, interp


def bivariate_product(gf, factors, rows):
    """Product of polynomials in z with polynomial coefficients in x, as a
    (rows, 256) element array."""
    out = [np.array([1], dtype=np.int64)]
    for factor in factors:
        grown = [np.zeros(1, dtype=np.int64) for _ in range(len(out) + len(factor) - 1)]
        for i, left in enumerate(out):
            for j, right in enumerate(factor):
                term = gf.poly_mul(left, right)
                size = max(len(grown[i + j]), len(term))
                acc = np.zeros(size, dtype=np.int64)
                acc[:len(grown[i + j])] ^= grown[i + j]
                acc[:len(term)] ^= term
                grown[i + j] = acc
        out = grown
    element = np.zeros((rows, sp.POLY_COEFFS), dtype=np.int64)
    for j, component in enumerate(out):
        assert len(np.trim_zeros(component, "b")) <= sp.POLY_COEFFS, "component too long"
        trimmed = np.trim_zeros(component, "b")
        element[j, :len(trimmed)] = trimmed
    return element


def rational_root(gf, rng, v_poly, low_terms_only=None):
    """Numerator f with deg f < deg v, so f/v is a series in 1/x without a
    polynomial part. low_terms_only keeps all but the lowest coefficients of a
    given numerator, so the two series share a long prefix."""
    degree = len(v_poly) - 1
    if low_terms_only is None:
        return rng.integers(0, 256, size=degree)
    base, low = low_terms_only
    numerator = np.array(base, dtype=np.int64)
    numerator[:low] = rng.integers(0, 256, size=low)
    return numerator


# Testbench inputs, all driven low at reset
INPUTS = ("tb_poly_wr_en", "tb_poly_wr_component", "tb_poly_wr_block", "tb_poly_wr_data",
          "cmd_valid", "cmd_poly", "cmd_nk", "cmd_top_component", "series_ready", "tb_route",
          "tb_series_valid", "tb_series", "tb_reenc_wr_en", "tb_reenc_wr_addr", "tb_reenc_wr_data",
          "tb_llr_wr_en", "tb_llr_wr_addr", "tb_llr_wr_data", "word_valid", "word_poly", "word_n",
          "word_k", "word_nk", "word_roots", "word_max_list", "word_stop_rule_b", "pass_valid",
          "pass_list_size", "pass_reused", "cand_ready", "pass_result_ready", "word_result_ready",
          "dma_ready", "word_ext_en", "word_beta", "ext_ready", "word_erase_en", "word_erasures")


def channel_llrs(code, rng, ebn0_db, errors_low, errors_high):
    """Single-copy LLRs of BPSK over AWGN at the given Eb/N0, as the rescue
    figures use them, drawn until the hard decisions have errors_low to
    errors_high symbol errors."""
    sigma = np.sqrt(1.0 / (2.0 * (code.k / code.n) * 10 ** (ebn0_db / 10)))
    while True:
        word = codeword(code, rng)
        llr = channel.awgn_llrs(word, sigma, rng)
        errors = int(np.count_nonzero(sp.hard_decisions(llr) != word))
        if errors_low <= errors <= errors_high:
            return llr
