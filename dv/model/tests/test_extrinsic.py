"""Extrinsic values and layout against hand-worked cases of the specification."""

import numpy as np
import pytest

from model import extrinsic as ext
from model import soft_pass as sp


def one_bit(llr_b, d_bit, competitor_gap, beta, bit=3):
    """One position, a competitor (if gap is not None) that flips only the given bit."""
    llr8 = [1] * 8
    llr8[bit] = llr_b
    d_sym = d_bit << bit
    syms = [d_sym]
    valid = [1]
    metrics = [1000]
    if competitor_gap is not None:
        syms.append(d_sym ^ (1 << bit))
        valid.append(1)
        metrics.append(1000 + competitor_gap)
    return ext.extrinsic_symbol(llr8, syms, valid, metrics, 0, beta)[bit]


# examples of the specification text

def test_hard_final_beta16():
    assert one_bit(31, 0, None, 16) == 16


def test_competitor_300_saturates():
    assert one_bit(100, 0, 300, 16) == 127


def test_tie_gives_minus_lambda():
    assert one_bit(-128, 0, 0, 16) == 127
    assert one_bit(-128, 1, 0, 16) == 127
    assert one_bit(127, 0, 0, 16) == -127
    assert one_bit(127, 1, 0, 16) == -127
    assert one_bit(-40, 1, 0, 16) == 40
    assert one_bit(0, 0, 0, 16) == 0


def test_beta_zero_and_max():
    for d_bit in (0, 1):
        for llr in (-128, -3, 0, 3, 127):
            assert one_bit(llr, d_bit, None, 0) == 0
            assert one_bit(llr, d_bit, None, 127) == (127 if d_bit == 0 else -127)
            assert one_bit(llr, d_bit, None, 1) == (1 if d_bit == 0 else -1)
            assert one_bit(llr, d_bit, None, 64) == (64 if d_bit == 0 else -64)


# saturation and exact arithmetic

@pytest.mark.parametrize("llr_b,d_bit,gap,expected", [
    (5, 0, 20, 15),
    (-5, 0, 20, 25),
    (5, 1, 20, -25),
    (-5, 1, 20, -15),
    (100, 0, 227, 127),
    (100, 0, 226, 126),
    (-100, 1, 27, 73),
    (-100, 1, 227, -127),
    (100, 1, 27, -127),
    (127, 0, 254, 127),
    (127, 0, 0, -127),
    (-128, 0, 0, 127),
    (-128, 0, 5, 127),
    (-128, 1, 0, 127),
    (-128, 1, 127, 1),
    (-128, 1, 129, -1),
    (-128, 1, 255, -127),
    (-128, 1, 256, -127),
    (127, 1, 0, -127),
    (0, 1, 127, -127),
    (0, 1, 128, -127),
    (0, 0, 127, 127),
    (0, 0, 1, 1),
    (10, 0, (1 << 18) - 1 - 1000, 127),
    (-128, 1, (1 << 18) - 1 - 1000, -127),
])
def test_competitor_arithmetic(llr_b, d_bit, gap, expected):
    assert one_bit(llr_b, d_bit, gap, 16) == expected


def test_never_minus_128():
    for llr in range(-128, 128):
        for d_bit in (0, 1):
            for gap in (0, 1, 100, 300, None):
                value = one_bit(llr, d_bit, gap, 127)
                assert -127 <= value <= 127


def test_nearest_competitor_wins():
    llr8 = [20] * 8
    syms = [0x00, 0x01, 0x01, 0x03, 0x80]
    valid = [1, 1, 1, 1, 0]
    metrics = [10, 50, 30, 40, 10]
    values = ext.extrinsic_symbol(llr8, syms, valid, metrics, 0, 9)
    # bit 0: nearest of 50, 30, 40 is 30; bit 1: only 40; bit 7: invalid entry ignored
    assert values == [20 - 20, 30 - 20, 9, 9, 9, 9, 9, 9]


def test_best_not_at_index_zero():
    values = ext.extrinsic_symbol([0] * 8, [0xFF, 0x0F, 0x00], [1, 1, 0], [12, 7, 0], 1, 5)
    # d(j) = 0x0F, bits 4..7 differ in candidate 0 by D = 5
    assert values == [-5, -5, -5, -5, 5, 5, 5, 5]


def test_symbol_rejects_bad_inputs():
    with pytest.raises(ValueError):
        ext.extrinsic_symbol([0] * 8, [0, 1], [0, 1], [0, 0], 0, 1)
    with pytest.raises(ValueError):
        ext.extrinsic_symbol([0] * 8, [0, 1], [1, 1], [5, 4], 0, 1)
    with pytest.raises(ValueError):
        ext.extrinsic_symbol([0] * 8, [0], [1], [0], 0, 128)
    with pytest.raises(ValueError):
        ext.extrinsic_symbol([-129] + [0] * 7, [0], [1], [0], 0, 1)


# word level

LLR2 = np.array([[10, -20, 30, 1, 1, 1, 1, 1],
                 [-5, 40, 1, 1, 1, 1, 1, 1]])


