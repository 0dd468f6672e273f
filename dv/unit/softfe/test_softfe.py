"""Front end, sort and multiplicity assignment against the soft pass model's step functions."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model import channel, encoder, profiles
from model import soft_pass as sp
from sizes import scaled

CLOCK_NS = 10
CANDIDATES = 4
RET_SLOTS = 16
CYCLE_LIMIT = 20000

# Packed struct layouts, most significant field first
REL_ENTRY = [("cand", 8, 4), ("penalty", 15, 4), ("normalizer", 8, 1)]
LIST_ENTRY = [("position", 8, 1), ("normalizer", 8, 1)]
RESULT = [("pass_budget", 11, 1), ("cost", 11, 1), ("m_r", 6, 1), ("constraints", 8, 1),
          ("stop_capacity", 1, 1), ("steps", 11, 1), ("parity_error", 1, 1)]
ROW = [("rank", 8, 1), ("mult", 6, 4), ("last", 1, 1)]

# Stage cycle budget at RS(255,223), per pass
PLAN_FRONT_SORT = 700
PLAN_ASSIGN = {(1, 256): 400, (4, 640): 1500}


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


def llr_word(llr):
    """64-bit retention word, bit LLR b in byte b."""
    word = 0
    for b, q in enumerate(llr):
        word |= (int(q) & 0xFF) << (8 * b)
    return word


# Word generators

def random_llrs(rng, n, style):
    if style == "wide":
        return rng.integers(-128, 128, size=(n, 8))
    if style == "narrow":
        return rng.integers(-4, 5, size=(n, 8))
    if style == "awgn":
        symbols = rng.integers(0, 256, size=n)
        return np.clip(channel.awgn_llrs(symbols, rng.uniform(0.6, 1.0), rng) * rng.integers(1, 5), -128, 127)
    # mixed: mostly strong with a few weak bits, as after combining
    llr = rng.integers(-60, 61, size=(n, 8))
    weak = rng.random((n, 8)) < 0.2
    llr[weak] = rng.integers(-3, 4, size=int(weak.sum()))
    return llr


def codeword_llrs(rng, n, k, weak_positions, magnitude=24):
    prof = profiles.CompiledProfile(profiles.ProfileFields(poly=0x1D, fcr=1, n=n, k=k, depth=1,
                                                           budget=256, max_list=4))
    message = [int(v) for v in rng.integers(0, 256, size=k)]
    word = encoder.encode(prof, message)
    code = sp.Code(0x11D, 1, n, k)
    assert not np.any(code.syndromes(word)), "encoder output is not a codeword"
    llr = channel.clean_llrs(word, magnitude)
    for position in rng.choice(n, size=weak_positions, replace=False):
        bits = rng.choice(8, size=rng.integers(1, 4), replace=False)
        llr[position, bits] = np.sign(llr[position, bits]) * rng.integers(0, 3, size=len(bits))
    return llr


def random_code(rng, n_low=24, n_high=64):
    n = int(rng.integers(n_low, n_high + 1))
    nk = int(rng.choice(range(2, min(32, n - 1) + 1, 2)))
    return n, n - nk


def budgets_for(rng, k):
    picks = [0, max(0, k - 1), k, k + 1, 256, 640, 2047, int(rng.integers(0, 2048))]
    return [min(2047, b) for b in picks]


class Bench:
    def __init__(self, dut, ready_rate=1.0):
        self.dut = dut
        self.ready_rate = ready_rate
        self.failures = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("tb_ret_wr_en", "fe_cmd_valid", "fe_done_ready", "sort_cmd_valid",
                     "sort_done_ready", "assign_cmd_valid", "assign_result_ready",
                     "assign_row_ready", "tb_rel_rd_en", "tb_list_rd_en", "assign_clear"):
            getattr(dut, name).value = 0
        for name in ("tb_ret_wr_addr", "tb_ret_wr_data", "fe_cmd_n", "fe_cmd_slot", "sort_cmd_n",
                     "assign_cmd_n", "assign_cmd_k", "assign_cmd_budget", "assign_cmd_list_size",
                     "tb_rel_rd_addr", "tb_list_rd_addr"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(3 * CLOCK_NS, unit="ns")
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def ready(self):
        return int(random.random() < self.ready_rate)

    async def write_word(self, llr):
        dut = self.dut
        for position, row in enumerate(llr):
            dut.tb_ret_wr_en.value = 1
            dut.tb_ret_wr_addr.value = position
            dut.tb_ret_wr_data.value = llr_word(row)
            await FallingEdge(dut.clk)
        dut.tb_ret_wr_en.value = 0
        await FallingEdge(dut.clk)

    async def command(self, valid, ready, fields):
        """Offer a command until it is taken; returns the cycle count spent."""
        dut = self.dut
        for name, value in fields.items():
            getattr(dut, name).value = value
        valid.value = 1
        cycles = 0
        while True:
            await Timer(1, unit="ns")
            fire = int(ready.value)
            await FallingEdge(dut.clk)
            cycles += 1
            if fire:
                break
            assert cycles < CYCLE_LIMIT, f"{valid._name} never taken"
        valid.value = 0
        for name in fields:
            getattr(dut, name).value = random.getrandbits(len(getattr(dut, name)))
        return cycles

    async def response(self, valid, ready, payloads):
        """Take one response under random backpressure. Returns the payload
        values, the cycles until valid first rose and the problems seen."""
        dut = self.dut
        cycles = 0
        first_valid = None
        held = None
        while True:
            take = self.ready()
            ready.value = take
            await Timer(1, unit="ns")
            if int(valid.value):
                values = tuple(int(p.value) for p in payloads)
                if first_valid is None:
                    first_valid = cycles
                elif values != held:
                    self.failures.append(f"{valid._name}: payload changed while held")
                held = values
            await FallingEdge(dut.clk)
            cycles += 1
            if first_valid is not None and take:
                ready.value = 0
                return held, first_valid
            assert cycles < CYCLE_LIMIT, f"{valid._name} never came"

    async def run_frontend(self, n, slot):
        dut = self.dut
        await self.command(dut.fe_cmd_valid, dut.fe_cmd_ready, {"fe_cmd_n": n, "fe_cmd_slot": slot})
        (parity,), cycles = await self.response(dut.fe_done_valid, dut.fe_done_ready,
                                                [dut.fe_done_parity_error])
        return parity, cycles + 1

    async def run_sort(self, n):
        dut = self.dut
        await self.command(dut.sort_cmd_valid, dut.sort_cmd_ready, {"sort_cmd_n": n})
        (parity,), cycles = await self.response(dut.sort_done_valid, dut.sort_done_ready,
                                                [dut.sort_done_parity_error])
        return parity, cycles + 1

    async def run_assign(self, n, k, budget, list_size):
        dut = self.dut
        await self.command(dut.assign_cmd_valid, dut.assign_cmd_ready,
                           {"assign_cmd_n": n, "assign_cmd_k": k, "assign_cmd_budget": budget,
                            "assign_cmd_list_size": list_size})
        (result,), cycles = await self.response(dut.assign_result_valid, dut.assign_result_ready,
                                                [dut.assign_result])
        rows = []
        while True:
            (row,), _ = await self.response(dut.assign_row_valid, dut.assign_row_ready, [dut.assign_row])
            row = unpack(row, ROW)
            rows.append(row)
            if row["last"] or len(rows) > n:
                break
        return unpack(result, RESULT), rows, cycles + 1

    async def read_ram(self, enable, address, data, count, layout):
        dut = self.dut
        out = []
        for index in range(count):
            enable.value = 1
            address.value = index
            await FallingEdge(dut.clk)
            out.append(unpack(int(data.value), layout))
        enable.value = 0
        return out


def assign_problems(rel, order, k, list_size, budget, result, rows):
    """Differences between one assignment pass and the model."""
    n = len(order)
    problems = []
    pass_budget = sp.pass_budget(budget, k, list_size)
    ref = sp.assign(rel, order, k, list_size, pass_budget)
    tag = f"L {list_size} B {budget}"
    want = {"pass_budget": pass_budget, "cost": ref.cost, "m_r": ref.m_r,
            "constraints": ref.constraints, "stop_capacity": int(ref.stop == "capacity"),
            "steps": ref.steps, "parity_error": 0}
    for name, value in want.items():
        if result[name] != value:
            problems.append(f"{tag}: {name} {result[name]}, model {value}")
    if [row["rank"] for row in rows] != list(range(n)):
        problems.append(f"{tag}: rows came for ranks {[row['rank'] for row in rows]}")
    for row in rows:
        rank = row["rank"]
        if rank < n:
            model_row = [int(v) for v in ref.mult[order[rank]]]
            if row["mult"] != model_row:
                problems.append(f"{tag}: rank {rank} multiplicities {row['mult']}, model {model_row}")
    if sum(m * (m + 1) // 2 for row in rows for m in row["mult"]) != result["cost"]:
        problems.append(f"{tag}: the rows do not add up to the cost")
    return problems


async def check_word(bench, llr, k, passes, label):
    """Run one word through the three units and compare every output with
    the model. passes is a list of (list size, budget). Returns the cycles."""
    dut = bench.dut
    n = len(llr)
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    problems = []

    await bench.write_word(llr)
    slot = random.randrange(RET_SLOTS)
    parity, fe_cycles = await bench.run_frontend(n, slot)
    if parity:
        problems.append("front end reported a parity error")

    entries = await bench.read_ram(dut.tb_rel_rd_en, dut.tb_rel_rd_addr, dut.tb_rel_rd_data, n, REL_ENTRY)
    for s, entry in enumerate(entries):
        want = ([int(v) for v in rel.candidates[s]], [int(v) for v in rel.penalty[s]], int(rel.normalizer[s]))
        got = (entry["cand"], entry["penalty"], entry["normalizer"])
        if got != want:
            problems.append(f"position {s}: candidates, penalties, normalizer {got}, model {want}")

    parity, sort_cycles = await bench.run_sort(n)
    if parity:
        problems.append("sort reported a parity error")
    listed = await bench.read_ram(dut.tb_list_rd_en, dut.tb_list_rd_addr, dut.tb_list_rd_data, n, LIST_ENTRY)
    got_order = [entry["position"] for entry in listed]
    if got_order != [int(s) for s in order]:
        problems.append(f"sorted order {got_order}, model {[int(s) for s in order]}")
    for rank, entry in enumerate(listed):
        if entry["normalizer"] != int(rel.normalizer[order[rank]]):
            problems.append(f"rank {rank}: key {entry['normalizer']}, model {int(rel.normalizer[order[rank]])}")

    assign_cycles = {}
    for list_size, budget in passes:
        result, rows, cycles = await bench.run_assign(n, k, budget, list_size)
        assign_cycles[(list_size, budget)] = cycles
        problems += assign_problems(rel, order, k, list_size, budget, result, rows)

    problems += bench.failures
    bench.failures = []
    if problems:
        for line in problems[:20]:
            dut._log.error(f"{label}: {line}")
        dut._log.error(f"{label}: LLR sums {[[int(q) for q in row] for row in llr]}")
    assert not problems, f"{label}: {len(problems)} mismatches"
    return fe_cycles, sort_cycles, assign_cycles


def numpy_rng():
    return np.random.default_rng(random.getrandbits(32))


@cocotb.test()
async def test_random_short_words(dut):
    """Random words at n = 24 to 64 with every list size and a spread of budgets."""
    bench = Bench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    # 10 words in CI, 24 in make regress
    for word in range(scaled(24, 10)):
        n, k = random_code(rng)
        style = ("wide", "narrow", "awgn", "mixed")[word % 4]
        llr = random_llrs(rng, n, style)
        budgets = budgets_for(rng, k)
        passes = [(list_size, budgets[int(rng.integers(len(budgets)))]) for list_size in (1, 2, 3, 4)]
        await check_word(bench, llr, k, passes, f"word {word} RS({n},{k}) {style}")


@cocotb.test()
async def test_rs255_223(dut):
    """RS(255,223) words at the plan's operating points, with the cycles logged."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    for word in range(3):
        llr = random_llrs(rng, 255, ("awgn", "mixed", "wide")[word])
        fe, sort, assign = await check_word(bench, llr, 223, [(1, 256), (2, 640), (3, 640), (4, 640)],
                                            f"RS(255,223) word {word}")
        dut._log.info(f"RS(255,223) word {word}: front end {fe}, sort {sort}, assignment "
                      + ", ".join(f"L {key[0]} B {key[1]}: {value}" for key, value in assign.items()))


