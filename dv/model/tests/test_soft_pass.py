"""Self-checking tests of the soft-pass model against galois, reedsolo and brute force."""

import math
import sys
from pathlib import Path

import galois
import numpy as np
import pytest
import reedsolo

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import rescue_run  # noqa: E402
from model import soft_pass as sp  # noqa: E402

POLY = 0x11D


def galois_code(n, k, fcr, poly=POLY):
    gf = galois.GF(2**8, irreducible_poly=poly)
    return galois.ReedSolomon(255, 255 - (n - k), c=fcr, field=gf, alpha=gf(2)), gf


def encode(n, k, fcr, rng, poly=POLY):
    rs, gf = galois_code(n, k, fcr, poly)
    return np.asarray(rs.encode(gf(rng.integers(0, 256, k))), dtype=np.int64)


def syndromes(word, nk, fcr, poly=POLY):
    gf = galois.GF(2**8, irreducible_poly=poly)
    received = galois.Poly(gf(np.asarray(word, dtype=np.int64)))
    alpha = gf(2)
    return [int(received(alpha ** (fcr + i))) for i in range(nk)]


def clean_llr(word, magnitude=24):
    bits = (np.asarray(word, dtype=np.int64)[:, None] >> np.arange(8)) & 1
    return np.where(bits == 0, magnitude, -magnitude).astype(np.int64)


def plant_errors(llr, positions, rng, weak=3):
    """Flip one bit of each position with a small magnitude."""
    llr = llr.copy()
    for s in positions:
        bit = rng.integers(0, 8)
        llr[s, bit] = -np.sign(llr[s, bit]) * weak
    return llr


def profile(n, k, fcr=1, budget=640, max_list=4, rule="A"):
    return dict(poly=POLY, fcr=fcr, n=n, k=k, budget=budget, max_list=max_list, stop_rule=rule)


# front end

def test_tables_follow_their_formulas():
    for a in range(129):
        exact = 32 * math.log1p(math.exp(-a / 2))
        assert sp.SOFTPLUS_TABLE[a] == int(exact + 0.5)
    for m in range(64):
        assert sp.LOG_TABLE[m] == int(32 * math.log(m + 1) + 0.5)
    assert sp.SOFTPLUS_TABLE[:10] == [22, 15, 10, 6, 4, 3, 2, 1, 1, 0]
    assert sp.LOG_TABLE[1] == 22 and sp.LOG_TABLE[63] == 133


def test_candidates_match_brute_force():
    rng = np.random.default_rng(3)
    llr = rng.integers(-20, 21, (60, 8))
    llr[::7] = rng.integers(-2, 3, (9, 8))
    rel = sp.reliabilities(llr)
    for s in range(len(llr)):
        hard = sum(1 << b for b in range(8) if llr[s, b] < 0)
        metric = [sum(abs(int(llr[s, b])) for b in range(8) if ((v ^ hard) >> b) & 1)
                  for v in range(256)]
        others = sorted((metric[v], v) for v in range(256) if v != hard)[:3]
        assert rel.hard[s] == hard
        assert list(rel.candidates[s]) == [hard] + [v for _, v in others]
        normalizer = sum(int(32 * math.log1p(math.exp(-abs(int(q)) / 2)) + 0.5)
                         for q in llr[s])
        assert rel.normalizer[s] == normalizer
        assert list(rel.penalty[s]) == [normalizer] + [16 * m + normalizer for m, _ in others]


def test_worked_example_position():
    rel = sp.reliabilities(np.array([[20, -3, 1, -7, 31, 0, -12, 5]]))
    assert list(rel.candidates[0]) == [0x4A, 0x6A, 0x4E, 0x6E]
    assert list(rel.penalty[0]) == [47, 47, 63, 63]


def test_sort_is_stable_by_stream_order():
    rng = np.random.default_rng(5)
    llr = rng.choice([-9, -2, 0, 1, 4, 30], (50, 8))
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    expected = sorted(range(50), key=lambda s: (int(rel.normalizer[s]), s))
    assert list(order) == expected


# re-encoding

