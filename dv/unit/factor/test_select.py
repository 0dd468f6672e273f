"""Rebuild, selection, stopping and release against the soft pass model."""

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
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from model import extrinsic as ext  # noqa: E402
from model import soft_pass as sp  # noqa: E402

import factor_env as env  # noqa: E402
import rule_a  # noqa: E402
from test_factor import Bench, numpy_rng  # noqa: E402

CYCLE_LIMIT = 100000
SERIES = [("done", 1, 1), ("count", 3, 1), ("parity_error", 1, 1), ("terms", 8, 32)]
CAND = [("index", 3, 1), ("kept", 1, 1), ("metric", 18, 1), ("distance", 8, 1)]
PASS = [("list_size", 3, 1), ("reused", 1, 1), ("series", 3, 1), ("kept", 3, 1),
        ("winner_valid", 1, 1), ("winner", 3, 1), ("winner_metric", 18, 1),
        ("winner_distance", 8, 1), ("stop", 1, 1), ("release_word", 1, 1), ("parity_error", 1, 1)]
WORD = [("status", 2, 1), ("list_size", 3, 1), ("passes", 4, 1), ("corrected", 8, 1)]
SYMBOL = [("position", 8, 1), ("symbol", 8, 1), ("last", 1, 1)]
STATUS = {"OK": 0, "FAILED": 1}
PARITY_BIT = 1 << 8

# Cycle plan for factorization and selection at RS(255,223), per pass
PLAN = {1: 1200, 4: 3000}


def pack_series(terms, count, done=0):
    return (done << 260) | (count << 257) | env.pack_array(terms, 8)


class SelectBench(Bench):
    def __init__(self, dut, ready_rate=1.0):
        super().__init__(dut, ready_rate)
        self.problems = []

    async def send(self, valid, ready, fields):
        dut = self.dut
        for name, value in fields.items():
            getattr(dut, name).value = value
        valid.value = 1
        cycles = 0
        while True:
            await Timer(1, unit="ns")
            taken = int(ready.value)
            await FallingEdge(dut.clk)
            cycles += 1
            if taken:
                break
            assert cycles < CYCLE_LIMIT, f"{valid._name} never taken"
        valid.value = 0
        return cycles

    async def take(self, valid, ready, payload, layout):
        """One beat under random backpressure, with its payload held while
        waiting. Returns the fields and the cycles until valid."""
        dut = self.dut
        cycles = 0
        first = None
        held = None
        while True:
            accept = int(random.random() < self.ready_rate)
            ready.value = accept
            await Timer(1, unit="ns")
            if int(valid.value):
                value = int(payload.value)
                if first is None:
                    first = cycles
                elif value != held:
                    self.problems.append(f"{valid._name}: payload changed while held")
                held = value
            await FallingEdge(dut.clk)
            cycles += 1
            if first is not None and accept:
                ready.value = 0
                return env.unpack(held, layout), first
            assert cycles < CYCLE_LIMIT, f"{valid._name} never came"

    async def load_word(self, code, llr, enc):
        dut = self.dut
        in_r = set(int(s) for s in enc.r_positions)
        factor = {}
        for i, s in enumerate(enc.open_positions):
            factor[int(s)] = int(enc.open_factor[i])
        for i, s in enumerate(enc.r_positions):
            factor[int(s)] = int(enc.r_factor[i])
        for s in range(code.n):
            dut.tb_reenc_wr_en.value = 1
            dut.tb_reenc_wr_addr.value = s
            dut.tb_reenc_wr_data.value = ((s in in_r) << 16) | (int(enc.psi[s]) << 8) | factor[s]
            dut.tb_llr_wr_en.value = 1
            dut.tb_llr_wr_addr.value = s
            dut.tb_llr_wr_data.value = env.pack_array(llr[s], 8)
            await FallingEdge(dut.clk)
        dut.tb_reenc_wr_en.value = 0
        dut.tb_llr_wr_en.value = 0

    async def start_word(self, prof, code, erase_en=False, erasures=0):
        roots = [int(code.gf.alpha_pow(code.fcr + i)) for i in range(code.nk)]
        await self.send(self.dut.word_valid, self.dut.word_ready, {
            "word_poly": prof.poly & 0xFF, "word_n": prof.n, "word_k": prof.k, "word_nk": code.nk,
            "word_roots": env.pack_array(roots, 8), "word_max_list": prof.max_list,
            "word_stop_rule_b": int(prof.stop_rule == "B"), "word_erase_en": int(erase_en),
            "word_erasures": erasures})