def test_metric_by_hand():
    assert ext.metric(LLR2, [2, 1]) == 0
    assert ext.metric(LLR2, [3, 1]) == 10
    assert ext.metric(LLR2, [2, 3]) == 40
    assert ext.metric(LLR2, [6, 0]) == 35
    assert ext.metric([[-128] * 8], [0]) == 1024


def test_word_by_hand():
    values = ext.extrinsic_word(LLR2, [2, 1], [[3, 1], [2, 3], [6, 0]], 16)
    assert values.tolist() == [[0, -16, 5, 16, 16, 16, 16, 16],
                               [-30, 0, 16, 16, 16, 16, 16, 16]]


def test_word_by_hand_d_off_hard():
    values = ext.extrinsic_word(LLR2, [3, 1], [[2, 3], [3, 1], [2, 3]], 16)
    assert values.tolist() == [[-40, -16, 16, 16, 16, 16, 16, 16],
                               [-16, -10, 16, 16, 16, 16, 16, 16]]


def test_competition_by_hand():
    assert ext.competition(LLR2, [2, 1], [[3, 1], [2, 3], [6, 0]]) == (3, 0)
    assert ext.competition(LLR2, [3, 1], [[2, 3], [3, 1], [2, 3]]) == (1, 0)
    assert ext.competition(LLR2, [2, 1], []) == (0, 0)


def test_competition_tie():
    # hard symbol 2, d and c each flip one bit of magnitude 10, and differ in bits 0 and 1
    llr = [[10, -10, 5, 5, 5, 5, 5, 5]]
    assert ext.competition(llr, [3], [[0]]) == (1, 2)
    values = ext.extrinsic_word(llr, [3], [[0]], 16)
    assert values[0, :2].tolist() == [-10, 10]


def test_hard_word_is_beta_only():
    rng = np.random.default_rng(1)
    llr = rng.integers(-128, 128, (24, 8))
    d = rng.integers(0, 256, 24)
    values = ext.hard_extrinsic(llr, d, 37)
    bits = (d[:, None] >> np.arange(8)) & 1
    assert np.array_equal(values, np.where(bits == 1, -37, 37))


def test_word_rejects_worse_d():
    with pytest.raises(ValueError):
        ext.extrinsic_word(LLR2, [3, 1], [[2, 1]], 16)


def test_word_matches_symbol_function():
    rng = np.random.default_rng(7)
    for _ in range(40):
        n = int(rng.integers(1, 20))
        llr = rng.integers(-128, 128, (n, 8))
        words = [rng.integers(0, 256, n) for _ in range(int(rng.integers(1, 6)))]
        if rng.integers(0, 2):
            words.append(words[0].copy())
        metrics = [ext.metric(llr, w) for w in words]
        best = int(np.argmin(metrics))
        d = words[best]
        others = [w for i, w in enumerate(words) if i != best]
        beta = int(rng.integers(0, 128))
        values = ext.extrinsic_word(llr, d, others, beta)
        for j in range(n):
            per_symbol = ext.extrinsic_symbol(llr[j], [int(w[j]) for w in words],
                                              [1] * len(words), metrics, best, beta)
            assert values[j].tolist() == per_symbol


def test_soft_result_uses_last_pass():
    rng = np.random.default_rng(3)
    llr = rng.integers(-128, 128, (6, 8))
    d = rng.integers(0, 256, 6)
    far = d ^ 0xFF
    trace = [sp.PassTrace(1, 0, 0, 0, 0, 0, [], "", False, None, candidates=[far]),
             sp.PassTrace(2, 0, 0, 0, 0, 0, [], "", False, None, candidates=[])]
    result = sp.SoftResult("OK", [int(v) for v in d], 2, 2, 0, trace)
    # the last pass kept nothing, so C = {d}
    assert np.array_equal(ext.soft_extrinsic(llr, result, 5), ext.hard_extrinsic(llr, d, 5))


# layout

def test_slot_bytes_round_trip():
    values = np.array([[0, 1, -1, 127, -127, 5, -5, 64]])
    data = ext.slot_bytes(values)
    assert data == bytes([0x00, 0x01, 0xFF, 0x7F, 0x81, 0x05, 0xFB, 0x40])
    assert np.array_equal(ext.slot_values(data), values)


@pytest.mark.parametrize("n,lens,last_strobe", [
    (255, [7] * 16, 0x00FF),
    (254, [7] * 15 + [6], 0xFFFF),
    (7, [3], 0x00FF),
    (24, [7, 3], 0xFFFF),
    (41, [7, 7, 4], 0x00FF),
    (1, [0], 0x00FF),
    (32, [7, 7], 0xFFFF),
    (33, [7, 7, 0], 0x00FF),
])
def test_bursts(n, lens, last_strobe):
    base = 0x8000_0000
    out = ext.bursts(base, 70, 64, n)
    assert [awlen for _, awlen, _ in out] == lens
    assert [addr for addr, _, _ in out] == [base + 2048 * 6 + 128 * c for c in range(len(lens))]
    assert out[-1][2][-1] == last_strobe
    assert all(s == 0xFFFF for _, _, strobes in out for s in strobes[:-1])
    assert sum(len(strobes) for _, _, strobes in out) == (n + 1) // 2