@cocotb.test()
async def test_cycle_plan_rs255(dut):
    """Cycles at RS(255,223) against the stage budget."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    worst_front = 0
    worst_assign = {key: 0 for key in PLAN_ASSIGN}
    for word in range(3):
        llr = random_llrs(rng, 255, ("awgn", "mixed", "wide")[word])
        fe, sort, assign = await check_word(bench, llr, 223, list(PLAN_ASSIGN), f"plan word {word}")
        worst_front = max(worst_front, fe + sort)
        for key in PLAN_ASSIGN:
            worst_assign[key] = max(worst_assign[key], assign[key])
    dut._log.info(f"front end and sort: {worst_front} cycles (plan {PLAN_FRONT_SORT})")
    for key, plan in PLAN_ASSIGN.items():
        dut._log.info(f"assignment L {key[0]} cost {key[1]}: {worst_assign[key]} cycles (plan {plan})")
    assert worst_front <= PLAN_FRONT_SORT, f"front end and sort take {worst_front} cycles"
    for key, plan in PLAN_ASSIGN.items():
        assert worst_assign[key] <= plan, f"assignment at {key} takes {worst_assign[key]} cycles"


@cocotb.test()
async def test_n40_cycles(dut):
    """RS(40,32) words, the rescue operating point, with the cycles logged."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    for word in range(4):
        llr = random_llrs(rng, 40, ("awgn", "mixed")[word % 2])
        fe, sort, assign = await check_word(bench, llr, 32, [(1, 640), (2, 640), (3, 640), (4, 640)],
                                            f"RS(40,32) word {word}")
        dut._log.info(f"RS(40,32) word {word}: front end {fe}, sort {sort}, assignment "
                      + ", ".join(f"L {key[0]}: {value}" for key, value in assign.items()))