def expected_candidates(code, enc, llr, hard, series_list, erasures=None):
    """(kept, metric, distance) per series. erasures, the f of a word of a profile with
    ERASE_EN, also drops a word beyond the erasure guard."""
    out = []
    for series in series_list:
        word = sp.rebuild(code, enc, series)
        kept = word is not None and not np.any(code.syndromes(word))
        if kept and erasures is not None:
            kept = rule_a.within_guard(llr, word, code.nk, erasures)
        metric = sp.reliability_metric(llr, word) if kept else None
        distance = int(np.count_nonzero(word != hard)) if kept else None
        out.append((kept, metric, distance))
    return out


def stop_decision(prof, tau, entry, previous, llr=None, erasures=None):
    """erasures set (with the word's LLRs) applies rule A of a profile with ERASE_EN."""
    if prof.stop_rule == "A" and erasures is not None:
        return entry.winner is not None and rule_a.informative_distance(
            llr, entry.candidates[entry.winner]) <= rule_a.threshold(prof.n, prof.k, erasures)
    if prof.stop_rule == "A":
        return entry.winner is not None and entry.winner_distance <= prof.n - tau
    if entry.winner is None or previous is None or previous.winner is None:
        return False
    return bool(np.array_equal(entry.candidates[entry.winner], previous.candidates[previous.winner]))


def check_word_wait(problems, label, prof, wait, reads=None):
    """The parity check of the release's reads lies between the last pass result and the word
    result. ``wait`` counts the cycles after the pass result's handshake in which the word result
    is not yet valid: one cycle per read position (k, or n for an extrinsic word) and one for the
    last read's parity, so the word result is valid in the (k + 2)th cycle, never later than 257
    cycles after the last pass."""
    reads = prof.k if reads is None else reads
    if wait != reads + 1:
        problems.append(f"{label}: word result valid {wait + 1} cycles after the pass result, "
                        f"expected {reads + 2}")


def unpack_ext(value):
    out = []
    for b in range(8):
        byte = (value >> (8 * b)) & 0xFF
        out.append(byte - 256 if byte & 0x80 else byte)
    return out


async def collect_ext(bench, count, out):
    """Extrinsic symbols under random backpressure until count are taken."""
    dut = bench.dut
    cycles = 0
    while len(out) < count:
        dut.ext_ready.value = int(random.random() < bench.ready_rate)
        await Timer(1, unit="ns")
        if int(dut.ext_valid.value) and int(dut.ext_ready.value):
            out.append((unpack_ext(int(dut.ext_data.value)), int(dut.ext_last.value)))
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < CYCLE_LIMIT, "extrinsic symbols never came"
    dut.ext_ready.value = 0


