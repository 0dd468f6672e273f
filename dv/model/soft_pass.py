"""Bit-exact model of the soft pass (doc/soft_pass.rst)."""

import copy
import math
from dataclasses import astuple, dataclass, field as dataclass_field

import numpy as np

from .gf import NONZERO, binom_odd, field

LLR_LSB_NATS = 0.5
PENALTY_PER_LSB = 16
PENALTY_PER_NAT = PENALTY_PER_LSB / LLR_LSB_NATS
CANDIDATES = 4
POLY_COEFFS = 256
MAX_MULT = 63
LIST_MAX = 4
BUDGET_MAX = 2047


def _round_half_up(value):
    return math.floor(value + 0.5)


# ln(1 + e^-x) and ln(m + 1) in penalty units (1/32 nat)
SOFTPLUS_TABLE = [_round_half_up(PENALTY_PER_NAT * math.log1p(math.exp(-a * LLR_LSB_NATS)))
                  for a in range(129)]
LOG_TABLE = [_round_half_up(PENALTY_PER_NAT * math.log(m + 1)) for m in range(MAX_MULT + 1)]


@dataclass
class Profile:
    poly: int
    fcr: int
    n: int
    k: int
    budget: int = 256
    max_list: int = 4
    stop_rule: str = "A"
    # ERASE_EN of the profile: rule A then counts only positions whose sums are not all 0
    erase_en: bool = False
    # False leaves out the erasure guard, for the release-rule study only
    erasure_guard: bool = True

    @classmethod
    def coerce(cls, prof):
        if isinstance(prof, cls):
            return prof
        if isinstance(prof, dict):
            return cls(**prof)
        fields = {name: getattr(prof, name) for name in
                  ("poly", "fcr", "n", "k", "budget", "max_list", "stop_rule")}
        fields["erase_en"] = bool(getattr(prof, "erase_en", False))
        return cls(**fields)

    def check(self):
        nk = self.n - self.k
        if not (self.k >= 1 and self.n <= 255 and nk % 2 == 0 and 2 <= nk <= 32):
            raise ValueError(f"unsupported code RS({self.n},{self.k})")
        if not 1 <= self.max_list <= LIST_MAX:
            raise ValueError("maximum list size must be 1 to 4")
        if not 0 <= self.budget <= BUDGET_MAX:
            raise ValueError("cost budget must be 0 to 2047")
        if self.stop_rule not in ("A", "B"):
            raise ValueError("stopping rule must be 'A' or 'B'")


class Code:
    """Positions are stream indices s; symbol s is the coefficient of x^(n-1-s)."""

    def __init__(self, poly, fcr, n, k):
        self.gf = field(poly)
        self.fcr = int(fcr) % NONZERO
        self.n = int(n)
        self.k = int(k)
        self.nk = self.n - self.k
        self.t = self.nk // 2
        self.degree = np.arange(self.n - 1, -1, -1, dtype=np.int64)
        self.x = self.gf.alpha_pow(self.degree)

    def syndromes(self, word):
        word = np.asarray(word, dtype=np.int64)
        out = np.zeros(self.nk, dtype=np.int64)
        for i in range(self.nk):
            powers = self.gf.alpha_pow(self.degree * (self.fcr + i))
            out[i] = np.bitwise_xor.reduce(self.gf.mul(word, powers))
        return out

    def column_factor(self, s):
        """w_s of the generalized RS form c_s = w_s f(x_s), deg f < k."""
        gf = self.gf
        prod = gf.pow(int(self.x[s]), self.fcr)
        for e in range(self.n):
            if e != s:
                prod = int(gf.mul(prod, int(self.x[s]) ^ int(self.x[e])))
        return int(gf.inv(prod))


def agreement_threshold(n, k):
    """Smallest tau with tau^2 > (k - 1) n."""
    tau = math.isqrt((k - 1) * n)
    while tau * tau <= (k - 1) * n:
        tau += 1
    return tau