@pytest.mark.parametrize("fcr", [0, 1, 5])
def test_reencode_matches_reedsolo_erasure_decoding(fcr):
    rng = np.random.default_rng(fcr)
    n, k = 40, 32
    word = encode(n, k, fcr, rng)
    llr = rng.integers(-30, 31, (n, 8))
    llr[llr == 0] = 1
    llr[:, 0] = np.where((word & 1) == 0, 1, -1) * np.abs(llr[:, 0])
    code = sp.Code(POLY, fcr, n, k)
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    enc = sp.reencode(code, rel, order, syndromes(rel.hard, n - k, fcr))

    codec = reedsolo.RSCodec(n - k, nsize=255, fcr=fcr, prim=POLY, generator=2)
    erasures = sorted(int(s) for s in order[k:])
    _, full, _ = codec.decode(bytearray(int(v) for v in rel.hard), erase_pos=erasures)
    assert list(enc.psi) == list(full)
    assert list(enc.psi[order[:k]]) == list(rel.hard[order[:k]])


def test_column_factor_gives_codewords():
    rng = np.random.default_rng(11)
    for n, k, fcr in [(40, 32, 1), (20, 4, 0), (255, 223, 120)]:
        code = sp.Code(POLY, fcr, n, k)
        message = rng.integers(0, 256, k)
        word = [int(code.gf.mul(code.column_factor(s), code.gf.poly_eval(message, code.x[s])))
                for s in range(n)]
        assert syndromes(word, n - k, fcr) == [0] * (n - k)


# assignment and capacity

def independent_capacity_need(k, m_r, list_size, constraints):
    weights = [-j if j <= m_r else k * (j - m_r) - j for j in range(list_size + 1)]
    degrees = [0 if j <= m_r else k * (j - m_r) for j in range(list_size + 1)]
    floor = min(weights)
    return sum(degrees[j] + constraints + 1
               for j in range(list_size + 1) if weights[j] <= floor + constraints)


@pytest.mark.parametrize("n,k,budget", [(40, 32, 640), (40, 32, 60), (24, 8, 2047),
                                        (64, 48, 300), (7, 1, 400)])