async def run_word(bench, prof, llr, label, chain=False, on_release=None, beta=None, erasures=None):
    """One word through the selector, every pass checked against the model's
    trace. With chain set, the series come from the factorizer. on_release is
    awaited right after the pass result that releases the word. beta turns on
    the extrinsic output, whose every symbol is checked too. erasures, when
    given, is the f of a word of a profile with ERASE_EN. Returns the model
    result and the cycles of each computed pass."""
    dut = bench.dut
    prof = sp.Profile.coerce(prof)
    code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
    result = rule_a.soft_decode(llr, prof, erasures is not None, erasures or 0)
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    enc = sp.reencode(code, rel, order, code.syndromes(rel.hard))
    tau = sp.agreement_threshold(prof.n, prof.k)
    problems = bench.problems
    pass_cycles = {}

    dut.tb_route.value = 2 if chain else 1
    dut.word_ext_en.value = int(beta is not None)
    dut.word_beta.value = beta or 0
    ext_word = beta is not None and result.status == "OK"
    await bench.load_word(code, llr, enc)
    await bench.start_word(prof, code, erasures is not None, erasures or 0)

    previous = None
    for number, entry in enumerate(result.trace):
        tag = f"{label} L {entry.list_size}"
        await bench.send(dut.pass_valid, dut.pass_ready,
                         {"pass_list_size": entry.list_size, "pass_reused": int(entry.reused)})
        want = expected_candidates(code, enc, llr, rel.hard, entry.series, erasures)
        kept_index = [i for i, (kept, _, _) in enumerate(want) if kept]
        cycles = 0
        if not entry.reused:
            if chain:
                _, _, _, _, interp = env.pass_polynomial(code, llr, entry.list_size,
                                                                  prof.budget)
                element = interp.elements[interp.chosen]
                await bench.write_element(element)
                cycles = await bench.send(dut.cmd_valid, dut.cmd_ready, {
                    "cmd_poly": prof.poly & 0xFF, "cmd_nk": code.nk,
                    "cmd_top_component": max(interp.instantiated)})
            for index, series in enumerate(entry.series):
                if not chain:
                    cycles += await bench.send(dut.tb_series_valid, dut.tb_series_ready,
                                               {"tb_series": pack_series(series, index)})
                cand, wait = await bench.take(dut.cand_valid, dut.cand_ready, dut.cand, CAND)
                cycles += wait + 1
                kept, metric, distance = want[index]
                got = (cand["index"], cand["kept"])
                if got != (index, int(kept)):
                    problems.append(f"{tag} series {index}: index, kept {got}, model {(index, int(kept))}")
                if kept and (cand["metric"], cand["distance"]) != (metric, distance):
                    problems.append(f"{tag} series {index}: metric, distance "
                                    f"{(cand['metric'], cand['distance'])}, model {(metric, distance)}")
            if not chain:
                cycles += await bench.send(dut.tb_series_valid, dut.tb_series_ready,
                                           {"tb_series": pack_series([0] * 32, len(entry.series), 1)})
        beat, wait = await bench.take(dut.pass_result_valid, dut.pass_result_ready, dut.pass_result, PASS)
        cycles += wait + 1
        if not entry.reused:
            pass_cycles[entry.list_size] = cycles
        stop = stop_decision(prof, tau, entry, previous, llr, erasures)
        release = stop or entry.list_size == prof.max_list
        expect = {"list_size": entry.list_size, "reused": int(entry.reused),
                  "series": len(entry.series), "kept": len(entry.candidates),
                  "winner_valid": int(entry.winner is not None), "stop": int(stop),
                  "release_word": int(release), "parity_error": 0}
        if entry.winner is not None:
            expect.update({"winner": kept_index[entry.winner], "winner_metric": entry.winner_metric,
                           "winner_distance": entry.winner_distance})
        for name, value in expect.items():
            if beat[name] != value:
                problems.append(f"{tag}: pass {name} {beat[name]}, model {value}")
        if release != (number == len(result.trace) - 1):
            problems.append(f"{tag}: the model released at pass {len(result.trace)}")
        previous = entry
        if beat["release_word"]:
            if on_release is not None:
                await on_release()
            break

    symbols = []
    if ext_word:
        collector = cocotb.start_soon(collect_ext(bench, prof.n, symbols))
    word, wait = await bench.take(dut.word_result_valid, dut.word_result_ready, dut.word_result, WORD)
    check_word_wait(problems, label, prof, wait, prof.n if ext_word else prof.k)
    expect = {"status": STATUS[result.status], "list_size": result.list_size,
              "passes": result.passes, "corrected": result.corrected}
    for name, value in expect.items():
        if word[name] != value:
            problems.append(f"{label}: word {name} {word[name]}, model {value}")
    for s in range(prof.k):
        symbol, _ = await bench.take(dut.dma_valid, dut.dma_ready, dut.dma_symbol, SYMBOL)
        want_symbol = {"position": s, "symbol": result.word[s], "last": int(s == prof.k - 1)}
        if symbol != want_symbol:
            problems.append(f"{label}: released {symbol}, model {want_symbol}")
            break
    if ext_word:
        await collector
        want_ext = ext.soft_extrinsic(llr, result, beta)
        for j, (values, last) in enumerate(symbols):
            if values != [int(v) for v in want_ext[j]] or last != int(j == prof.n - 1):
                problems.append(f"{label}: extrinsic symbol {j} {values} last {last}, model "
                                f"{[int(v) for v in want_ext[j]]}")
                break
    elif int(dut.ext_valid.value):
        problems.append(f"{label}: extrinsic symbol of a word without them")
    if on_release is None and int(dut.select_parity_errors.value):
        problems.append(f"{label}: parity error")

    if problems:
        for line in problems[:12]:
            dut._log.error(line)
    bench.problems = []
    assert not problems, f"{label}: {len(problems)} mismatches"
    dut._log.info(f"{label}: {result.status}, L {result.list_size}, passes {result.passes}, "
                  f"corrected {result.corrected}, series per pass "
                  f"{[len(e.series) for e in result.trace]}, cycles {pass_cycles}")
    return result, pass_cycles


