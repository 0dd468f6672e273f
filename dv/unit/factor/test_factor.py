"""Factorizer against the soft pass model's factor step."""

import importlib.util
import random
import sys

# A stray coverage folder under dv/ (ignored by git) shadows the coverage
# package that numba probes while galois loads, so we hide it first.
_coverage = importlib.util.find_spec("coverage")
if _coverage is not None and _coverage.origin is None:
    sys.modules["coverage"] = None

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from model import soft_pass as sp  # noqa: E402
from sizes import scaled  # noqa: E402

import factor_env as env  # noqa: E402

CLOCK_NS = 10
CYCLE_LIMIT = 200000
COMPONENTS = 5
BLOCKS = 8
BLOCK_COEFFS = 32
SERIES = [("done", 1, 1), ("count", 3, 1), ("parity_error", 1, 1), ("terms", 8, 32)]


class Bench:
    def __init__(self, dut, ready_rate=1.0):
        self.dut = dut
        self.ready_rate = ready_rate

    async def start(self):
        dut = self.dut
        # Reset goes low before the first clock edge, so no edge samples the
        # flops' random start state with the reset high
        dut.rst_n.value = 0
        for name in env.INPUTS:
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        await Timer(3 * CLOCK_NS, unit="ns")
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def write_element(self, element):
        dut = self.dut
        for component in range(COMPONENTS):
            for block in range(BLOCKS):
                coeffs = [0] * BLOCK_COEFFS
                if component < element.shape[0]:
                    coeffs = element[component, block * BLOCK_COEFFS:(block + 1) * BLOCK_COEFFS]
                dut.tb_poly_wr_en.value = 1
                dut.tb_poly_wr_component.value = component
                dut.tb_poly_wr_block.value = block
                dut.tb_poly_wr_data.value = env.pack_array(coeffs, 8)
                await FallingEdge(dut.clk)
        dut.tb_poly_wr_en.value = 0

    async def factor(self, poly, nk, top_component):
        """Run one command; returns the series, the end beat and the cycles
        from the command to the end beat."""
        dut = self.dut
        dut.cmd_poly.value = poly & 0xFF
        dut.cmd_nk.value = nk
        dut.cmd_top_component.value = top_component
        dut.cmd_valid.value = 1
        while True:
            await Timer(1, unit="ns")
            taken = int(dut.cmd_ready.value)
            await FallingEdge(dut.clk)
            if taken:
                break
        dut.cmd_valid.value = 0
        dut.cmd_nk.value = random.getrandbits(6)
        dut.cmd_top_component.value = random.getrandbits(3)
        cycles = 1
        series = []
        problems = []
        held = None
        while True:
            take = int(random.random() < self.ready_rate)
            dut.series_ready.value = take
            await Timer(1, unit="ns")
            if int(dut.series_valid.value):
                beat = int(dut.series.value)
                if held is not None and beat != held:
                    problems.append("series beat changed while held")
                held = beat
                if take:
                    fields = env.unpack(beat, SERIES)
                    held = None
                    if fields["done"]:
                        await FallingEdge(dut.clk)
                        dut.series_ready.value = 0
                        return series, fields, cycles, problems
                    series.append((fields["count"], fields["terms"][:nk]))
            await FallingEdge(dut.clk)
            cycles += 1
            if cycles >= CYCLE_LIMIT:
                core = dut.u_factor
                state = {name: int(getattr(core, name).value) for name in
                         ("state_q", "level_q", "target_q", "window_q", "search_pending_q")}
                raise AssertionError(f"factorizer never finished, {state}")


async def check(bench, code, element, top_component, label):
    """Compare the series of one polynomial with the model. Returns cycles."""
    want = sp.factor(code, element)
    await bench.write_element(element)
    got, end, cycles, problems = await bench.factor(code.gf.poly, code.nk, top_component)
    if [terms for _, terms in got] != [[int(v) for v in s] for s in want]:
        problems.append(f"series {[terms for _, terms in got]}, model {want}")
    if [count for count, _ in got] != list(range(len(got))):
        problems.append(f"series numbers {[count for count, _ in got]}")
    if end["count"] != len(want):
        problems.append(f"end count {end['count']}, model {len(want)}")
    if end["parity_error"]:
        problems.append("parity error reported")
    if problems:
        for line in problems[:10]:
            bench.dut._log.error(f"{label}: {line}")
    assert not problems, f"{label}: {len(problems)} mismatches"
    bench.dut._log.info(f"{label}: {len(want)} series, {cycles} cycles")
    return len(want), cycles


def numpy_rng():
    return np.random.default_rng(random.getrandbits(32))


def random_code(rng, n_low=24, n_high=64):
    n = int(rng.integers(n_low, n_high + 1))
    nk = int(rng.choice(range(2, min(32, n - 1) + 1, 2)))
    poly = int(rng.choice(env.FIELD_POLYS))
    return sp.Code(poly, int(rng.integers(0, 4)), n, n - nk)