@cocotb.test()
async def test_equal_reliabilities(dut):
    """Every position alike, so the sort and the greedy decide on ties alone."""
    bench = Bench(dut, ready_rate=0.8)
    await bench.start()
    rng = numpy_rng()
    for word, value in enumerate((5, -5, 0, 3, 128 - 256, 20)):
        n, k = random_code(rng)
        if word % 2:
            llr = np.full((n, 8), value)
        else:
            llr = np.full((n, 8), abs(value)) * rng.choice([-1, 1], size=(n, 8))
            llr = np.clip(llr, -128, 127)
        passes = [(list_size, budget) for list_size, budget in zip((1, 2, 3, 4), budgets_for(rng, k)[3:])]
        await check_word(bench, llr, k, passes, f"equal word {word} value {value} RS({n},{k})")


@cocotb.test()
async def test_codeword_weak_positions(dut):
    """A codeword with strong bits except at a few weak positions."""
    bench = Bench(dut, ready_rate=0.8)
    await bench.start()
    rng = numpy_rng()
    for word in range(4):
        n, k = random_code(rng, 30, 64)
        llr = codeword_llrs(rng, n, k, weak_positions=int(rng.integers(1, 6)))
        await check_word(bench, llr, k, [(1, 256), (2, 640), (3, 2047), (4, 640)], f"codeword {word} RS({n},{k})")