def random_profile(rng, rule=None, n_low=24, n_high=64):
    n = int(rng.integers(n_low, n_high + 1))
    nk = int(rng.choice(range(2, min(32, n - 1) + 1, 2)))
    return sp.Profile(poly=int(rng.choice(env.FIELD_POLYS)), fcr=int(rng.integers(0, 4)), n=n,
                      k=n - nk, budget=int(rng.choice([256, 640, 2047])),
                      max_list=int(rng.integers(1, 5)), stop_rule=rule or str(rng.choice(["A", "B"])))


def word_for(prof, rng, sigma):
    code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
    llr, _ = env.noisy_llrs(code, rng, sigma)
    return llr


@cocotb.test()
async def test_select_random_short(dut):
    """Noisy words at n = 24 to 64 under both rules and every maximum list size."""
    bench = SelectBench(dut, ready_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    for word in range(16):
        prof = random_profile(rng)
        llr = word_for(prof, rng, float(rng.uniform(0.45, 0.7)))
        await run_word(bench, prof, llr, f"word {word} RS({prof.n},{prof.k}) rule {prof.stop_rule} "
                       f"max L {prof.max_list}")


@cocotb.test()
async def test_select_ext(dut):
    """Extrinsic output of the release: rescued noisy words under both rules, a FAILED word
    (no symbols) and a word whose last pass was reused, at beta 0, 127 and between, every
    symbol against the model under backpressure."""
    bench = SelectBench(dut, ready_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    betas = (0, 127, 33)
    for word in range(8):
        prof, llr = find_word(rng, lambda p, r: r.status == "OK", rule="AB"[word % 2])
        beta = betas[word % 3]
        await run_word(bench, prof, llr, f"word {word} RS({prof.n},{prof.k}) rule "
                       f"{prof.stop_rule} max L {prof.max_list} beta {beta}", beta=beta)
    prof, llr = find_word(rng, lambda p, r: r.status == "FAILED")
    await run_word(bench, prof, llr, "FAILED word beta 64", beta=64)
    prof, llr = find_word(rng, lambda p, r: r.status == "OK" and r.trace[-1].reused)
    await run_word(bench, prof, llr, f"reused last pass RS({prof.n},{prof.k}) rule "
                   f"{prof.stop_rule} beta 127", beta=127)


def find_word(rng, want, tries=400, **limits):
    """Search model words until want(result) holds, to reach a directed case."""
    for _ in range(tries):
        prof = random_profile(rng, **limits)
        llr = word_for(prof, rng, float(rng.uniform(0.45, 0.75)))
        result = sp.soft_decode(llr, prof)
        if want(prof, result):
            return prof, llr
    raise AssertionError("no model word met the directed case")


@cocotb.test()
async def test_stop_rule_a(dut):
    """Rule A stopping early on a close winner, and running to the maximum list size."""
    bench = SelectBench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    early = find_word(rng, lambda p, r: r.status == "OK" and r.list_size < p.max_list, rule="A")
    full = find_word(rng, lambda p, r: p.max_list == 4 and r.list_size == 4 and len(r.trace) == 4,
                     rule="A")
    for label, (prof, llr) in (("rule A early", early), ("rule A full", full)):
        await run_word(bench, prof, llr, label)


@cocotb.test()
async def test_stop_rule_a_erasures(dut):
    """Rule A on a profile with ERASE_EN at list sizes 1 to 4: differences at erased
    positions are not counted and the bound is n' - tau'. Words with f erased positions
    and a few weak errors, where the rule without erasures would run to the maximum list
    size, and a word whose zero rows are not erasures because ERASE_EN is off."""
    bench = SelectBench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    cases = [(1, 5, 1), (2, 5, 1), (3, 6, 0), (4, 4, 1), (4, 5, 1), (2, 6, 1), (4, 1, 1), (4, 6, 2),
             (3, 3, 1), (4, 2, 4)]
    differ = 0
    for number, (max_list, erasures, errors) in enumerate(cases):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=max_list, stop_rule="A")
        llr, _ = rule_a.erased_word(code, rng, erasures, errors)
        assert len(rule_a.erased_positions(llr)) == erasures
        plain = sp.soft_decode(llr, prof)
        result, _ = await run_word(bench, prof, llr, f"RS(40,32) max L {max_list} f {erasures} "
                                   f"errors {errors}", erasures=erasures)
        differ += int((plain.list_size, plain.passes) != (result.list_size, result.passes))
    assert differ >= 4, f"only {differ} words where erasures change the stopping decision"
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")
    llr, _ = rule_a.erased_word(code, rng, 5, 1)
    await run_word(bench, prof, llr, "RS(40,32) zero rows without ERASE_EN")
    # Rule B ignores the erasures
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="B")
    llr, _ = rule_a.erased_word(code, rng, 5, 1)
    await run_word(bench, prof, llr, "RS(40,32) rule B f 5", erasures=5)
    # A longer code with many erasures, where tau' is found from a larger product
    prof = sp.Profile(poly=0x11D, fcr=0, n=120, k=90, budget=640, max_list=3, stop_rule="A")
    long_code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
    llr, _ = rule_a.erased_word(long_code, rng, 24, 2)
    await run_word(bench, prof, llr, "RS(120,90) f 24", erasures=24)


