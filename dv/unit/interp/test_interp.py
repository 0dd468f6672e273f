"""Interpolation engine against the soft pass model's interpolate step."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from model import channel
from model import soft_pass as sp
from sizes import scaled

CLOCK_NS = 10
CYCLE_LIMIT = 40000
ELEMENTS = 5
CHUNKS = 8
CHUNK_LANES = 32
COEFFS = 256

ITEM_ROOT = 0
ITEM_POINT = 1
ITEM_COMPONENT = 2

# Primitive field polynomials of degree 8
POLYS = [0x11D, 0x12B, 0x12D, 0x14D, 0x15F, 0x163, 0x165, 0x169, 0x171, 0x187, 0x18D, 0x1A9,
         0x1C3, 0x1CF, 0x1E7, 0x1F5]

# Packed result, most significant field first
RESULT = [("chosen", 3, 1), ("weighted_degree", 11, ELEMENTS), ("offset", 9, ELEMENTS),
          ("length", 9, ELEMENTS), ("pivots", 8, 1)]

# Interpolation cycle budget at RS(255,223), by (L, budget)
PLAN_CYCLES = {(1, 256): 800, (4, 640): 5500}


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


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# Word and pass generation from the model's earlier steps

def random_llrs(rng, n, style):
    if style == "wide":
        return rng.integers(-128, 128, size=(n, 8))
    if style == "narrow":
        return rng.integers(-4, 5, size=(n, 8))
    if style == "awgn":
        symbols = rng.integers(0, 256, size=n)
        return np.clip(channel.awgn_llrs(symbols, rng.uniform(0.6, 1.0), rng) * rng.integers(1, 5),
                       -128, 127)
    llr = rng.integers(-60, 61, size=(n, 8))
    weak = rng.random((n, 8)) < 0.2
    llr[weak] = rng.integers(-3, 4, size=int(weak.sum()))
    return llr


class Pass:
    """One interpolation problem and the model's answer."""

    def __init__(self, poly, fcr, llr, k, list_size, budget):
        n = len(llr)
        self.code = sp.Code(poly, fcr, n, k)
        self.poly = poly
        self.list_size = list_size
        rel = sp.reliabilities(llr)
        order = sp.sort_positions(rel)
        syndromes = self.code.syndromes(rel.hard)
        enc = sp.reencode(self.code, rel, order, syndromes)
        self.assignment = sp.assign(rel, order, k, list_size, sp.pass_budget(budget, k, list_size))
        a = self.assignment
        _, self.base, self.instantiated, self.need = sp.basis_plan(k, a.m_r, list_size,
                                                                   a.constraints)
        self.constraints = sp.constraint_list(self.code, rel, order, a, enc, self.instantiated)
        self.model = sp.interpolate(self.code, rel, order, a, enc, list_size)
        self.roots = []
        if max(self.instantiated) > a.m_r:
            self.roots = [int(x) for x in self.code.x[enc.r_positions]]

        # Component layout of the spec, in j order
        self.length = [0] * ELEMENTS
        for j in self.instantiated:
            self.length[j] = self.base[j] + a.constraints + 1
        self.offset = [sum(self.length[:j]) for j in range(ELEMENTS)]

    @property
    def kinds(self):
        return {con.kind for con in self.constraints}

    def items(self):
        out = [(ITEM_ROOT, x, 0, 0, 0) for x in self.roots]
        for con in self.constraints:
            kind = ITEM_POINT if con.kind == "point" else ITEM_COMPONENT
            out.append((kind, con.x, con.y, con.r, con.s))
        return out

    def flat(self, j):
        """Expected memory of element j in the spec's layout."""
        memory = np.zeros(COEFFS, dtype=np.int64)
        element = self.model.elements[j]
        for c in self.instantiated:
            memory[self.offset[c]:self.offset[c] + self.length[c]] = element[c][:self.length[c]]
        return memory

    def label(self):
        a = self.assignment
        return (f"RS({self.code.n},{self.code.k}) poly 0x{self.poly:x} L {self.list_size} "
                f"m_R {a.m_r} K {a.constraints} issued {len(self.constraints)} "
                f"elements {self.instantiated}")