def pass_budget(budget, k, list_size):
    if k == 1:
        return budget
    return min(budget, (k - 1) * (list_size + 1) * (list_size + 2) // 2 - 1)


# front end

@dataclass
class Reliabilities:
    hard: np.ndarray        # (n,) hard-decision symbols
    magnitude: np.ndarray   # (n, 8) |LLR|
    candidates: np.ndarray  # (n, 4) symbols, rank 0 is the hard decision
    metric: np.ndarray      # (n, 4) sum of |LLR| over flipped bits
    normalizer: np.ndarray  # (n,) sum of SOFTPLUS_TABLE over bits
    penalty: np.ndarray     # (n, 4) 16 * metric + normalizer


_FLIP_BITS = ((np.arange(256)[:, None] >> np.arange(8)[None, :]) & 1).astype(np.int64)


def hard_decisions(llr):
    llr = np.asarray(llr, dtype=np.int64)
    return ((llr < 0).astype(np.int64) << np.arange(8)).sum(axis=1)


def reliabilities(llr):
    llr = np.asarray(llr, dtype=np.int64)
    if llr.ndim != 2 or llr.shape[1] != 8:
        raise ValueError("llr must be (n, 8)")
    if llr.min() < -128 or llr.max() > 127:
        raise ValueError("llr outside the 8-bit range")
    n = llr.shape[0]
    hard = hard_decisions(llr)
    magnitude = np.abs(llr)
    table = np.array(SOFTPLUS_TABLE, dtype=np.int64)
    normalizer = table[magnitude].sum(axis=1)

    candidates = np.zeros((n, CANDIDATES), dtype=np.int64)
    metric = np.zeros((n, CANDIDATES), dtype=np.int64)
    symbols = np.arange(256, dtype=np.int64)
    for s in range(n):
        flip_metric = _FLIP_BITS[symbols ^ hard[s]] @ magnitude[s]
        order = np.lexsort((symbols, flip_metric))
        others = order[order != hard[s]][:CANDIDATES - 1]
        candidates[s, 0] = hard[s]
        candidates[s, 1:] = others
        metric[s, 1:] = flip_metric[others]
    penalty = PENALTY_PER_LSB * metric + normalizer[:, None]
    return Reliabilities(hard, magnitude, candidates, metric, normalizer, penalty)


def sort_positions(rel):
    """Counting sort by normalizer, most reliable first, stable in stream order."""
    return np.argsort(rel.normalizer, kind="stable")


# assignment

def basis_plan(k, m_r, list_size, constraints):
    """Initial weighted degrees, instantiated elements and their coefficient need."""
    weight = []
    base = []
    for j in range(list_size + 1):
        if j <= m_r:
            weight.append(-j)
            base.append(0)
        else:
            weight.append(k * (j - m_r) - j)
            base.append(k * (j - m_r))
    lowest = min(weight)
    chosen = [j for j in range(list_size + 1) if weight[j] <= lowest + constraints]
    need = sum(base[j] + constraints + 1 for j in chosen)
    return weight, base, chosen, need


def capacity_ok(k, m_r, list_size, constraints):
    return basis_plan(k, m_r, list_size, constraints)[3] <= POLY_COEFFS


def constraint_count(cost, k, m_r):
    return cost - k * m_r * (m_r + 1) // 2


def capacity_limit(k, list_size, m_r):
    """Largest constraint count the capacity allows without passing through a refusal."""
    constraints = 0
    while capacity_ok(k, m_r, list_size, constraints + 1):
        constraints += 1
    return constraints


@dataclass
class Assignment:
    mult: np.ndarray        # (n, 4) multiplicity per position and candidate rank
    cost: int
    m_r: int
    constraints: int
    budget: int
    stop: str               # 'budget' or 'capacity'
    steps: int


def assign(rel, order, k, list_size, budget):
    """Greedy pi/(m+1) assignment in the log domain within budget and capacity."""
    n = len(order)
    r_rank_pos = order[:k]
    open_pos = order[k:]
    mult = np.zeros((n, CANDIDATES), dtype=np.int64)
    log_table = np.array(LOG_TABLE, dtype=np.int64)

    r_penalty = rel.penalty[r_rank_pos, 0]
    r_mult = np.zeros(k, dtype=np.int64)
    open_penalty = rel.penalty[open_pos]
    open_mult = np.zeros((n - k, CANDIDATES), dtype=np.int64)

    cost = 0
    if budget >= k:
        r_mult[:] = 1
        cost = k
    steps = 0
    stop = "budget"

    while True:
        m_r = int(r_mult[-1])

        # R frontier, one entry per level, lowest level wins a tie
        best_r = None
        levels = np.unique(r_mult)
        for level in levels:
            rank = int(np.argmax(r_mult == level))
            key = int(r_penalty[rank]) + int(log_table[level])
            if best_r is None or key < best_r[0]:
                best_r = (key, rank, int(level))

        # open positions, sort rank then candidate rank
        keys = open_penalty + log_table[open_mult]
        flat = int(np.argmin(keys))
        best_open = (int(keys.flat[flat]), flat // CANDIDATES, flat % CANDIDATES)

        if best_r is not None and best_r[0] <= best_open[0]:
            level = best_r[2]
            new_cost = cost + level + 1
            last_at_floor = level == m_r and int(np.count_nonzero(r_mult == m_r)) == 1
            new_m_r = m_r + 1 if last_at_floor else m_r
            take = ("r", best_r[1])
            level_taken = level
        else:
            level_taken = int(open_mult[best_open[1], best_open[2]])
            new_cost = cost + level_taken + 1
            new_m_r = m_r
            take = ("open", best_open[1], best_open[2])

        if new_cost > budget:
            stop = "budget"
            break
        if not capacity_ok(k, new_m_r, list_size, constraint_count(new_cost, k, new_m_r)):
            stop = "capacity"
            break

        if take[0] == "r":
            r_mult[take[1]] += 1
        else:
            open_mult[take[1], take[2]] += 1
        cost = new_cost
        steps += 1

    mult[r_rank_pos, 0] = r_mult
    mult[open_pos] = open_mult
    m_r = int(r_mult[-1])
    return Assignment(mult, cost, m_r, constraint_count(cost, k, m_r), budget, stop, steps)


# re-encoding

@dataclass
class Reencoding:
    psi: np.ndarray          # (n,) codeword equal to the hard decisions on R
    r_positions: np.ndarray  # stream indices of R, sort order
    open_positions: np.ndarray
    open_factor: np.ndarray  # per open position, alpha^(d fcr) prod (x_d - x_e)
    r_factor: np.ndarray      # per R position, alpha^(d fcr) prod over the open positions
    points: np.ndarray        # (n - k, 4) transformed y of each candidate


def erasure_values(code, syndromes, positions):
    """Forney values at the given stream indices from 2t syndromes."""
    gf = code.gf
    locators = code.x[positions]
    gamma = gf.poly_from_roots([])
    for x_e in locators:
        gamma = gf.poly_mul(gamma, [1, int(x_e)])
    omega = gf.poly_mul(np.asarray(syndromes, dtype=np.int64), gamma)[:code.nk]
    gamma_deriv = gf.poly_deriv(gamma)
    values = np.zeros(len(positions), dtype=np.int64)
    for i, x_e in enumerate(locators):
        x_inv = int(gf.inv(int(x_e)))
        numerator = int(gf.poly_eval(omega, x_inv))
        denominator = int(gf.poly_eval(gamma_deriv, x_inv))
        scale = gf.pow(int(x_e), (1 - code.fcr) % NONZERO)
        values[i] = int(gf.mul(scale, gf.div(numerator, denominator)))
    return values


def reencode(code, rel, order, syndromes):
    gf = code.gf
    r_positions = np.asarray(order[:code.k])
    open_positions = np.asarray(order[code.k:])
    psi = rel.hard.copy()
    psi[open_positions] ^= erasure_values(code, syndromes, open_positions)

    open_x = code.x[open_positions]
    open_factor = np.zeros(len(open_positions), dtype=np.int64)
    for i, s in enumerate(open_positions):
        prod = gf.pow(int(code.x[s]), code.fcr)
        for j, x_e in enumerate(open_x):
            if j != i:
                prod = int(gf.mul(prod, int(code.x[s]) ^ int(x_e)))
        open_factor[i] = prod
    r_factor = np.zeros(len(r_positions), dtype=np.int64)
    for i, s in enumerate(r_positions):
        prod = gf.pow(int(code.x[s]), code.fcr)
        for x_e in open_x:
            prod = int(gf.mul(prod, int(code.x[s]) ^ int(x_e)))
        r_factor[i] = prod

    offsets = rel.candidates[open_positions] ^ psi[open_positions][:, None]
    points = gf.mul(offsets, open_factor[:, None])
    return Reencoding(psi, r_positions, open_positions, open_factor, r_factor, points)


# interpolation

@dataclass
class Constraint:
    kind: str     # 'point' (Hasse D_{r,s} at (x, y)) or 'component' (z^j part, order r)
    x: int
    y: int
    r: int
    s: int        # y-derivative order, or the component index for 'component'


@dataclass
class Interpolation:
    elements: dict            # j -> (L+1, 256) coefficient array, component by x-degree
    weighted_degree: dict     # j -> (1,-1) weighted degree
    chosen: int
    instantiated: list
    constraints: list
    pivots: int


def constraint_list(code, rel, order, assignment, enc, instantiated):
    """Constraints in issue order, leaving out those that are zero for every element."""
    k = code.k
    m_r = assignment.m_r
    top = max(instantiated)
    out = []
    for rank in range(code.n):
        s_pos = int(order[rank])
        x = int(code.x[s_pos])
        if rank < k:
            m = int(assignment.mult[s_pos, 0])
            excess = m - m_r
            if excess <= 0:
                continue
            for j in range(min(top, m - 1) + 1):
                if j not in instantiated:
                    continue
                for r in range(max(0, j - m_r), excess):
                    out.append(Constraint("component", x, 0, r, j))
        else:
            row = rank - k
            for c in range(CANDIDATES):
                m = int(assignment.mult[s_pos, c])
                y = int(enc.points[row, c])
                for s in range(min(m - 1, top) + 1):
                    for r in range(m - s):
                        out.append(Constraint("point", x, y, r, s))
    return out


# binom_odd(a, r) by row r and column a, the same for every pass
_X_MASK = np.array([[1 if binom_odd(a, r) else 0 for a in range(POLY_COEFFS)]
                    for r in range(MAX_MULT + 1)], dtype=np.int64)
_X_MASK.setflags(write=False)


def _x_powers(gf, x, count):
    out = np.ones(count, dtype=np.int64)
    for a in range(1, count):
        out[a] = gf.mul(out[a - 1], x)
    return out


def _discrepancy(gf, element, con, x_pow, x_mask):
    length = element.shape[1]
    if con.kind == "component":
        row = element[con.s]
        terms = gf.mul(row[con.r:], x_pow[:length - con.r]) * x_mask[con.r][con.r:]
        return int(np.bitwise_xor.reduce(terms)) if len(terms) else 0
    total = 0
    y_power = 1
    for j in range(con.s, element.shape[0]):
        if binom_odd(j, con.s):
            row = element[j]
            terms = gf.mul(row[con.r:], x_pow[:length - con.r]) * x_mask[con.r][con.r:]
            value = int(np.bitwise_xor.reduce(terms)) if len(terms) else 0
            total ^= int(gf.mul(value, y_power))
        y_power = int(gf.mul(y_power, con.y))
    return total


def initial_basis(code, enc, assignment, list_size, instantiated):
    gf = code.gf
    k = code.k
    m_r = assignment.m_r
    weight, base, _, _ = basis_plan(k, m_r, list_size, assignment.constraints)
    v_poly = None
    elements = {}
    for j in instantiated:
        element = np.zeros((list_size + 1, POLY_COEFFS), dtype=np.int64)
        if j <= m_r:
            element[j, 0] = 1
        else:
            if v_poly is None:
                v_poly = gf.poly_from_roots(code.x[enc.r_positions])
            power = np.array([1], dtype=np.int64)
            for _ in range(j - m_r):
                power = gf.poly_mul(power, v_poly)
            element[j, :len(power)] = power
        elements[j] = element
    return elements, {j: weight[j] for j in instantiated}


def interpolate(code, rel, order, assignment, enc, list_size):
    """Koetter's update over both constraint kinds; returns the minimal element."""
    gf = code.gf
    _, base, instantiated, need = basis_plan(code.k, assignment.m_r, list_size,
                                             assignment.constraints)
    if need > POLY_COEFFS:
        raise AssertionError("assignment exceeds the interpolation capacity")
    elements, wdeg = initial_basis(code, enc, assignment, list_size, instantiated)
    constraints = constraint_list(code, rel, order, assignment, enc, instantiated)
    limit = {j: base[j] + assignment.constraints for j in instantiated}

    x_mask = _X_MASK
    pow_cache = {}
    pivots = 0
    for con in constraints:
        if con.x not in pow_cache:
            pow_cache[con.x] = _x_powers(gf, con.x, POLY_COEFFS)
        x_pow = pow_cache[con.x]
        delta = {j: _discrepancy(gf, elements[j], con, x_pow, x_mask) for j in instantiated}
        live = [j for j in instantiated if delta[j]]
        if not live:
            continue
        pivot = min(live, key=lambda j: (wdeg[j], j))
        scale = int(gf.inv(delta[pivot]))
        old = elements[pivot]
        for j in live:
            if j != pivot:
                factor = int(gf.mul(delta[j], scale))
                elements[j] = elements[j] ^ gf.mul(factor, old)
        shifted = np.zeros_like(old)
        shifted[:, 1:] = old[:, :-1]
        if np.any(old[:, -1]):
            raise AssertionError("interpolation polynomial overflow")
        elements[pivot] = shifted ^ gf.mul(con.x, old)
        wdeg[pivot] += 1
        pivots += 1

    for j in instantiated:
        for comp in range(list_size + 1):
            nonzero = np.nonzero(elements[j][comp])[0]
            if len(nonzero) and comp not in instantiated:
                raise AssertionError("component outside the instantiated set")
            if len(nonzero) and nonzero[-1] > limit[comp]:
                raise AssertionError("component degree over its capacity share")

    chosen = min(instantiated, key=lambda j: (wdeg[j], j))
    return Interpolation(elements, wdeg, chosen, instantiated, constraints, pivots)


# factorization

def _reverse(element):
    """Q_rev(u, z) = u^D Q(1/u, z), rows are z powers, columns u powers."""
    nonzero = np.nonzero(element.any(axis=0))[0]
    top = int(nonzero[-1]) if len(nonzero) else 0
    return element[:, top::-1].copy() if len(nonzero) else element[:, :1].copy()


def _strip(poly):
    nonzero = np.nonzero(poly.any(axis=0))[0]
    return poly[:, nonzero[0]:] if len(nonzero) else poly[:, :1]


def _shift(gf, poly, gamma):
    """P(u, u z + gamma)."""
    rows, cols = poly.shape
    out = np.zeros((rows, cols + rows), dtype=np.int64)
    for s in range(rows):
        acc = np.zeros(cols, dtype=np.int64)
        g_power = 1
        for j in range(s, rows):
            if binom_odd(j, s):
                acc ^= gf.mul(g_power, poly[j])
            g_power = int(gf.mul(g_power, gamma))
        out[s, s:s + cols] = acc
    return out


def _z_roots(gf, coeffs):
    values = gf.poly_eval(coeffs, np.arange(256, dtype=np.int64))
    return [int(g) for g in np.nonzero(values == 0)[0]]


def factor(code, element):
    """Roth-Ruckenstein to 2t terms; returns the series (z_1..z_2t) in lexicographic order."""
    gf = code.gf
    depth = code.nk
    found = []

    def descend(poly, level, prefix):
        poly = _strip(poly)
        z_poly = poly[:, 0]
        if level == 0:
            roots = [0] if z_poly[0] == 0 else []
        else:
            roots = _z_roots(gf, z_poly)
        for gamma in roots:
            series = prefix + [gamma] if level else prefix
            if level == depth:
                found.append(series)
            else:
                descend(_shift(gf, poly, gamma), level + 1, series)

    descend(_reverse(element), 0, [])
    return found


# candidate rebuild

def berlekamp_massey(gf, seq):
    """Shortest LFSR: connection polynomial (lowest degree first) and its length."""
    conn = np.array([1], dtype=np.int64)
    prev = np.array([1], dtype=np.int64)
    length = 0
    gap = 1
    last = 1
    for i, value in enumerate(seq):
        disc = int(value)
        for j in range(1, length + 1):
            if j < len(conn):
                disc ^= int(gf.mul(int(conn[j]), int(seq[i - j])))
        if disc == 0:
            gap += 1
            continue
        coef = int(gf.div(disc, last))
        update = np.zeros(max(len(conn), len(prev) + gap), dtype=np.int64)
        update[:len(conn)] = conn
        update[gap:gap + len(prev)] ^= gf.mul(coef, prev)
        if 2 * length <= i:
            prev = conn
            length = i + 1 - length
            last = disc
            gap = 1
        else:
            gap += 1
        conn = update
    return np.trim_zeros(conn, "b"), length


def rebuild(code, enc, series):
    """Codeword from one series root, or None when no pattern of t or fewer on R fits."""
    gf = code.gf
    seq = np.asarray(series, dtype=np.int64)
    locator, length = berlekamp_massey(gf, seq)
    degree = len(locator) - 1
    if length > code.t or degree != length:
        return None
    r_x = code.x[enc.r_positions]
    r_x_inv = gf.inv(r_x)
    at_roots = gf.poly_eval(locator, r_x_inv)
    hits = np.nonzero(at_roots == 0)[0]
    if len(hits) != degree:
        return None

    omega = gf.poly_mul(seq, locator)[:code.nk]
    locator_deriv = gf.poly_deriv(locator)
    word = enc.psi.copy()
    values = []
    for i in hits:
        x_l = int(r_x[i])
        x_inv = int(r_x_inv[i])
        value = int(gf.mul(x_l, gf.div(int(gf.poly_eval(omega, x_inv)),
                                       int(gf.poly_eval(locator_deriv, x_inv)))))
        values.append((x_l, value))
        word[enc.r_positions[i]] ^= int(gf.div(value, int(enc.r_factor[i])))

    for i, s in enumerate(enc.open_positions):
        x_d = int(code.x[s])
        zeta = 0
        for x_l, value in values:
            zeta ^= int(gf.div(value, x_d ^ x_l))
        word[s] ^= int(gf.div(zeta, int(enc.open_factor[i])))
    return word


# selection

def reliability_metric(llr, word):
    """Sum of |LLR| over bits where word differs from the hard decisions; smaller is better."""
    llr = np.asarray(llr, dtype=np.int64)
    bits = (np.asarray(word, dtype=np.int64)[:, None] >> np.arange(8)) & 1
    hard_bits = (llr < 0).astype(np.int64)
    return int((np.abs(llr) * (bits != hard_bits)).sum())


def select(llr, words):
    """Index of the word with the smallest metric, first found on ties, or None."""
    best = None
    for i, word in enumerate(words):
        metric = reliability_metric(llr, word)
        if best is None or metric < best[1]:
            best = (i, metric)
    return best


# passes

@dataclass
class PassTrace:
    list_size: int
    budget: int
    cost: int
    m_r: int
    constraints: int
    issued: int
    instantiated: list
    assign_stop: str
    reused: bool
    mult: np.ndarray
    series: list = dataclass_field(default_factory=list)
    candidates: list = dataclass_field(default_factory=list)
    dropped: int = 0
    winner: int = None
    winner_metric: int = None
    winner_distance: int = None


@dataclass
class SoftResult:
    status: str
    word: list
    list_size: int
    passes: int
    corrected: int
    trace: list


def soft_decode(llr, prof, hard_syndromes=None):
    prof = Profile.coerce(prof)
    prof.check()
    llr = np.asarray(llr, dtype=np.int64)
    if llr.shape != (prof.n, 8):
        raise ValueError("llr must be (n, 8)")
    code = Code(prof.poly, prof.fcr, prof.n, prof.k)

    rel = reliabilities(llr)
    order = sort_positions(rel)
    hard = rel.hard
    if hard_syndromes is None:
        syndromes = code.syndromes(hard)
    else:
        syndromes = np.asarray(hard_syndromes, dtype=np.int64)
    enc = reencode(code, rel, order, syndromes)
    # Rule A over the informative positions: n' = n - f and its own tau'
    if prof.erase_en:
        counted = llr.any(axis=1)
    else:
        counted = np.ones(prof.n, dtype=bool)
    informative = int(counted.sum())
    tau = agreement_threshold(informative, prof.k)

    # erasure guard: at f >= 1 a candidate may move at most n - k - 2 - f informative positions
    erasures = prof.n - informative
    guard = code.nk - 2 - erasures if prof.erase_en and prof.erasure_guard and erasures >= 1 else None

    trace = []
    passes = 0
    previous = None
    released = None
    for list_size in range(1, prof.max_list + 1):
        budget = pass_budget(prof.budget, prof.k, list_size)
        assignment = assign(rel, order, prof.k, list_size, budget)
        _, _, instantiated, _ = basis_plan(prof.k, assignment.m_r, list_size,
                                           assignment.constraints)
        reuse = (previous is not None
                 and np.array_equal(previous.mult, assignment.mult)
                 and previous.instantiated == instantiated)
        entry = PassTrace(list_size, budget, assignment.cost, assignment.m_r,
                          assignment.constraints, 0, instantiated, assignment.stop,
                          reuse, assignment.mult)
        if reuse:
            entry.issued = previous.issued
            entry.series = previous.series
            entry.candidates = previous.candidates
            entry.dropped = previous.dropped
        else:
            passes += 1
            interp = interpolate(code, rel, order, assignment, enc, list_size)
            entry.issued = len(interp.constraints)
            entry.series = factor(code, interp.elements[interp.chosen])
            for series in entry.series:
                word = rebuild(code, enc, series)
                if word is None or np.any(code.syndromes(word)):
                    entry.dropped += 1
                    continue
                if guard is not None and int(np.count_nonzero((word != hard) & counted)) > guard:
                    entry.dropped += 1
                    continue
                entry.candidates.append(word)

        best = select(llr, entry.candidates)
        winner_word = None
        if best is not None:
            entry.winner, entry.winner_metric = best
            winner_word = entry.candidates[best[0]]
            entry.winner_distance = int(np.count_nonzero((winner_word != hard) & counted))
            # the released word is the best winner over the passes so far, earlier on ties
            if released is None or entry.winner_metric < released[1]:
                released = (winner_word, entry.winner_metric)
        trace.append(entry)

        if prof.stop_rule == "A":
            stop = best is not None and entry.winner_distance <= informative - tau
        else:
            prev_word = None
            if previous is not None and previous.winner is not None:
                prev_word = previous.candidates[previous.winner]
            stop = (winner_word is not None and prev_word is not None
                    and np.array_equal(winner_word, prev_word))
        previous = entry
        if stop:
            break

    if released is None:
        return SoftResult("FAILED", [int(v) for v in hard], trace[-1].list_size, passes, 0, trace)
    corrected = int(np.count_nonzero(released[0] != hard))
    return SoftResult("OK", [int(v) for v in released[0]], trace[-1].list_size, passes,
                      corrected, trace)


# results by word and profile for the rest of the process
_decoded = {}


def soft_decode_memo(llr, prof, hard_syndromes=None):
    """soft_decode, answered from memory for a word and profile seen before in this process.

    Benches decode a word when they choose it and again when it passes the
    model, and the soft pass is the model's slowest step. Each caller gets its
    own copy. Probes that patch this module call soft_decode, which never reads
    the memory.
    """
    prof = Profile.coerce(prof)
    llr = np.asarray(llr, dtype=np.int64)
    syndromes = None if hard_syndromes is None else tuple(int(v) for v in hard_syndromes)
    key = (llr.shape, llr.tobytes(), astuple(prof), syndromes)
    if key not in _decoded:
        _decoded[key] = soft_decode(llr, prof, hard_syndromes)
    return copy.deepcopy(_decoded[key])