@cocotb.test()
async def test_stop_rule_b(dut):
    """Rule B stopping on two equal winners in a row, and a word that fails."""
    bench = SelectBench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    same = find_word(rng, lambda p, r: r.status == "OK" and r.list_size < p.max_list, rule="B")
    failed = find_word(rng, lambda p, r: r.status == "FAILED" and p.max_list >= 2, rule="B")
    for label, (prof, llr) in (("rule B equal winners", same), ("rule B failed", failed)):
        await run_word(bench, prof, llr, label)


@cocotb.test()
async def test_reused_passes(dut):
    """RS(255,223), where the passes at L = 2 to 4 reuse the pass at L = 1, under both rules."""
    bench = SelectBench(dut)
    await bench.start()
    rng = numpy_rng()
    for rule in ("A", "B"):
        prof = sp.Profile(poly=0x11D, fcr=1, n=255, k=223, budget=640, max_list=4, stop_rule=rule)
        llr = word_for(prof, rng, 0.5)
        await run_word(bench, prof, llr, f"RS(255,223) rule {rule}")


@cocotb.test()
async def test_k1_select(dut):
    """k = 1 with n = 2t + 1."""
    bench = SelectBench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    for n in (3, 9, 17):
        prof = sp.Profile(poly=0x11D, fcr=1, n=n, k=1, budget=2047, max_list=4, stop_rule="A")
        await run_word(bench, prof, word_for(prof, rng, 0.7), f"k = 1 RS({n},1)")


@cocotb.test()
async def test_chain_cycles(dut):
    """Factorizer feeding the selector at RS(255,223) and RS(40,32), with the
    cycles of each computed pass from the factorizer command to the pass result."""
    bench = SelectBench(dut)
    await bench.start()
    rng = numpy_rng()
    worst = {}
    code = sp.Code(0x11D, 1, 255, 223)
    for word in range(2):
        for list_size, budget in ((1, 256), (4, 640)):
            prof = sp.Profile(poly=0x11D, fcr=1, n=255, k=223, budget=budget, max_list=list_size,
                              stop_rule="A")
            llr = env.channel_llrs(code, rng, 5.5, code.t - 2 + 2 * word, code.t + 2 * word)
            _, cycles = await run_word(bench, prof, llr, f"chain RS(255,223) word {word} B {budget}",
                                       chain=True)
            top = max(cycles.values())
            worst[list_size] = max(worst.get(list_size, 0), top)
    code = sp.Code(0x11D, 1, 40, 32)
    for word in range(4):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4,
                          stop_rule=("A", "B")[word % 2])
        llr = env.channel_llrs(code, rng, 6.2, code.t + word % 3, code.t + 1 + word % 3)
        await run_word(bench, prof, llr, f"chain RS(40,32) word {word}", chain=True)
    for list_size, plan in PLAN.items():
        dut._log.info(f"RS(255,223) factorization and selection at L {list_size}: "
                      f"worst {worst[list_size]} cycles (plan {plan})")
    for list_size, plan in PLAN.items():
        assert worst[list_size] <= plan, f"RS(255,223) at L {list_size} takes {worst[list_size]} cycles"