def test_cost_and_capacity_bounds(n, k, budget):
    rng = np.random.default_rng(n + budget)
    for _ in range(6):
        llr = rng.integers(-12, 13, (n, 8))
        rel = sp.reliabilities(llr)
        order = sp.sort_positions(rel)
        for list_size in range(1, 5):
            c_l = budget if k == 1 else min(budget, (k - 1) * (list_size + 1) * (list_size + 2) // 2 - 1)
            result = sp.assign(rel, order, k, list_size, c_l)
            mult = result.mult
            cost = int((mult * (mult + 1) // 2).sum())
            m_r = int(mult[order[:k], 0].min())
            assert cost == result.cost and cost <= c_l
            assert m_r == result.m_r
            assert not mult[order[:k], 1:].any()
            constraints = cost - k * m_r * (m_r + 1) // 2
            assert constraints == result.constraints
            assert independent_capacity_need(k, m_r, list_size, constraints) <= 256
            if c_l >= k:
                assert mult[order[:k], 0].min() >= 1


def test_capacity_figures_rs255_223():
    assert sp.capacity_limit(223, 4, 1) == 127
    assert sp.capacity_limit(223, 1, 1) == 127
    assert independent_capacity_need(223, 1, 4, 127) == 256
    assert independent_capacity_need(223, 1, 4, 128) > 256


def test_all_equal_reliabilities_fill_in_sort_order():
    n, k = 40, 32
    rng = np.random.default_rng(8)
    word = encode(n, k, 1, rng)
    llr = clean_llr(word, magnitude=10)
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    assert list(order) == list(range(n))

    # cost 92: 32 for R at 1, 8 for the open hard decisions, then R to 2 in order
    result = sp.assign(rel, order, k, 1, 92)
    assert result.cost == 92
    assert list(result.mult[:26, 0]) == [2] * 26
    assert list(result.mult[26:32, 0]) == [1] * 6
    assert list(result.mult[32:, 0]) == [1] * 8
    assert not result.mult[:, 1:].any()

    decoded = sp.soft_decode(llr, profile(n, k, max_list=2))
    assert decoded.status == "OK" and decoded.word == list(word) and decoded.corrected == 0


# interpolation

def hasse(gf, element, con):
    total = gf(0)
    x = gf(con.x)
    y = gf(con.y)
    for j in range(element.shape[0]):
        for i in range(element.shape[1]):
            coeff = int(element[j, i])
            if not coeff:
                continue
            if con.kind == "point":
                if j < con.s or i < con.r:
                    continue
                if math.comb(i, con.r) % 2 and math.comb(j, con.s) % 2:
                    total += gf(coeff) * x ** (i - con.r) * y ** (j - con.s)
            elif j == con.s and i >= con.r and math.comb(i, con.r) % 2:
                total += gf(coeff) * x ** (i - con.r)
    return int(total)


def test_interpolation_meets_every_constraint():
    n, k = 24, 16
    rng = np.random.default_rng(21)
    word = encode(n, k, 1, rng)
    llr = plant_errors(clean_llr(word, 14), rng.choice(n, 6, replace=False), rng, weak=2)
    llr[rng.integers(0, n, 10), rng.integers(0, 8, 10)] = 1
    code = sp.Code(POLY, 1, n, k)
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    enc = sp.reencode(code, rel, order, code.syndromes(rel.hard))
    gf = galois.GF(2**8, irreducible_poly=POLY)
    for list_size in (1, 2):
        assignment = sp.assign(rel, order, k, list_size, sp.pass_budget(640, k, list_size))
        interp = sp.interpolate(code, rel, order, assignment, enc, list_size)
        assert len(interp.constraints) <= assignment.constraints
        assert any(c.kind == "component" for c in interp.constraints)
        chosen = interp.elements[interp.chosen]
        for con in interp.constraints:
            assert hasse(gf, chosen, con) == 0
        degrees = {j: interp.weighted_degree[j] for j in interp.instantiated}
        assert interp.chosen == min(degrees, key=lambda j: (degrees[j], j))


# factorization

def reversed_to_element(q_rev, width=256):
    """Q'(x, z) from Q_rev(u, z) with D = highest u power."""
    top = max(len(np.trim_zeros(row, "b")) for row in q_rev) - 1
    element = np.zeros((len(q_rev), width), dtype=np.int64)
    for j, row in enumerate(q_rev):
        for b, coeff in enumerate(row):
            if coeff:
                element[j, top - b] = coeff
    return element


def product_of_roots(gf, roots, extra=None):
    """Coefficient rows (z power, u power) of extra * prod (z - sigma(u))."""
    poly = {(0, 0): 1} if extra is None else dict(extra)
    for sigma in roots:
        out = {}
        for (j, b), c in poly.items():
            out[(j + 1, b)] = out.get((j + 1, b), 0) ^ c
            for i, s in enumerate(sigma):
                if s:
                    key = (j, b + i)
                    out[key] = out.get(key, 0) ^ int(gf.mul(c, s))
        poly = out
    rows = max(j for j, _ in poly) + 1
    cols = max(b for _, b in poly) + 1
    q_rev = np.zeros((rows, cols), dtype=np.int64)
    for (j, b), c in poly.items():
        q_rev[j, b] = c
    return q_rev


def test_factor_finds_distinct_series_in_order():
    code = sp.Code(POLY, 1, 40, 32)
    rng = np.random.default_rng(4)
    roots = [[0] + list(rng.integers(0, 256, 12)) for _ in range(3)]
    element = reversed_to_element(product_of_roots(code.gf, roots))
    found = sp.factor(code, element)
    expected = sorted([list(r[1:9]) + [0] * (8 - len(r[1:9])) for r in roots])
    assert found == expected


def test_factor_repeated_root_counted_once():
    code = sp.Code(POLY, 1, 40, 32)
    sigma = [0, 7, 0, 99, 5]
    other = [0, 200, 1]
    element = reversed_to_element(product_of_roots(code.gf, [sigma, sigma, other]))
    found = sp.factor(code, element)
    assert found == sorted([sigma[1:] + [0] * 4, other[1:] + [0] * 6])


def test_factor_without_valid_roots():
    code = sp.Code(POLY, 1, 40, 32)
    # z^2 + z + 1 has no root in GF(2^8) at u = 0, and z - (1 + u) starts at 1
    element = reversed_to_element(np.array([[1, 3], [1, 0], [1, 0]]))
    assert sp.factor(code, element) == []
    element = reversed_to_element(product_of_roots(code.gf, [[1, 1, 9]]))
    assert sp.factor(code, element) == []


# end to end

def candidates_are_codewords(result, n, k, fcr):
    for entry in result.trace:
        for word in entry.candidates:
            assert syndromes(word, n - k, fcr) == [0] * (n - k)


@pytest.mark.parametrize("n,k,fcr,errors", [(40, 32, 1, 1), (40, 32, 1, 4), (40, 32, 0, 3),
                                            (24, 8, 1, 8), (64, 48, 0, 8)])
def test_correctable_words_return_transmitted(n, k, fcr, errors):
    rng = np.random.default_rng(100 + errors + n)
    for _ in range(3):
        word = encode(n, k, fcr, rng)
        llr = plant_errors(clean_llr(word), rng.choice(n, errors, replace=False), rng)
        result = sp.soft_decode(llr, profile(n, k, fcr, max_list=2))
        candidates_are_codewords(result, n, k, fcr)
        assert result.status == "OK"
        assert result.word == list(word)
        assert result.corrected == errors


def test_correctable_errors_on_reliable_positions():
    """Errors of full strength fall into R, where the rebuild must find them."""
    n, k, fcr = 40, 32, 1
    rng = np.random.default_rng(77)
    word = encode(n, k, fcr, rng)
    llr = clean_llr(word, 20)
    for s in rng.choice(n, 4, replace=False):
        llr[s, 3] = -llr[s, 3]
    result = sp.soft_decode(llr, profile(n, k, fcr, max_list=1))
    candidates_are_codewords(result, n, k, fcr)
    assert result.status == "OK" and result.word == list(word)


def test_codeword_with_weak_positions():
    n, k = 40, 32
    rng = np.random.default_rng(12)
    word = encode(n, k, 1, rng)
    llr = clean_llr(word, 25)
    weak = rng.choice(n, 10, replace=False)
    llr[weak] = np.sign(llr[weak])
    result = sp.soft_decode(llr, profile(n, k, max_list=4, rule="B"))
    assert result.status == "OK" and result.word == list(word) and result.corrected == 0


@pytest.mark.parametrize("t", [1, 4])
def test_k1_repetition_code(t):
    n, k = 2 * t + 1, 1
    rng = np.random.default_rng(t)
    for _ in range(4):
        word = encode(n, k, 1, rng)
        llr = plant_errors(clean_llr(word), rng.choice(n, t, replace=False), rng)
        result = sp.soft_decode(llr, profile(n, k, budget=40, max_list=3))
        candidates_are_codewords(result, n, k, 1)
        assert result.status == "OK" and result.word == list(word)


def test_rule_a_stops_at_first_close_winner():
    n, k = 40, 32
    rng = np.random.default_rng(31)
    word = encode(n, k, 1, rng)
    llr = plant_errors(clean_llr(word), [3, 17], rng)
    result = sp.soft_decode(llr, profile(n, k, max_list=4, rule="A"))
    assert (result.status, result.list_size, result.passes) == ("OK", 1, 1)


def test_rule_a_runs_to_maximum_on_hard_failure():
    # n - tau = 4 = t at RS(40,32), so a winner at 5 differences never stops rule A
    n, k = 40, 32
    rng = np.random.default_rng(32)
    word = encode(n, k, 1, rng)
    llr = plant_errors(clean_llr(word), rng.choice(n, 5, replace=False), rng, weak=1)
    result = sp.soft_decode(llr, profile(n, k, max_list=3, rule="A"))
    assert result.list_size == 3
    assert len(result.trace) == 3


def test_rule_b_stops_on_reused_pass():
    """At k = 223 and budget 640 the pass at L = 2 repeats L = 1 and is reused."""
    n, k = 255, 223
    rng = np.random.default_rng(41)
    word = encode(n, k, 0, rng)
    llr = plant_errors(clean_llr(word), rng.choice(n, 3, replace=False), rng)
    result = sp.soft_decode(llr, profile(n, k, fcr=0, max_list=4, rule="B"))
    assert result.status == "OK" and result.word == list(word)
    assert (result.list_size, result.passes) == (2, 1)
    assert result.trace[1].reused and result.trace[0].constraints <= 127


def test_rule_b_needs_two_agreeing_passes():
    n, k = 40, 32
    rng = np.random.default_rng(33)
    word = encode(n, k, 1, rng)
    llr = plant_errors(clean_llr(word), [0, 9], rng)
    result = sp.soft_decode(llr, profile(n, k, max_list=1, rule="B"))
    assert (result.status, result.list_size, result.passes) == ("OK", 1, 1)
    result = sp.soft_decode(llr, profile(n, k, max_list=4, rule="B"))
    first = result.trace[0]
    assert first.winner is not None and result.list_size == 2
    assert result.trace[1].candidates[result.trace[1].winner].tolist() == list(word)


def independent_metric(llr, word):
    hard_bits = llr < 0
    bits = ((np.asarray(word)[:, None] >> np.arange(8)) & 1).astype(bool)
    return int(np.abs(llr)[bits != hard_bits].sum())


@pytest.fixture(scope="module")
def noisy_failures():
    rs, gf, words, llrs = rescue_run.make_words(160, 5.6, 61)
    return llrs[rescue_run.hard_failures(rs, gf, words, llrs)[:12]]


@pytest.mark.parametrize("rule", ["A", "B"])
def test_stopping_rules_and_release_on_hard_failures(rule, noisy_failures):
    n, k = 40, 32
    tau = 36
    assert len(noisy_failures) >= 8
    raised = 0
    for llr in noisy_failures:
        result = sp.soft_decode(llr, profile(n, k, max_list=4, rule=rule))
        winners = [None if e.winner is None else list(e.candidates[e.winner]) for e in result.trace]
        hard = list(sp.hard_decisions(llr))
        for step, winner in enumerate(winners):
            if rule == "A":
                stop = winner is not None and sum(a != b for a, b in zip(winner, hard)) <= n - tau
            else:
                stop = step > 0 and winner is not None and winner == winners[step - 1]
            if step < len(winners) - 1:
                assert not stop
            elif result.list_size < 4:
                assert stop
        raised += len(winners) > 1
        found = [w for w in winners if w is not None]
        if found:
            best = min(found, key=lambda w: independent_metric(llr, w))
            assert result.status == "OK" and result.word == best
            assert result.corrected == sum(a != b for a, b in zip(best, hard))
        else:
            assert result.status == "FAILED" and result.word == hard
        assert result.passes == sum(1 for e in result.trace if not e.reused)
    assert raised > 0


def test_cost_256_pass_at_rs255_223():
    n, k = 255, 223
    rng = np.random.default_rng(51)
    word = encode(n, k, 0, rng)
    llr = rng.integers(1, 9, (n, 8)) * np.where(((word[:, None] >> np.arange(8)) & 1) == 0, 1, -1)
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    result = sp.assign(rel, order, k, 1, 256)
    assert result.m_r == 1 and result.cost <= 256
    assert result.constraints == result.cost - 223 <= 33


def test_rescue_small_sample():
    """Use case 1 on a short run; rescue_run.py makes the 4,000-word figure."""
    report = rescue_run.measure(words=500, seed=7, max_lists=(1, 4))
    failures = report["hard_failures"]
    assert failures > 0
    for row in report["by_list"].values():
        assert row["rescued"] + row["wrong"] + row["failed"] == failures
    assert report["by_list"][4]["rescued"] >= report["by_list"][1]["rescued"]
    assert 3 * report["by_list"][4]["rescued"] >= failures