@cocotb.test()
async def test_k1(dut):
    """k = 1 with n = 2t + 1, where the budget is B itself and m_R climbs."""
    bench = Bench(dut, ready_rate=0.8)
    await bench.start()
    rng = numpy_rng()
    for word, n in enumerate((3, 9, 17, 33)):
        llr = random_llrs(rng, n, ("wide", "narrow", "mixed", "awgn")[word])
        passes = [(1, 2047), (2, int(rng.integers(0, 2048))), (3, 0), (4, 2047)]
        await check_word(bench, llr, 1, passes, f"k = 1 RS({n},1)")


@cocotb.test()
async def test_budget_edges(dut):
    """Budgets below, at and just above k, and the largest budget."""
    bench = Bench(dut, ready_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    n, k = 40, 32
    llr = random_llrs(rng, n, "mixed")
    passes = [(list_size, budget) for budget in (0, 1, k - 1, k, k + 1, 2047) for list_size in (1, 4)]
    await check_word(bench, llr, k, passes, "budget edges RS(40,32)")


@cocotb.test()
async def test_parity_errors(dut):
    """A bad retention word shows at the front end, a bad position word at the sort."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    n = 30
    llr = random_llrs(rng, n, "wide")
    await bench.write_word(llr)
    bad = int(rng.integers(0, n))
    word = int(dut.u_retention.mem[bad].value)
    dut.u_retention.mem[bad].value = word ^ (1 << 64)
    parity_seen = 0
    await bench.command(dut.fe_cmd_valid, dut.fe_cmd_ready, {"fe_cmd_n": n, "fe_cmd_slot": 0})
    while not int(dut.fe_done_valid.value):
        parity_seen |= int(dut.fe_parity_error.value)
        await FallingEdge(dut.clk)
    assert int(dut.fe_done_parity_error.value) == 1, "front end done without the parity flag"
    assert parity_seen, "no parity pulse from the front end"
    dut.fe_done_ready.value = 1
    await FallingEdge(dut.clk)
    dut.fe_done_ready.value = 0

    bad = int(rng.integers(0, n))
    word = int(dut.u_frontend.u_position_ram.mem[bad].value)
    dut.u_frontend.u_position_ram.mem[bad].value = word ^ 1
    parity, _ = await bench.run_sort(n)
    assert parity == 1, "sort done without the parity flag"


async def after_clear_problems(bench, at, rel, order, n, k):
    """Checks from one cycle after a clear of the assigner: idle, no offer or RAM read for 40
    cycles, and the next passes at list sizes 1 and 4 equal to the model."""
    dut = bench.dut
    problems = []
    if not int(dut.assign_cmd_ready.value):
        problems.append(f"clear at {at}: not idle one cycle after the clear")
    for cycle in range(40):
        if int(dut.assign_result_valid.value) or int(dut.assign_row_valid.value):
            problems.append(f"clear at {at}: a result or row {cycle} cycles after the clear")
            break
        if int(dut.u_assign.assign_list_rd_en.value) or int(dut.u_assign.assign_rel_rd_en.value):
            problems.append(f"clear at {at}: a RAM read {cycle} cycles after the clear")
            break
        await FallingEdge(dut.clk)
        await Timer(1, unit="ns")
    await FallingEdge(dut.clk)
    for list_size, budget in ((1, 256), (4, 640)):
        result, rows, _ = await bench.run_assign(n, k, budget, list_size)
        problems += [f"after a clear at {at}: {line}"
                     for line in assign_problems(rel, order, k, list_size, budget, result, rows)]
    return problems


@cocotb.test()
async def test_clear(dut):
    """A one-cycle clear of the assigner during the load, the greedy steps, the
    result and the rows returns it to idle with nothing offered and no RAM
    read, and the next passes match the model."""
    bench = Bench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    n, k = 255, 223
    llr = random_llrs(rng, n, "awgn")
    await check_word(bench, llr, k, [(4, 640)], "clear RS(255,223) set-up")
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    problems = []
    # cycles after the command: the load, the first greedy steps, late steps,
    # then the result offered and the rows, each taken with no ready
    for at in (3, 40, 140, 160, 300, "result", "rows"):
        list_size, budget = (4, 640) if at != 160 else (1, 256)
        await bench.command(dut.assign_cmd_valid, dut.assign_cmd_ready,
                            {"assign_cmd_n": n, "assign_cmd_k": k, "assign_cmd_budget": budget,
                             "assign_cmd_list_size": list_size})
        dut.assign_result_ready.value = 0
        dut.assign_row_ready.value = 0
        waited = 0
        if at == "rows":
            dut.assign_result_ready.value = 1
        while True:
            if at == "result" and int(dut.assign_result_valid.value):
                break
            if at == "rows" and int(dut.assign_row_valid.value):
                break
            if isinstance(at, int) and waited == at:
                break
            assert not (isinstance(at, int) and int(dut.assign_result_valid.value)), \
                f"clear at {at}: the pass ended before the clear"
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < CYCLE_LIMIT, f"clear at {at}: never reached"
        dut.assign_result_ready.value = 0
        dut.assign_clear.value = 1
        await FallingEdge(dut.clk)
        dut.assign_clear.value = 0
        await Timer(1, unit="ns")
        problems += await after_clear_problems(bench, at, rel, order, n, k)
        dut._log.info(f"clear at {at} after {waited} cycles")
    problems += bench.failures
    for line in problems[:20]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems after a clear"


@cocotb.test()
async def test_clear_waiting_offer(dut):
    """A one-cycle clear driven as the engine's clear flop drives it, rising and falling just
    after a rising edge, while the result or the row of rank 0, 20 or 38 of RS(40,32) waits
    untaken: the clear withdraws the offer, the assigner is idle one cycle later, and the next
    passes match the model."""
    bench = Bench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    n, k = 40, 32
    llr = random_llrs(rng, n, "awgn")
    await check_word(bench, llr, k, [(4, 640)], "clear RS(40,32) set-up")
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    problems = []
    for at in ("result", 0, 20, n - 2):
        await bench.command(dut.assign_cmd_valid, dut.assign_cmd_ready,
                            {"assign_cmd_n": n, "assign_cmd_k": k, "assign_cmd_budget": 640,
                             "assign_cmd_list_size": 4})

        # take the result and the rows ahead of the target
        waited = 0
        while True:
            await Timer(1, unit="ns")
            if at == "result" and int(dut.assign_result_valid.value):
                break
            if (at != "result" and int(dut.assign_row_valid.value)
                    and int(dut.u_assign.row_rank_q.value) == at):
                break
            dut.assign_result_ready.value = int(at != "result")
            dut.assign_row_ready.value = 1
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < CYCLE_LIMIT, f"clear at {at}: never reached"
        dut.assign_result_ready.value = 0
        dut.assign_row_ready.value = 0

        # the offer waits a cycle, then the clear
        await RisingEdge(dut.clk)
        dut.assign_clear.value = 1
        await FallingEdge(dut.clk)
        valid = dut.assign_result_valid if at == "result" else dut.assign_row_valid
        assert int(valid.value), f"stimulus: clear at {at}: the offer is gone before the clear takes effect"
        await RisingEdge(dut.clk)
        dut.assign_clear.value = 0
        await FallingEdge(dut.clk)
        await Timer(1, unit="ns")
        problems += await after_clear_problems(bench, at, rel, order, n, k)
        dut._log.info(f"clear on the waiting {'result' if at == 'result' else f'row of rank {at}'}")
    problems += bench.failures
    for line in problems[:20]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems after a clear"