@cocotb.test()
async def test_rescue_words(dut):
    """Hard-decoder failures at RS(40,32) and Eb/N0 6.2 dB that the model
    rescues, under both rules, and RS(255,223) words just past t errors."""
    bench = SelectBench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    for word in range(6):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4,
                          stop_rule=("A", "B")[word % 2])
        for _ in range(200):
            llr = env.channel_llrs(code, rng, 6.2, code.t + 1, code.t + 3)
            if sp.soft_decode(llr, prof).status == "OK":
                break
        else:
            raise AssertionError("no rescued word in 200 hard failures")
        await run_word(bench, prof, llr, f"rescue word {word} rule {prof.stop_rule}")
    code = sp.Code(0x11D, 1, 255, 223)
    for word in range(2):
        prof = sp.Profile(poly=0x11D, fcr=1, n=255, k=223, budget=640, max_list=4,
                          stop_rule=("A", "B")[word % 2])
        llr = env.channel_llrs(code, rng, 5.5, code.t + 1, code.t + 2)
        await run_word(bench, prof, llr, f"RS(255,223) past t word {word} rule {prof.stop_rule}")


@cocotb.test()
async def test_check_parity(dut):
    """The parity bit of one message symbol of the released word is flipped
    after the last pass. The check before the word result must read it and
    pulse parity_error once, before the word result is valid. With the bit
    put back before the release, the release reads the word with no further
    pulse. Left flipped (a flip between the check and the release), the
    release reads it again and pulses a second time."""
    bench = SelectBench(dut, ready_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    cases = ((0, True), (17, True), (31, True), (9, False))
    for word, (address, restore) in enumerate(cases):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4,
                          stop_rule=("A", "B")[word % 2])
        for _ in range(200):
            llr = env.channel_llrs(code, rng, 6.2, code.t + 1, code.t + 3)
            if sp.soft_decode(llr, prof).status == "OK":
                break
        else:
            raise AssertionError("no rescued word in 200 hard failures")
        seen = {"pulses": [], "word": None, "flipped": False}

        # Cycle 1 here is the second cycle after the pass result's handshake, so the check reads
        # symbol s in cycle s and its parity shows in cycle s + 1
        async def watch(memory):
            cycle = 0
            while True:
                await FallingEdge(dut.clk)
                cycle += 1
                if int(dut.select_parity_errors.value):
                    seen["pulses"].append(cycle)
                if seen["word"] is None and int(dut.word_result_valid.value):
                    seen["word"] = cycle
                    if restore:
                        memory[address].value = int(memory[address].value) ^ PARITY_BIT
                taken = int(dut.dma_valid.value) and int(dut.dma_ready.value)
                if taken and env.unpack(int(dut.dma_symbol.value), SYMBOL)["last"]:
                    if not restore:
                        memory[address].value = int(memory[address].value) ^ PARITY_BIT
                    return

        async def flip():
            slot = int(dut.u_select.best_slot_q.value)
            memory = dut.u_select.g_slot[slot].u_word_ram.mem
            memory[address].value = int(memory[address].value) ^ PARITY_BIT
            seen["task"] = cocotb.start_soon(watch(memory))

        label = f"check parity word {word} symbol {address} {'restored' if restore else 'left'}"
        await run_word(bench, prof, llr, label, on_release=flip)
        await seen["task"]
        pulses, word_cycle = seen["pulses"], seen["word"]
        dut._log.info(f"{label}: parity pulses at {pulses}, word result at {word_cycle} "
                      f"(cycle 1 is the second after the pass result)")
        assert pulses and pulses[0] == address + 1, f"{label}: check pulse at {pulses}, not {address + 1}"
        assert word_cycle is not None and pulses[0] < word_cycle, f"{label}: pulse after the word result"
        want = 1 if restore else 2
        assert len(pulses) == want, f"{label}: {len(pulses)} pulses, expected {want}"
        if not restore:
            assert pulses[1] > word_cycle, f"{label}: the second pulse came before the word result"