class Bench:
    def __init__(self, dut, item_rate=1.0, ready_rate=1.0):
        self.dut = dut
        self.item_rate = item_rate
        self.ready_rate = ready_rate

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
        for name in ("cmd_valid", "item_valid", "result_ready", "rd_en", "cmd_poly", "cmd_k",
                     "cmd_m_r", "cmd_list_size", "cmd_constraints", "cmd_instantiated",
                     "cmd_roots", "cmd_issued", "item_kind", "item_x", "item_y", "item_r",
                     "item_s", "rd_element", "rd_chunk"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(3 * CLOCK_NS, unit="ns")
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def feed(self, items):
        dut = self.dut
        index = 0
        while index < len(items):
            offer = random.random() < self.item_rate
            dut.item_valid.value = int(offer)
            kind, x, y, r, s = items[index]
            dut.item_kind.value = kind
            dut.item_x.value = x
            dut.item_y.value = y
            dut.item_r.value = r
            dut.item_s.value = s
            await Timer(1, unit="ns")
            fire = offer and int(dut.item_ready.value)
            await FallingEdge(dut.clk)
            if fire:
                index += 1
        dut.item_valid.value = 0

    async def quiet_cycles(self, cycles):
        """Sleep to the cycle in which the result turns valid, or to the cycle limit; returns
        the cycles slept through."""
        dut = self.dut
        start = get_sim_time("ns")
        await First(RisingEdge(dut.result_valid),
                    Timer(max(1, CYCLE_LIMIT - cycles) * CLOCK_NS, unit="ns"))
        await FallingEdge(dut.clk)
        skipped = round((get_sim_time("ns") - start) / CLOCK_NS) - 1
        # The ready values of the skipped cycles are drawn too, so that later cycles get the
        # same backpressure as in a cycle-by-cycle run
        for _ in range(skipped):
            random.random()
        return skipped

    async def run(self, job):
        """Command, items and result of one pass; returns the result, cycles and memories."""
        dut = self.dut
        a = job.assignment
        mask = sum(1 << j for j in job.instantiated)
        fields = {"cmd_poly": job.poly & 0xFF, "cmd_k": job.code.k, "cmd_m_r": a.m_r,
                  "cmd_list_size": job.list_size, "cmd_constraints": a.constraints,
                  "cmd_instantiated": mask, "cmd_roots": len(job.roots),
                  "cmd_issued": len(job.constraints)}
        for name, value in fields.items():
            getattr(dut, name).value = value
        dut.cmd_valid.value = 1
        while True:
            await Timer(1, unit="ns")
            fire = int(dut.cmd_ready.value)
            await FallingEdge(dut.clk)
            if fire:
                break
        dut.cmd_valid.value = 0
        for name in fields:
            getattr(dut, name).value = random.getrandbits(len(getattr(dut, name)))

        feeder = cocotb.start_soon(self.feed(job.items()))
        cycles = 1
        first_valid = None
        held = None
        problems = []
        while True:
            take = int(random.random() < self.ready_rate)
            dut.result_ready.value = take
            await Timer(1, unit="ns")
            valid = int(dut.result_valid.value)
            if valid:
                value = int(dut.result.value)
                if first_valid is None:
                    first_valid = cycles
                elif value != held:
                    problems.append("result changed while held")
                held = value
            if not valid and feeder.done():
                cycles += await self.quiet_cycles(cycles + 1)
            else:
                await FallingEdge(dut.clk)
            cycles += 1
            if valid and take:
                break
            assert cycles < CYCLE_LIMIT, f"{job.label()}: no result"
        dut.result_ready.value = 0
        await feeder

        memories = {}
        for j in range(ELEMENTS):
            words = []
            for chunk in range(CHUNKS):
                dut.rd_en.value = 1
                dut.rd_element.value = j
                dut.rd_chunk.value = chunk
                await FallingEdge(dut.clk)
                data = int(dut.rd_data.value)
                words += [(data >> (8 * lane)) & 0xFF for lane in range(CHUNK_LANES)]
            memories[j] = np.array(words, dtype=np.int64)
        dut.rd_en.value = 0
        return unpack(held, RESULT), first_valid, memories, problems


def compare(job, result, memories):
    problems = []
    model = job.model
    if result["chosen"] != model.chosen:
        problems.append(f"chosen {result['chosen']}, model {model.chosen}")
    if result["pivots"] != model.pivots:
        problems.append(f"pivots {result['pivots']}, model {model.pivots}")
    for j in job.instantiated:
        got = signed(result["weighted_degree"][j], 11)
        if got != model.weighted_degree[j]:
            problems.append(f"element {j}: weighted degree {got}, model {model.weighted_degree[j]}")
        if result["offset"][j] != job.offset[j] or result["length"][j] != job.length[j]:
            problems.append(f"component {j}: offset {result['offset'][j]} length "
                            f"{result['length'][j]}, spec layout {job.offset[j]} {job.length[j]}")
        want = job.flat(j)
        bad = np.nonzero(memories[j] != want)[0]
        if len(bad):
            problems.append(f"element {j}: {len(bad)} coefficients differ, first at {int(bad[0])} "
                            f"({int(memories[j][bad[0]])}, model {int(want[bad[0]])})")
    return problems


async def check(bench, job):
    result, cycles, memories, problems = await bench.run(job)
    problems += compare(job, result, memories)
    if problems:
        for line in problems[:12]:
            bench.dut._log.error(f"{job.label()}: {line}")
    assert not problems, f"{job.label()}: {len(problems)} mismatches"
    return cycles


def numpy_rng():
    return np.random.default_rng(random.getrandbits(32))


def random_code(rng, n_low=24, n_high=64):
    n = int(rng.integers(n_low, n_high + 1))
    nk = int(rng.choice(range(2, min(32, n - 1) + 1, 2)))
    return n, n - nk


def random_pass(rng, list_size=None, budget=None, code=None):
    n, k = code if code else random_code(rng)
    style = ("wide", "narrow", "awgn", "mixed")[int(rng.integers(4))]
    llr = random_llrs(rng, n, style)
    if list_size is None:
        list_size = int(rng.integers(1, 5))
    if budget is None:
        picks = [max(0, k - 1), k, k + int(rng.integers(1, 40)), 256, 640, 2047,
                 int(rng.integers(0, 2048))]
        budget = picks[int(rng.integers(len(picks)))]
    poly = POLYS[int(rng.integers(len(POLYS)))]
    return Pass(poly, int(rng.integers(0, 4)), llr, k, list_size, budget)


@cocotb.test()
async def test_random_short(dut):
    """Random passes at n = 24 to 64, every list size, random field and backpressure."""
    bench = Bench(dut, item_rate=0.6, ready_rate=0.5)
    await bench.start()
    rng = numpy_rng()
    seen = set()
    # 15 passes in CI, 40 in make regress
    for _ in range(scaled(40, 15)):
        job = random_pass(rng)
        await check(bench, job)
        seen.add(job.assignment.m_r)
    dut._log.info(f"m_R values seen: {sorted(seen)}")


@cocotb.test()
async def test_plan_corners(dut):
    """Passes picked for m_R = 0, 1 and 2, component constraints, roots of v and the
    single-chunk layout whose root sweeps follow each other on one chunk."""
    bench = Bench(dut, item_rate=0.8, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    wanted = {"m_r 0", "m_r 1", "m_r 2", "component", "point", "roots", "roots at m_r 1",
              "element 3", "element 4", "no constraints", "k 1", "v squared in one chunk"}
    found = set()
    for attempt in range(3000):
        if found >= wanted:
            break
        if attempt % 5 == 0:
            nk = int(rng.choice([2, 4, 6]))
            code = (nk + 1, 1)
        else:
            code = None
        job = random_pass(rng, code=code)
        tags = {f"m_r {job.assignment.m_r}"} | job.kinds
        if job.roots:
            tags.add("roots")
            if job.assignment.m_r == 1:
                tags.add("roots at m_r 1")
        tags |= {f"element {j}" for j in job.instantiated}
        if not job.constraints:
            tags.add("no constraints")
        if job.code.k == 1:
            tags.add("k 1")
        if max(job.instantiated) - job.assignment.m_r >= 2 and sum(job.length) <= CHUNK_LANES:
            tags.add("v squared in one chunk")
        if tags & (wanted - found):
            await check(bench, job)
            found |= tags & wanted
    assert found >= wanted, f"cases never drawn: {sorted(wanted - found)}"


@cocotb.test()
async def test_rs255_223(dut):
    """RS(255,223) at the plan's operating points, cycles against the plan."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    worst = {key: 0 for key in PLAN_CYCLES}
    for word in range(2):
        llr = random_llrs(rng, 255, ("awgn", "mixed")[word])
        for list_size, budget in PLAN_CYCLES:
            job = Pass(0x11D, 1, llr, 223, list_size, budget)
            cycles = await check(bench, job)
            issued = max(1, len(job.constraints))
            dut._log.info(f"{job.label()}: {cycles} cycles, {cycles / issued:.1f} per constraint, "
                          f"{job.model.pivots} pivots")
            worst[(list_size, budget)] = max(worst[(list_size, budget)], cycles)
    over = [f"L {key[0]} B {key[1]}: {worst[key]} cycles, plan {PLAN_CYCLES[key]}"
            for key in PLAN_CYCLES if worst[key] > PLAN_CYCLES[key]]
    assert not over, "over the plan: " + "; ".join(over)


@cocotb.test()
async def test_n40_cycles(dut):
    """RS(40,32) at budget 640 and every list size, with the cycles logged."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    for word in range(2):
        llr = random_llrs(rng, 40, ("awgn", "mixed")[word])
        for list_size in (1, 2, 3, 4):
            job = Pass(0x11D, 1, llr, 32, list_size, 640)
            cycles = await check(bench, job)
            issued = max(1, len(job.constraints))
            dut._log.info(f"{job.label()}: {cycles} cycles, {cycles / issued:.1f} per constraint, "
                          f"{job.model.pivots} pivots")


@cocotb.test()
async def test_rs255_budgets(dut):
    """RS(255,223) below k (m_R = 0, g_0 alone), at k and at the largest budget."""
    bench = Bench(dut, item_rate=0.7, ready_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    llr = random_llrs(rng, 255, "mixed")
    for list_size, budget in ((1, 100), (2, 222), (3, 223), (2, 2047)):
        job = Pass(POLYS[int(rng.integers(len(POLYS)))], 0, llr, 223, list_size, budget)
        cycles = await check(bench, job)
        dut._log.info(f"{job.label()}: {cycles} cycles")