async def model_word(bench, rng, code, list_size, budget, sigma, label, llr=None):
    if llr is None:
        llr, _ = env.noisy_llrs(code, rng, sigma)
    _, _, _, _, interp = env.pass_polynomial(code, llr, list_size, budget)
    element = interp.elements[interp.chosen]
    return await check(bench, code, element, max(interp.instantiated), label)


@cocotb.test()
async def test_model_short_words(dut):
    """Pass polynomials of noisy words at n = 24 to 64, every list size."""
    bench = Bench(dut, ready_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    found = 0
    # 10 words in CI, 24 in make regress
    words = scaled(24, 10)
    for word in range(words):
        code = random_code(rng)
        list_size = 1 + word % 4
        budget = int(rng.choice([code.k + 8, 256, 640, 2047]))
        sigma = float(rng.uniform(0.45, 0.75))
        count, _ = await model_word(bench, rng, code, list_size, budget, sigma,
                                    f"word {word} RS({code.n},{code.k}) L {list_size} B {budget}")
        found += count
    dut._log.info(f"{found} series over {words} words")


@cocotb.test()
async def test_rs255_223(dut):
    """RS(255,223) pass polynomials at L = 1 (cost 256) and L = 4 (cost 640)."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 255, 223)
    for word in range(3):
        llr = env.channel_llrs(code, rng, 5.5, code.t - 2 + 2 * word, code.t + 2 * word)
        for list_size, budget in ((1, 256), (4, 640)):
            await model_word(bench, rng, code, list_size, budget, None,
                             f"RS(255,223) word {word} L {list_size}", llr)


@cocotb.test()
async def test_rs40_32(dut):
    """RS(40,32) at budget 640, the rescue operating point, every list size."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    for word in range(3):
        llr = env.channel_llrs(code, rng, 6.2, code.t + 1, code.t + 3)
        for list_size in (1, 2, 3, 4):
            await model_word(bench, rng, code, list_size, 640, None,
                             f"RS(40,32) word {word} L {list_size}", llr)


@cocotb.test()
async def test_k1(dut):
    """k = 1 with n = 2t + 1."""
    bench = Bench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    for word, n in enumerate((3, 9, 17, 33)):
        code = sp.Code(0x11D, 1, n, 1)
        await model_word(bench, rng, code, 1 + word % 4, 2047, 0.7, f"k = 1 RS({n},1)")


@cocotb.test()
async def test_no_roots(dut):
    """Polynomials whose tree dies at the root or part way down."""
    bench = Bench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    for word in range(6):
        code = random_code(rng)
        top = int(rng.integers(1, 5))
        element = np.zeros((top + 1, sp.POLY_COEFFS), dtype=np.int64)
        degree = int(rng.integers(8, 60))
        element[:, :degree + 1] = rng.integers(0, 256, size=(top + 1, degree + 1))
        element[0, degree] = 0 if word % 2 else int(rng.integers(1, 256))
        count, _ = await check(bench, code, element, top, f"random polynomial {word} top {top}")
        assert word % 2 or count == 0


@cocotb.test()
async def test_repeated_root(dut):
    """(v z + f)^2 (v z + g) and (v z + f)^3, so P(0, z) has a repeated root at
    every node and the strip is larger than one."""
    bench = Bench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    for word in range(4):
        code = random_code(rng, 30, 64)
        gf = code.gf
        v_poly = np.concatenate([rng.integers(0, 256, size=int(rng.integers(3, 20))), [1]])
        f_poly = env.rational_root(gf, rng, v_poly)
        g_poly = env.rational_root(gf, rng, v_poly)
        factor = [f_poly, v_poly]
        if word % 2:
            factors = [factor, factor, factor]
        else:
            factors = [factor, factor, [g_poly, v_poly]]
        top = 3 + int(rng.integers(0, 2))
        element = env.bivariate_product(gf, factors, top + 1)
        count, _ = await check(bench, code, element, top, f"repeated root {word}")
        assert count >= 1


@cocotb.test()
async def test_shared_prefix(dut):
    """Up to four rational roots whose series agree on a long prefix, so the
    walk branches deep and replays from the root."""
    bench = Bench(dut, ready_rate=0.5)
    await bench.start()
    rng = numpy_rng()
    for word in range(6):
        code = random_code(rng, 40, 64)
        gf = code.gf
        roots = 2 + word % 3
        v_poly = np.concatenate([rng.integers(0, 256, size=int(rng.integers(10, 50)) // roots), [1]])
        base = env.rational_root(gf, rng, v_poly)
        factors = []
        for _ in range(roots):
            low = int(rng.integers(1, max(2, len(base) // 2)))
            factors.append([env.rational_root(gf, rng, v_poly, (base, low)), v_poly])
        element = env.bivariate_product(gf, factors, roots + 1)
        count, _ = await check(bench, code, element, roots, f"shared prefix {word} roots {roots}")
        assert count >= 1