def candidate_series(code, enc, rng, weight):
    """Series of a candidate that differs from psi on `weight` R positions."""
    gf = code.gf
    chosen = rng.choice(len(enc.r_positions), size=weight, replace=False)
    series = np.zeros(code.nk, dtype=np.int64)
    for index in chosen:
        x_l = int(code.x[enc.r_positions[index]])
        value = int(rng.integers(1, 256))
        power = 1
        for i in range(code.nk):
            series[i] ^= int(gf.mul(value, power))
            power = int(gf.mul(power, x_l))
    return [int(v) for v in series]


async def run_passes(bench, prof, llr, passes, label, erasures=None):
    """Given series per pass, checked against the model's rebuild and select
    and the stopping logic of soft_decode. passes holds (list size, reused,
    series list). erasures, when given, is the f of a word of a profile with
    ERASE_EN."""
    dut = bench.dut
    code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
    rel = sp.reliabilities(llr)
    order = sp.sort_positions(rel)
    enc = sp.reencode(code, rel, order, code.syndromes(rel.hard))
    tau = sp.agreement_threshold(prof.n, prof.k)
    problems = bench.problems
    dut.tb_route.value = 1
    await bench.load_word(code, llr, enc)
    await bench.start_word(prof, code, erasures is not None, erasures or 0)

    released = None
    previous_word = None
    computed = 0
    for list_size, reused, series_list in passes:
        tag = f"{label} L {list_size}"
        await bench.send(dut.pass_valid, dut.pass_ready,
                         {"pass_list_size": list_size, "pass_reused": int(reused)})
        if not reused:
            computed += 1
            want = expected_candidates(code, enc, llr, rel.hard, series_list, erasures)
            words = [sp.rebuild(code, enc, s) for s, (kept, _, _) in zip(series_list, want) if kept]
            kept_index = [i for i, (kept, _, _) in enumerate(want) if kept]
            best = sp.select(llr, words)
            for index, series in enumerate(series_list):
                await bench.send(dut.tb_series_valid, dut.tb_series_ready,
                                 {"tb_series": pack_series(series, index)})
                cand, _ = await bench.take(dut.cand_valid, dut.cand_ready, dut.cand, CAND)
                kept, metric, distance = want[index]
                if (cand["kept"], cand["metric"] if kept else None) != (int(kept), metric):
                    problems.append(f"{tag} series {index}: kept, metric {(cand['kept'], cand['metric'])}, "
                                    f"model {(int(kept), metric)}")
            await bench.send(dut.tb_series_valid, dut.tb_series_ready,
                             {"tb_series": pack_series([0] * 32, len(series_list), 1)})
        winner_word = words[best[0]] if best is not None else None
        stop_word = previous_word
        if prof.stop_rule == "A" and erasures is not None:
            stop = best is not None and rule_a.informative_distance(llr, winner_word) <= \
                rule_a.threshold(prof.n, prof.k, erasures)
        elif prof.stop_rule == "A":
            stop = best is not None and int(np.count_nonzero(winner_word != rel.hard)) <= prof.n - tau
        else:
            stop = (winner_word is not None and stop_word is not None
                    and bool(np.array_equal(winner_word, stop_word)))
        if best is not None and (released is None or best[1] < released[1]):
            released = (winner_word, best[1])
        beat, _ = await bench.take(dut.pass_result_valid, dut.pass_result_ready, dut.pass_result, PASS)
        expect = {"winner_valid": int(best is not None), "stop": int(stop),
                  "release_word": int(stop or list_size == prof.max_list)}
        if best is not None:
            expect.update({"winner": kept_index[best[0]], "winner_metric": best[1]})
        for name, value in expect.items():
            if beat[name] != value:
                problems.append(f"{tag}: pass {name} {beat[name]}, model {value}")
        previous_word = winner_word
        if beat["release_word"]:
            break

    word, wait = await bench.take(dut.word_result_valid, dut.word_result_ready, dut.word_result, WORD)
    check_word_wait(problems, label, prof, wait)
    final = released[0] if released is not None else rel.hard
    expect = {"status": 0 if released is not None else 1, "passes": computed,
              "corrected": int(np.count_nonzero(final != rel.hard)) if released is not None else 0}
    for name, value in expect.items():
        if word[name] != value:
            problems.append(f"{label}: word {name} {word[name]}, model {value}")
    for s in range(prof.k):
        symbol, _ = await bench.take(dut.dma_valid, dut.dma_ready, dut.dma_symbol, SYMBOL)
        if symbol["symbol"] != int(final[s]):
            problems.append(f"{label}: released symbol {s} {symbol['symbol']}, model {int(final[s])}")
            break
    if problems:
        for line in problems[:12]:
            dut._log.error(line)
    bench.problems = []
    assert not problems, f"{label}: {len(problems)} mismatches"


@cocotb.test()
async def test_selection_ties(dut):
    """Several candidates per pass with equal LLR magnitudes, a repeated series
    for an exact tie, invalid and all-zero series, and a running best that an
    earlier pass keeps."""
    bench = SelectBench(dut, ready_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    for word in range(4):
        n, k = (40, 32) if word % 2 else (52, 36)
        code = sp.Code(0x11D, 1, n, k)
        prof = sp.Profile(poly=0x11D, fcr=1, n=n, k=k, budget=640, max_list=4,
                          stop_rule=("A", "B")[word // 2])
        llr = np.full((n, 8), 10) * rng.choice([-1, 1], size=(n, 8))
        rel = sp.reliabilities(llr)
        order = sp.sort_positions(rel)
        enc = sp.reencode(code, rel, order, code.syndromes(rel.hard))
        first = candidate_series(code, enc, rng, 1)
        second = candidate_series(code, enc, rng, code.t)
        junk = [int(v) for v in rng.integers(0, 256, size=code.nk)]
        zero = [0] * code.nk
        passes = [(1, False, [second, first, second]),
                  (2, False, [junk, zero, first, first]),
                  (3, True, []),
                  (4, False, [second])]
        await run_passes(bench, prof, llr, passes, f"ties word {word} rule {prof.stop_rule}")


@cocotb.test()
async def test_erasure_guard_select(dut):
    """RS(40,32) words with f erased positions whose sent codeword differs from the hard
    decisions in g = n - k - 2 - f informative positions, and in g + 1. The weak errors
    and the erasures fill the open positions, so the all-zero series rebuilds the sent
    codeword itself. At g it is kept and released, at g + 1 it is dropped as one with a
    nonzero syndrome would be. Each pass also holds the series of a codeword one symbol
    away from psi on R, which the reference keeps or drops by the same rule."""
    bench = SelectBench(dut, ready_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    zero = [0] * code.nk
    for erasures in (2, 4, 5):
        limit = rule_a.guard_limit(code.nk, erasures)
        for errors in (limit, limit + 1):
            for _ in range(50):
                llr, sent = rule_a.erased_word(code, rng, erasures, errors)
                rel = sp.reliabilities(llr)
                enc = sp.reencode(code, rel, sp.sort_positions(rel), code.syndromes(rel.hard))
                if np.array_equal(sp.rebuild(code, enc, zero), sent):
                    break
            else:
                raise AssertionError(f"f {erasures}, {errors} errors: the errors left the open positions")
            assert rule_a.informative_distance(llr, sent) == errors
            assert rule_a.within_guard(llr, sent, code.nk, erasures) == (errors == limit)
            other = candidate_series(code, enc, rng, 1)
            for rule in ("A", "B"):
                prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=2,
                                  stop_rule=rule)
                passes = [(1, False, [other, zero]), (2, False, [zero, other])]
                await run_passes(bench, prof, llr, passes, f"guard f {erasures} g {limit} "
                                 f"distance {errors} rule {rule}", erasures=erasures)
