"""Whole words through the soft engine against the model's soft_decode."""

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
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer, ValueChange  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402

from model import channel  # noqa: E402
from model import extrinsic as ext  # noqa: E402
from model import soft_pass as sp  # noqa: E402
from sizes import scaled  # noqa: E402
from unit.factor import rule_a  # noqa: E402

CLOCK_NS = 10
WORD_LIMIT = 200000
ABORT_CYCLES = 2
STATUS = {"OK": 0, "FAILED": 1}
PATH_SOFT = 1
FLAG_SCREENED = 1
FLAG_RETRIED = 2
FLAG_POISONED = 4
RESULT = [("tp_route", 2), ("tp_found", 5), ("rob_idx", 6), ("ret_slot", 5), ("status", 2), ("path", 2), ("flags", 7),
          ("corrected", 8), ("list_size", 3), ("passes", 4), ("erasures", 8), ("erase_limit", 1)]
STATES = {2: "front end", 3: "sort", 4: "re-encode", 5: "assign", 6: "assign", 7: "rows",
          8: "interpolate", 9: "chunks", 10: "factor and select", 11: "reused pass"}
STAGES = ("front end", "sort", "re-encode", "assign", "rows", "interpolate", "chunks",
          "factor and select", "reused pass")
PASS_STATES = (10, 11)
WORD_RAM_PARITY = 1 << 8
INPUTS = ("tb_ret_wr_en", "tb_ret_wr_slot", "tb_ret_wr_addr", "tb_ret_wr_data", "tb_fault_en",
          "tb_fault_addr", "tb_fault_count", "start_valid", "req_poly", "req_fcr", "req_n",
          "req_k", "req_budget", "req_max_list", "req_stop_rule", "req_roots", "req_syndromes",
          "req_ret_slot", "req_seq", "req_rob_idx", "req_flags", "tb_abort", "dma_ready",
          "done_ready", "req_ext_en", "req_beta", "ext_ready", "req_erase_en", "req_erasures",
          "ask_done", "ask_taken")


def unpack_result(value):
    out = {}
    position = sum(width for _, width in RESULT)
    for name, width in RESULT:
        position -= width
        out[name] = (value >> position) & ((1 << width) - 1)
    return out


def unpack_ext(value):
    """Eight signed extrinsic bytes of one symbol, byte b for bit b."""
    out = []
    for b in range(8):
        byte = (value >> (8 * b)) & 0xFF
        out.append(byte - 256 if byte & 0x80 else byte)
    return out


def pack_array(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def numpy_rng():
    return np.random.default_rng(random.getrandbits(32))


def codeword(code, rng):
    """Systematic codeword: k message symbols first, then the parity."""
    gf = code.gf
    generator = gf.poly_from_roots(gf.alpha_pow(code.fcr + np.arange(code.nk)))
    message = rng.integers(0, 256, size=code.k)
    # coefficients lowest degree first; message at degrees n-1 down to n-k
    shifted = np.zeros(code.n, dtype=np.int64)
    shifted[code.nk:] = message[::-1]
    _, remainder = poly_divmod(gf, shifted, generator)
    coeffs = shifted.copy()
    coeffs[:len(remainder)] ^= remainder
    word = coeffs[::-1].copy()
    assert not np.any(code.syndromes(word)), "generated word is not a codeword"
    return word


def poly_divmod(gf, dividend, divisor):
    rem = np.array(dividend, dtype=np.int64).copy()
    divisor = np.trim_zeros(np.asarray(divisor, dtype=np.int64), "b")
    lead_inv = int(gf.inv(int(divisor[-1])))
    for top in range(len(rem) - 1, len(divisor) - 2, -1):
        coef = int(rem[top])
        if coef:
            factor = int(gf.mul(coef, lead_inv))
            shift = top - (len(divisor) - 1)
            rem[shift:top + 1] ^= gf.mul(factor, divisor)
    return None, rem[:len(divisor) - 1]


def sigma_for(code, ebn0_db):
    return float(np.sqrt(1.0 / (2.0 * (code.k / code.n) * 10 ** (ebn0_db / 10))))


def channel_word(code, rng, ebn0_db, errors_low, errors_high):
    """Channel LLRs (spec scale) whose hard decisions have errors_low to errors_high errors."""
    sigma = sigma_for(code, ebn0_db)
    while True:
        word = codeword(code, rng)
        llr = channel.awgn_llrs(word, sigma, rng)
        errors = int(np.count_nonzero(sp.hard_decisions(llr) != word))
        if errors_low <= errors <= errors_high:
            return llr


class Bench:
    def __init__(self, dut, dma_rate=1.0, done_rate=1.0, ext_rate=1.0):
        self.dut = dut
        self.dma_rate = dma_rate
        self.done_rate = done_rate
        self.ext_rate = ext_rate
        self.seq = 0
        # The scheduler's answer to an ask: taken or not, after a random wait
        self.ask_take = False
        self.ask_wait = (0, 3)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        # The clock toggles in the simulator, not in a Python task
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
        await Timer(3 * CLOCK_NS, unit="ns")
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def load(self, llr, slot):
        dut = self.dut
        for s, octet in enumerate(llr):
            dut.tb_ret_wr_en.value = 1
            dut.tb_ret_wr_slot.value = slot
            dut.tb_ret_wr_addr.value = s
            dut.tb_ret_wr_data.value = pack_array(octet, 8)
            await FallingEdge(dut.clk)
        dut.tb_ret_wr_en.value = 0

    async def fault(self, addr, count):
        dut = self.dut
        dut.tb_fault_en.value = 1
        dut.tb_fault_addr.value = addr
        dut.tb_fault_count.value = count
        await FallingEdge(dut.clk)
        dut.tb_fault_en.value = 0

    async def run(self, prof, llr, slot=3, flags=FLAG_SCREENED, hook=None, syndromes=None,
                  beta=None, erasures=None):
        """One word; returns the result fields, the message bytes, the extrinsic symbols, the
        cycles per stage and the cycles from the start to each pass result. beta enables the
        extrinsic output with that value, and erasures sets ERASE_EN with that f."""
        dut = self.dut
        prof = sp.Profile.coerce(prof)
        await self.request(prof, llr, slot, flags, syndromes, beta, erasures)
        dut.start_valid.value = 1
        while True:
            await Timer(1, unit="ns")
            taken = int(dut.start_ready.value)
            await FallingEdge(dut.clk)
            if taken:
                break
        dut.start_valid.value = 0
        return await self.collect(prof, hook)

    async def request(self, prof, llr, slot=3, flags=FLAG_SCREENED, syndromes=None, beta=None,
                      erasures=None):
        """Load the word into the retention stand-in and drive the request fields."""
        dut = self.dut
        code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
        hard = sp.hard_decisions(llr)
        if syndromes is None:
            syndromes = code.syndromes(hard)
        roots = [int(code.gf.alpha_pow(code.fcr + i)) for i in range(code.nk)]
        await self.load(llr, slot)
        self.seq += 1
        fields = {"req_poly": prof.poly & 0xFF, "req_fcr": prof.fcr, "req_n": prof.n,
                  "req_k": prof.k, "req_budget": prof.budget, "req_max_list": prof.max_list,
                  "req_stop_rule": int(prof.stop_rule == "B"),
                  "req_roots": pack_array(roots, 8), "req_syndromes": pack_array(syndromes, 8),
                  "req_ret_slot": slot, "req_seq": self.seq, "req_rob_idx": self.seq % 64,
                  "req_flags": flags, "req_ext_en": int(beta is not None),
                  "req_beta": beta or 0, "req_erase_en": int(erasures is not None),
                  "req_erasures": erasures or 0}
        for name, value in fields.items():
            getattr(dut, name).value = value

    async def quiet_cycles(self, cycle):
        """Sleep from a cycle without output events to the next cycle with one or with a new
        engine state, or to the word limit; returns the cycles slept through."""
        dut = self.dut
        start = get_sim_time("ns")
        await First(RisingEdge(dut.tb_watch), ValueChange(dut.u_engine.state_q),
                    Timer(max(1, WORD_LIMIT - cycle) * CLOCK_NS, unit="ns"))
        await FallingEdge(dut.clk)
        skipped = round((get_sim_time("ns") - start) / CLOCK_NS) - 1
        # Draw the ready values of the skipped cycles as well, so that every later
        # cycle gets the backpressure of a cycle-by-cycle run
        for _ in range(3 * skipped):
            random.random()
        return skipped

    async def collect(self, prof, hook=None):
        """Bytes and result of the word in flight, with the cycles per stage. The bench sleeps
        through the cycles in which the engine shows nothing and keeps its state, so a hook sees
        every cycle that enters a state, and the next cycle too when it returns True."""
        dut = self.dut
        stages = {}
        pass_ends = []
        pass_starts = 0
        message = []
        symbols = []
        release_last = []
        problems = []
        cycle = 0
        result = None
        asks = []
        ask_wait = None
        word_reqs = set()
        handed_over = None
        while result is None and handed_over is None:
            awake = hook is not None and await hook(cycle)
            asking = int(dut.ask_valid.value)
            dut.ask_done.value = 0
            dut.ask_taken.value = 0
            if asking:
                if ask_wait is None:
                    ask_wait = random.randint(*self.ask_wait)
                    asks.append(unpack_result(int(dut.ask_result.value)))
                elif unpack_result(int(dut.ask_result.value)) != asks[-1]:
                    problems.append(f"ask result changed while waiting at cycle {cycle}")
                if ask_wait == 0:
                    dut.ask_done.value = 1
                    dut.ask_taken.value = int(self.ask_take)
                    awake = True
                ask_wait -= 1
            word_reqs.add((int(dut.word_req_flags.value), int(dut.word_req_rob_idx.value)))
            state = int(dut.u_engine.state_q.value)
            name = STATES.get(state)
            if name:
                stages[name] = stages.get(name, 0) + 1
            dut.dma_ready.value = int(random.random() < self.dma_rate)
            dut.done_ready.value = int(random.random() < self.done_rate)
            dut.ext_ready.value = int(random.random() < self.ext_rate)
            await Timer(1, unit="ns")
            if state in PASS_STATES and int(dut.u_engine.pass_result_accept.value):
                pass_ends.append(cycle + 1)
            pass_starts += int(dut.pass_start.value)
            if int(dut.dma_valid.value) and int(dut.dma_ready.value):
                message.append(int(dut.dma_byte.value))
                if int(dut.dma_last.value) != int(len(message) == prof.k):
                    problems.append(f"last flag {int(dut.dma_last.value)} "
                                    f"at byte {len(message) - 1}")
                if int(dut.dma_seq.value) != self.seq:
                    problems.append("sequence number on the byte stream")
            ext_fire = int(dut.ext_valid.value) and int(dut.ext_ready.value)
            if ext_fire:
                symbols.append(unpack_ext(int(dut.ext_data.value)))
                if int(dut.ext_last.value) != int(len(symbols) == prof.n):
                    problems.append(f"last flag {int(dut.ext_last.value)} "
                                    f"at extrinsic symbol {len(symbols) - 1}")
                if int(dut.ext_seq.value) != self.seq or int(dut.ext_rob_idx.value) != self.seq % 64:
                    problems.append("sequence number on the extrinsic stream")
            byte_fire = int(dut.dma_valid.value) and int(dut.dma_ready.value)
            if int(dut.release_fire.value) != int(bool(byte_fire or ext_fire)):
                problems.append(f"release fire {int(dut.release_fire.value)} at cycle {cycle}")
            if int(dut.release_last.value):
                release_last.append((len(message), len(symbols)))
            if int(dut.done_valid.value) and int(dut.done_ready.value):
                result = unpack_result(int(dut.done_result.value))
            if asking and int(dut.ask_done.value) and self.ask_take:
                handed_over = asks[-1]
            if int(dut.done_valid.value) and asks and ask_wait is not None and ask_wait >= 0:
                problems.append(f"done beat while the ask waits at cycle {cycle}")
            if not awake and not int(dut.tb_watch.value):
                skipped = await self.quiet_cycles(cycle + 1)
                if name:
                    stages[name] += skipped
                cycle += skipped
            else:
                await FallingEdge(dut.clk)
            cycle += 1
            assert cycle < WORD_LIMIT, "word never completed"
        dut.dma_ready.value = 0
        dut.done_ready.value = 0
        dut.ext_ready.value = 0
        dut.ask_done.value = 0
        dut.ask_taken.value = 0
        if handed_over is not None:
            # A word handed over sends nothing more and the engine is idle again
            await FallingEdge(dut.clk)
            for wait in range(4):
                if int(dut.dma_valid.value) or int(dut.ext_valid.value) or int(dut.done_valid.value) \
                        or int(dut.ask_valid.value):
                    problems.append(f"output {wait + 1} cycles after the hand-over")
                await FallingEdge(dut.clk)
            if not int(dut.start_ready.value):
                problems.append("start_ready low 5 cycles after the hand-over")
            if message or symbols or release_last:
                problems.append(f"{len(message)} bytes before the hand-over")
        elif len(release_last) != 1 or release_last[0] != (len(message), len(symbols)):
            problems.append(f"release ends {release_last}, {len(message)} bytes and "
                            f"{len(symbols)} extrinsic symbols")
        return {"result": result, "message": message, "symbols": symbols, "stages": stages,
                "pass_ends": pass_ends, "pass_starts": pass_starts, "problems": problems,
                "cycles": cycle, "asks": asks, "handed_over": handed_over, "word_reqs": word_reqs}


def compare_ext(prof, llr, got, model, beta, problems):
    """Every extrinsic symbol of an OK word of an extrinsic profile against the model, none for
    any other word."""
    if beta is None or model.status != "OK":
        if got["symbols"]:
            problems.append(f"{len(got['symbols'])} extrinsic symbols, none expected")
        return
    want = ext.soft_extrinsic(llr, model, beta)
    if len(got["symbols"]) != prof.n:
        problems.append(f"{len(got['symbols'])} extrinsic symbols, n = {prof.n}")
    for j, (values, expect) in enumerate(zip(got["symbols"], want)):
        if values != [int(v) for v in expect]:
            problems.append(f"extrinsic symbol {j}: {values}, model {[int(v) for v in expect]}")
            break


def compare(dut, prof, llr, got, label, flags=FLAG_SCREENED, retried=False, poisoned=False,
            beta=None, erasures=None):
    prof = sp.Profile.coerce(prof)
    model = rule_a.soft_decode(llr, prof, erasures is not None, erasures or 0)
    res = got["result"]
    problems = list(got["problems"])
    if poisoned:
        if got["symbols"]:
            problems.append(f"{len(got['symbols'])} extrinsic symbols on a poisoned word")
    else:
        compare_ext(prof, llr, got, model, beta, problems)
    hard = [int(v) for v in sp.hard_decisions(llr)]
    # A word without a candidate asks before it sends anything, unless poisoned
    want_asks = int(model.status == "FAILED" and not poisoned)
    if len(got["asks"]) != want_asks:
        problems.append(f"{len(got['asks'])} asks, {want_asks} expected")
    if poisoned:
        want = {"status": STATUS["FAILED"], "corrected": 0}
        want_message = hard[:prof.k]
    else:
        want = {"status": STATUS[model.status], "corrected": model.corrected,
                "list_size": model.list_size, "passes": model.passes}
        want_message = model.word[:prof.k]
    want["path"] = PATH_SOFT
    want["erasures"] = erasures or 0
    want["erase_limit"] = 0
    want["flags"] = flags | (FLAG_RETRIED if retried else 0) | (FLAG_POISONED if poisoned else 0)
    for name, value in want.items():
        if res[name] != value:
            problems.append(f"{name} {res[name]}, model {value}")
    if got["message"] != [int(v) for v in want_message]:
        first = next((i for i, (a, b) in enumerate(zip(got["message"], want_message)) if a != b),
                     None)
        problems.append(f"message differs ({len(got['message'])} bytes, first at {first})")
    if not poisoned and not retried and got["pass_starts"] != model.passes:
        problems.append(f"{got['pass_starts']} pass starts, {model.passes} passes")
    for line in problems[:10]:
        dut._log.error(f"{label}: {line}")
    assert not problems, f"{label}: {len(problems)} mismatches"
    dut._log.info(f"{label}: {model.status}, L {model.list_size}, passes {model.passes}, "
                  f"corrected {model.corrected}, {got['cycles']} cycles, pass results at "
                  f"{got['pass_ends']}")
    return model


def random_profile(rng, rule=None, n_low=24, n_high=64):
    n = int(rng.integers(n_low, n_high + 1))
    nk = int(rng.choice(range(2, min(32, n - 1) + 1, 2)))
    return sp.Profile(poly=int(rng.choice([0x11D, 0x12B, 0x165])), fcr=int(rng.integers(0, 4)),
                      n=n, k=n - nk, budget=int(rng.choice([256, 640, 2047])),
                      max_list=int(rng.integers(1, 5)),
                      stop_rule=rule or str(rng.choice(["A", "B"])))


@cocotb.test()
async def test_rs40_hard_failures(dut):
    """RS(40,32) words the hard decoder fails on (t + 1 to t + 3 errors at
    6.2 dB), max list 1 and 4 under both rules, with output backpressure."""
    bench = Bench(dut, dma_rate=0.6, done_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    rescued = 0
    # 4 words in CI, one for each rule and list size, and 8 in make regress
    words = scaled(8, 4)
    for word in range(words):
        rule = ("A", "B")[word % 2]
        max_list = (1, 4)[(word // 2) % 2]
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=max_list,
                          stop_rule=rule)
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        got = await bench.run(prof, llr)
        model = compare(dut, prof, llr, got, f"RS(40,32) word {word} rule {rule} max L {max_list}")
        rescued += model.status == "OK"
    dut._log.info(f"{rescued} of {words} hard failures rescued")


@cocotb.test()
async def test_rs40_rescued(dut):
    """RS(40,32) hard failures that the model rescues, at max list 4, both rules."""
    bench = Bench(dut, dma_rate=0.8)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    # 2 words in CI, one for each rule, and 4 in make regress
    for word in range(scaled(4, 2)):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4,
                          stop_rule=("A", "B")[word % 2])
        for _ in range(300):
            llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
            if sp.soft_decode(llr, prof).status == "OK":
                break
        else:
            raise AssertionError("no rescued word in 300 hard failures")
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"rescued word {word} rule {prof.stop_rule}")


@cocotb.test()
async def test_random_short(dut):
    """Noisy words at n = 24 to 64, random field, fcr, budget, list size and rule."""
    bench = Bench(dut, dma_rate=0.7, done_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    # 5 words in CI, 12 in make regress
    for word in range(scaled(12, 5)):
        prof = random_profile(rng)
        code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
        sigma = float(rng.uniform(0.45, 0.7))
        llr = np.clip(channel.awgn_llrs(codeword(code, rng), sigma, rng) * 2, -128, 127)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"word {word} RS({prof.n},{prof.k}) rule {prof.stop_rule} "
                f"max L {prof.max_list} B {prof.budget}")


@cocotb.test()
async def test_codeword_weak(dut):
    """A word that is already a codeword, with a few weak positions."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    for rule in ("A", "B"):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule=rule)
        code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
        word = codeword(code, rng)
        llr = channel.clean_llrs(word, 24)
        for s in rng.choice(prof.n, size=5, replace=False):
            llr[s] = np.sign(llr[s]) * rng.integers(0, 4, size=8)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"codeword with weak positions rule {rule}")
        # a screened word: t - 1 errors that the hard decoder corrects, on weak positions
        weak = rng.choice(prof.n, size=code.t - 1, replace=False)
        llr = channel.plant_errors(channel.clean_llrs(word, 24), word, weak, rng, magnitude=2)
        got = await bench.run(prof, llr, flags=FLAG_SCREENED)
        compare(dut, prof, llr, got, f"screened word, {code.t - 1} weak errors, rule {rule}")


@cocotb.test()
async def test_equal_reliabilities(dut):
    """All positions equally reliable, with and without errors."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    for errors in (0, 5):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")
        code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
        word = codeword(code, rng)
        bad = word.copy()
        for s in rng.choice(prof.n, size=errors, replace=False):
            bad[s] ^= int(rng.integers(1, 256))
        llr = channel.clean_llrs(bad, 3)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"equal reliabilities, {errors} errors")


@cocotb.test()
async def test_k1(dut):
    """k = 1 with n = 2t + 1."""
    bench = Bench(dut, dma_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    for n in (3, 9, 17):
        prof = sp.Profile(poly=0x11D, fcr=1, n=n, k=1, budget=2047, max_list=4, stop_rule="A")
        code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
        llr = np.clip(channel.awgn_llrs(codeword(code, rng), 0.7, rng) * 2, -128, 127)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"k = 1 RS({n},1)")


@cocotb.test()
async def test_rs255_cycles(dut):
    """RS(255,223) words just past t errors: L = 1 at cost 256 (limit 4,000
    cycles from the start to the selection result) and max list 4 at cost 640
    (limit 12,000), with the cycles of every stage, the extrinsic output on."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 255, 223)
    limits = {1: (256, 4000), 4: (640, 12000)}
    worst = {}
    profiles = [sp.Profile(poly=0x11D, fcr=1, n=255, k=223, budget=budget, max_list=max_list,
                           stop_rule="A") for max_list, (budget, _) in limits.items()]
    for word in range(3):
        # the first word fails; the others are rescued, so the rebuild runs
        for _ in range(200):
            llr = channel_word(code, rng, 5.5, code.t + 1, code.t + 2)
            rescued = all(sp.soft_decode(llr, prof).status == "OK" for prof in profiles)
            if rescued == (word > 0):
                break
        else:
            raise AssertionError("no RS(255,223) word of the wanted kind")
        for max_list, (budget, limit) in limits.items():
            prof = sp.Profile(poly=0x11D, fcr=1, n=255, k=223, budget=budget, max_list=max_list,
                              stop_rule="A")
            got = await bench.run(prof, llr, beta=64)
            compare(dut, prof, llr, got, f"RS(255,223) word {word} max L {max_list} B {budget}",
                    beta=64)
            total = got["pass_ends"][-1]
            stages = ", ".join(f"{name} {got['stages'][name]}" for name in STAGES
                               if name in got["stages"])
            dut._log.info(f"RS(255,223) max L {max_list} B {budget}: {total} cycles to the "
                          f"selection result (limit {limit}); passes end at {got['pass_ends']}; "
                          f"{stages}")
            worst[max_list] = max(worst.get(max_list, 0), total)
    for max_list, (_, limit) in limits.items():
        assert worst[max_list] <= limit, f"max L {max_list}: {worst[max_list]} cycles"


@cocotb.test()
async def test_erasures_rule_a(dut):
    """Words with erased positions on a profile with ERASE_EN, list sizes 1 to 4: the result
    carries f and no erasure limit, and rule A counts only the positions that are not erased
    against n' - tau'. Also rule B with erasures and zero rows without ERASE_EN."""
    bench = Bench(dut, dma_rate=0.7, done_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    cases = [(1, 5, 1, "A"), (2, 5, 1, "A"), (3, 6, 0, "A"), (4, 4, 1, "A"), (2, 6, 1, "A"),
             (4, 1, 2, "A"), (4, 6, 3, "A"), (4, 5, 1, "B"), (3, 2, 4, "A")]
    differ = 0
    for number, (max_list, erasures, errors, rule) in enumerate(cases):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=max_list, stop_rule=rule)
        llr, _ = rule_a.erased_word(code, rng, erasures, errors)
        got = await bench.run(prof, llr, erasures=erasures, beta=32 if number % 2 else None)
        model = compare(dut, prof, llr, got, f"RS(40,32) rule {rule} max L {max_list} f {erasures} "
                        f"errors {errors}", erasures=erasures, beta=32 if number % 2 else None)
        plain = sp.soft_decode(llr, prof)
        differ += int((plain.list_size, plain.passes) != (model.list_size, model.passes))
    assert differ >= 3, f"only {differ} words where erasures change the stopping decision"
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")
    llr, _ = rule_a.erased_word(code, rng, 5, 1)
    got = await bench.run(prof, llr)
    compare(dut, prof, llr, got, "zero rows without ERASE_EN")


@cocotb.test()
async def test_erasures_rs255_cycles(dut):
    """RS(255,223) words with 20 erased positions and errors past what the hard decoder
    corrects: L = 1 at cost 256 and max list 4 at cost 640 within the same limits of 4,000
    and 12,000 cycles to the selection result as words without erasures."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 255, 223)
    limits = {1: (256, 4000), 4: (640, 12000)}
    worst = {}
    for word, (erasures, errors) in enumerate(((20, 7), (28, 3))):
        llr, _ = rule_a.erased_word(code, rng, erasures, errors)
        for max_list, (budget, limit) in limits.items():
            prof = sp.Profile(poly=0x11D, fcr=1, n=255, k=223, budget=budget, max_list=max_list,
                              stop_rule="A")
            got = await bench.run(prof, llr, erasures=erasures)
            compare(dut, prof, llr, got, f"RS(255,223) f {erasures} errors {errors} max L {max_list} "
                    f"B {budget}", erasures=erasures)
            total = got["pass_ends"][-1]
            dut._log.info(f"RS(255,223) f {erasures} max L {max_list} B {budget}: {total} cycles to "
                          f"the selection result (limit {limit}); passes end at {got['pass_ends']}")
            worst[max_list] = max(worst.get(max_list, 0), total)
    for max_list, (_, limit) in limits.items():
        assert worst[max_list] <= limit, f"max L {max_list}: {worst[max_list]} cycles"


@cocotb.test()
async def test_rs255_list1_occupancy(dut):
    """Engine time per word at RS(255,223), list size 1 and cost 256 (the line-rate escalation
    profile), start handshake to done handshake, on words just past t errors, each word once
    without and once with the extrinsic output."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 0, 255, 223)
    prof = sp.Profile(poly=0x11D, fcr=0, n=255, k=223, budget=256, max_list=1, stop_rule="A")
    occupancy = {None: [], 64: []}
    for word in range(12):
        llr = channel_word(code, rng, 5.5, code.t + 1, code.t + 2)
        for beta in occupancy:
            got = await bench.run(prof, llr, beta=beta)
            compare(dut, prof, llr, got, f"RS(255,223) L 1 B 256 word {word} beta {beta}",
                    beta=beta)
            occupancy[beta].append(got["cycles"])
            assert got["pass_ends"][-1] <= 4000, f"word {word}: pass result at {got['pass_ends'][-1]} cycles"
    dut._log.info(f"OCCUPANCY RS(255,223) L 1 B 256, start to done in cycles: {occupancy[None]}")
    dut._log.info(f"OCCUPANCY RS(255,223) L 1 B 256 extrinsic on, start to done in cycles: "
                  f"{occupancy[64]}")


@cocotb.test()
async def test_abort(dut):
    """Abort in mid-pass at several points; the engine is idle within the bound
    and the next word decodes as the model says."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")
    # cycles after the start, or the state to abort in (factor, release)
    for at in (30, 400, 1500, 3000, "state 10", "state 13"):
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        await bench.request(prof, llr, 5)
        dut.start_valid.value = 1
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0
        if isinstance(at, int):
            for _ in range(at):
                await FallingEdge(dut.clk)
        else:
            target = int(at.split()[1])
            waited = 0
            while int(dut.u_engine.state_q.value) != target:
                # a word without a candidate asks first, and the scheduler refuses it
                dut.ask_done.value = int(dut.ask_valid.value)
                await FallingEdge(dut.clk)
                dut.ask_done.value = 0
                waited += 1
                assert waited < WORD_LIMIT, f"never reached {at}"
            for _ in range(3):
                await FallingEdge(dut.clk)
        state = int(dut.u_engine.state_q.value)
        dut.tb_abort.value = 1
        await FallingEdge(dut.clk)
        dut.tb_abort.value = 0
        waited = 1
        while not int(dut.start_ready.value):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited <= 10 * ABORT_CYCLES, "engine not idle after the abort"
        assert waited <= ABORT_CYCLES, f"idle {waited} cycles after the abort"
        assert not int(dut.done_valid.value) and not int(dut.dma_valid.value)
        dut._log.info(f"abort after {at} cycles in state {state}: idle after {waited}")
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"word after the abort at {at}")


@cocotb.test()
async def test_abort_in_solver(dut):
    """Abort while the rebuild's key-equation solver holds a series. The solver
    has no clear, so the rebuild drains it, and the next rescued word, which
    needs the solver again, must still decode as the model says."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")
    solver_ready = dut.u_engine.u_select.u_rebuild.kes_in_ready
    aborts = 0
    for delay in (0, 5, 7, 8, 9, 12):
        for _ in range(300):
            llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
            if sp.soft_decode(llr, prof).status == "OK":
                break
        else:
            raise AssertionError("no rescued word in 300 hard failures")
        await bench.request(prof, llr, 5)
        dut.start_valid.value = 1
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0
        waited = 0
        while int(solver_ready.value):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < WORD_LIMIT, "the solver never started"
        for _ in range(delay):
            await FallingEdge(dut.clk)
        busy = not int(solver_ready.value)
        dut.tb_abort.value = 1
        await FallingEdge(dut.clk)
        dut.tb_abort.value = 0
        aborts += busy
        waited = 1
        while not int(dut.start_ready.value):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited <= 10 * ABORT_CYCLES, "engine not idle after the abort"
        assert waited <= ABORT_CYCLES, f"idle {waited} cycles after the abort"
        dut._log.info(f"abort {delay} cycles into the solver (busy {busy}): idle after {waited}")
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"word after the abort {delay} cycles into the solver")
    assert aborts > 0, "no abort met a busy solver"


@cocotb.test()
async def test_abort_in_rows(dut):
    """Abort while the assigner offers a row of the matrix (the first, a middle and the next to
    last), so that the next row is still offered, and not taken, in the cycle of the units'
    clear, which withdraws it. The engine is idle within the bound and the next word decodes as
    the model says."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")
    engine = dut.u_engine
    for rank in (0, 17, code.n - 2):
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        await bench.request(prof, llr, 5)
        dut.start_valid.value = 1
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0
        waited = 0
        while not (int(engine.state_q.value) == 7 and int(engine.assign_mult_valid.value)
                   and int(engine.u_assign.row_rank_q.value) == rank):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < WORD_LIMIT, f"the rows never reached rank {rank}"
        dut.tb_abort.value = 1
        await FallingEdge(dut.clk)
        dut.tb_abort.value = 0
        await Timer(1, unit="ns")
        withdrawn = (int(engine.units_clear_q.value) and int(engine.assign_mult_valid.value)
                     and not int(engine.assign_mult_ready.value))
        assert withdrawn, f"stimulus: no row waits in the clear cycle of the abort at rank {rank}"
        cleared_rank = int(engine.u_assign.row_rank_q.value)
        waited = 1
        while not int(dut.start_ready.value):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited <= 10 * ABORT_CYCLES, "engine not idle after the abort"
        assert waited <= ABORT_CYCLES, f"idle {waited} cycles after the abort"
        assert not int(engine.assign_mult_valid.value), "a row offered after the clear"
        dut._log.info(f"abort on the row of rank {rank}: row {cleared_rank} withdrawn by the clear, "
                      f"idle after {waited}")
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"word after the abort on the row of rank {rank}")


@cocotb.test()
async def test_parity_retention(dut):
    """A retention parity error once restarts the word (retried); one on every
    read of an address fails it poisoned with the hard decisions."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")
    llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
    await bench.fault(17, 1)
    got = await bench.run(prof, llr)
    compare(dut, prof, llr, got, "one retention error", retried=True)
    await bench.fault(9, 15)
    got = await bench.run(prof, llr)
    compare(dut, prof, llr, got, "persistent retention error", retried=True, poisoned=True)
    await bench.fault(0, 0)


@cocotb.test()
async def test_parity_engine_ram(dut):
    """A flipped bit in the front end's position RAM after it is written: the
    sort's read fails parity and the word restarts from the retention store."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="B")
    llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
    flipped = []

    async def flip(cycle):
        state = int(dut.u_engine.state_q.value)
        if state == 3 and not flipped:
            memory = dut.u_engine.u_frontend.u_position_ram.mem
            value = int(memory[11].value)
            memory[11].value = value ^ 1
            flipped.append(cycle)

    got = await bench.run(prof, llr, hook=flip)
    assert flipped, "never reached the sort"
    compare(dut, prof, llr, got, "position RAM flip", retried=True)

    flipped.clear()

    async def flip_rows(cycle):
        state = int(dut.u_engine.state_q.value)
        if state == 8 and not flipped:
            memory = dut.u_engine.u_rows.u_row_ram.mem
            value = int(memory[0].value)
            memory[0].value = value ^ (1 << 3)
            flipped.append(cycle)

    got = await bench.run(prof, llr, hook=flip_rows)
    assert flipped, "never reached the interpolation"
    compare(dut, prof, llr, got, "row RAM flip", retried=True)

    # the by-stream copy that the rebuild reads, on a word with candidates
    for _ in range(300):
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        if sp.soft_decode(llr, prof).status == "OK":
            break
    flipped.clear()

    async def flip_table(cycle):
        state = int(dut.u_engine.state_q.value)
        if state == 8 and not flipped:
            memory = dut.u_engine.u_table.u_table_ram.mem
            value = int(memory[20].value)
            memory[20].value = value ^ (1 << 5)
            flipped.append(cycle)

    got = await bench.run(prof, llr, hook=flip_table)
    assert flipped, "never reached the interpolation"
    compare(dut, prof, llr, got, "by-stream table flip", retried=True)


def rescued_or_failed(code, prof, rng, status):
    for _ in range(300):
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        if sp.soft_decode(llr, prof).status == status:
            return llr
    raise AssertionError(f"no {status} word in 300 hard failures")


class WordRamFlip:
    """Flips the parity bit of message symbol ``address`` in the selector's best slot when the
    engine enters ``state``, on the first entry only or on every entry."""

    def __init__(self, dut, state, address, every=False):
        self.dut = dut
        self.state = state
        self.address = address
        self.every = every
        self.previous = None
        self.flips = 0

    async def __call__(self, cycle):
        state = int(self.dut.u_engine.state_q.value)
        entered = state == self.state and self.previous != self.state
        self.previous = state
        if entered and (self.every or not self.flips):
            select = self.dut.u_engine.u_select
            memory = select.g_slot[int(select.best_slot_q.value)].u_word_ram.mem
            memory[self.address].value = int(memory[self.address].value) ^ WORD_RAM_PARITY
            self.flips += 1


@cocotb.test()
async def test_parity_word_ram(dut):
    """Parity of the released word. The selector reads the k message symbols once
    before the word result (engine state 12): a flipped parity bit there restarts
    the word (retried), and one on both tries poisons it with the hard
    decisions. For a FAILED word the check reads the retention store, and a
    fault there restarts the word too. A flip after the check, in the release
    (state 13), keeps the release's outcome: FAILED, poisoned, not retried, with
    the k bytes as sent and no list size, passes or corrections."""
    bench = Bench(dut, dma_rate=0.8)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4, stop_rule="A")

    for address in (0, 31):
        llr = rescued_or_failed(code, prof, rng, "OK")
        flip = WordRamFlip(dut, 12, address)
        got = await bench.run(prof, llr, hook=flip)
        assert flip.flips == 1, f"{flip.flips} flips"
        compare(dut, prof, llr, got, f"word RAM symbol {address} flipped in the check", retried=True)

    llr = rescued_or_failed(code, prof, rng, "OK")
    flip = WordRamFlip(dut, 12, 20, every=True)
    got = await bench.run(prof, llr, hook=flip)
    assert flip.flips == 2, f"{flip.flips} flips"
    compare(dut, prof, llr, got, "word RAM flipped in both checks", retried=True, poisoned=True)

    llr = rescued_or_failed(code, prof, rng, "FAILED")
    armed = []

    async def retention_fault(cycle):
        state = int(dut.u_engine.state_q.value)
        if armed and armed[-1] == cycle - 1:
            dut.tb_fault_en.value = 0
        if state == 12 and not armed:
            dut.tb_fault_en.value = 1
            dut.tb_fault_addr.value = prof.k - 1
            dut.tb_fault_count.value = 1
            armed.append(cycle)
            return True
        return False

    got = await bench.run(prof, llr, hook=retention_fault)
    dut.tb_fault_en.value = 0
    assert armed, "never reached the check"
    compare(dut, prof, llr, got, "retention fault in the check of a FAILED word", retried=True)

    llr = rescued_or_failed(code, prof, rng, "OK")
    flip = WordRamFlip(dut, 13, prof.k - 1)
    got = await bench.run(prof, llr, hook=flip)
    assert flip.flips == 1, f"{flip.flips} flips"
    model = sp.soft_decode(llr, prof)
    res = got["result"]
    want = {"status": STATUS["FAILED"], "path": PATH_SOFT, "flags": FLAG_SCREENED | FLAG_POISONED,
            "corrected": 0, "list_size": 0, "passes": 0}
    problems = list(got["problems"])
    problems += [f"{name} {res[name]}, expected {value}" for name, value in want.items() if res[name] != value]
    if got["message"] != [int(v) for v in model.word[:prof.k]]:
        problems.append(f"message differs from the released word ({len(got['message'])} bytes)")
    for line in problems:
        dut._log.error(f"flip in the release: {line}")
    assert not problems, f"flip in the release: {len(problems)} mismatches"


@cocotb.test()
async def test_small_budgets(dut):
    """Budgets of 0, below k (no R pre-assignment, m_R = 0, roots of v) and at k."""
    bench = Bench(dut, dma_rate=0.8)
    await bench.start()
    rng = numpy_rng()
    for word in range(6):
        prof = random_profile(rng, n_low=20, n_high=48)
        prof.budget = int((0, prof.k // 2, prof.k - 1, prof.k, prof.k + 3, 2 * prof.k)[word])
        code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
        llr = np.clip(channel.awgn_llrs(codeword(code, rng), 0.6, rng) * 2, -128, 127)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"RS({prof.n},{prof.k}) B {prof.budget} max L "
                f"{prof.max_list} rule {prof.stop_rule}")


def ext_cases(prof, model):
    """Cases of the extrinsic tests that one OK word shows."""
    if model.status != "OK":
        return set()
    last = model.trace[-1]
    released = np.asarray(model.word)
    competitors = {tuple(int(v) for v in c) for c in last.candidates
                   if not np.array_equal(c, released)}
    cases = {f"L {model.list_size} rule {prof.stop_rule}"}
    if last.reused:
        cases.add("reused")
    if prof.stop_rule == "B" and (last.winner is None
                                  or not np.array_equal(last.candidates[last.winner], released)):
        cases.add("rule B, d from an earlier pass")
    if competitors:
        cases.add("competitor")
    if len(competitors) >= 2:
        cases.add("two competitors")
    return cases


EXT_CASES = [f"L {size} rule {rule}" for size in range(1, 5) for rule in "AB"] + [
    "reused", "rule B, d from an earlier pass", "competitor", "two competitors"]


def ambiguous_word(code, rng, ways):
    """LLRs between two or three codewords at the minimum distance from each other (c, c + e
    and c + a e, e a shifted generator). On the positions of e the hard decisions follow the
    words in turn, with one position of a two-way word on neither, and the bits that lead to
    any of the words get small magnitudes, so the list decoder tends to find them all."""
    gf = code.gf
    generator = gf.poly_from_roots(gf.alpha_pow(code.fcr + np.arange(code.nk)))
    first = codeword(code, rng)
    shift = int(rng.integers(0, code.k))
    offset = np.zeros(code.n, dtype=np.int64)
    offset[shift:shift + code.nk + 1] = np.asarray(generator, dtype=np.int64)
    offset = offset[::-1]
    words = [first, first ^ offset, first ^ gf.mul(offset, int(rng.integers(2, 256)))][:ways]
    for word in words:
        assert not np.any(code.syndromes(word)), "offset word is not a codeword"
    differ = np.flatnonzero(offset)
    rng.shuffle(differ)
    received = first.copy()
    for index, s in enumerate(differ):
        received[s] = words[index % ways][s]
    if ways == 2:
        third = differ[-1]
        received[third] = first[third] ^ int(rng.integers(1, 256))
        if received[third] == words[1][third]:
            received[third] ^= 0x80
    magnitude = rng.integers(40, 90, size=(code.n, 8))
    for s in differ:
        near = 0
        for word in words:
            near |= int(word[s] ^ received[s])
        for b in range(8):
            if near >> b & 1:
                magnitude[s, b] = rng.integers(1, 12)
    bits = (received[:, None] >> np.arange(8)) & 1
    return magnitude * (1 - 2 * bits)


AMBIGUOUS_CODES = [(40, 32, 640), (30, 20, 1000), (24, 16, 640), (24, 12, 1000), (24, 8, 1000)]


def find_ext_word(rng, wanted, tries=400):
    """A code, profile and word showing one of the wanted cases: words between two codewords
    mostly, channel words at t + 1 to t + 3 errors otherwise."""
    for attempt in range(tries):
        n, k, budget = AMBIGUOUS_CODES[int(rng.integers(0, len(AMBIGUOUS_CODES)))]
        prof = sp.Profile(poly=int(rng.choice([0x11D, 0x12B])), fcr=int(rng.integers(0, 3)),
                          n=n, k=k, budget=budget, max_list=int(rng.integers(1, 5)),
                          stop_rule=str(rng.choice(["A", "B"])))
        code = sp.Code(prof.poly, prof.fcr, prof.n, prof.k)
        if attempt % 4 == 3:
            llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        else:
            llr = ambiguous_word(code, rng, 2 + attempt % 2)
        model = sp.soft_decode(llr, prof)
        cases = ext_cases(prof, model) & wanted
        if cases:
            return prof, llr, cases
    return None


@cocotb.test()
async def test_ext_cases(dut):
    """Extrinsic values of released words against the model: list sizes 1 to 4 under both
    stopping rules, a reused last pass, a rule-B word whose released word came from an earlier
    pass, last passes with one and two competitors, beta 0 and 127, with backpressure on the
    bytes and the extrinsic symbols."""
    bench = Bench(dut, dma_rate=0.7, ext_rate=0.4)
    await bench.start()
    rng = numpy_rng()
    missing = set(EXT_CASES)
    betas = [0, 127, 1, 64]
    words = 0
    while missing:
        found = find_ext_word(rng, missing)
        if found is None:
            break
        prof, llr, cases = found
        beta = betas[words % len(betas)]
        got = await bench.run(prof, llr, beta=beta)
        compare(dut, prof, llr, got, f"RS({prof.n},{prof.k}) max L {prof.max_list} rule "
                f"{prof.stop_rule} beta {beta}: {sorted(cases)}", beta=beta)
        missing -= cases
        words += 1
    assert not missing, f"no word found for {sorted(missing)}"


@cocotb.test()
async def test_ext_mixed(dut):
    """Words with and without the extrinsic output in turn, FAILED words of an extrinsic
    profile (no symbols), and random words at beta 0 and 127 with the extrinsic stream stalled
    for long stretches."""
    bench = Bench(dut, dma_rate=0.8, ext_rate=0.15)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    seen = {"OK": 0, "FAILED": 0}
    # 4 words in CI, every list size and both rules, and 10 in make regress
    for word in range(scaled(10, 4)):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=1 + word % 4,
                          stop_rule="AB"[word % 2])
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        beta = None if word % 2 else (0, 127)[word // 2 % 2]
        got = await bench.run(prof, llr, beta=beta)
        model = compare(dut, prof, llr, got, f"word {word} beta {beta}", beta=beta)
        if beta is not None:
            seen[model.status] += 1
    for status in ("OK", "FAILED"):
        if not seen[status]:
            prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=4,
                              stop_rule="A")
            llr = rescued_or_failed(code, prof, rng, status)
            got = await bench.run(prof, llr, beta=16)
            compare(dut, prof, llr, got, f"{status} word beta 16", beta=16)


class CompetitorFlip:
    """Flips the parity bit of symbol ``address`` in a word RAM slot of the candidate set other
    than the released word's when the engine enters ``state``, once."""

    def __init__(self, dut, state, address):
        self.dut = dut
        self.state = state
        self.address = address
        self.previous = None
        self.slot = None

    async def __call__(self, cycle):
        state = int(self.dut.u_engine.state_q.value)
        entered = state == self.state and self.previous != self.state
        self.previous = state
        if entered and self.slot is None:
            select = self.dut.u_engine.u_select
            member = int(select.select_release_member.value)
            best = int(select.best_slot_q.value)
            others = [slot for slot in range(5) if member >> slot & 1 and slot != best]
            assert others, "no competitor slot in the candidate set"
            self.slot = others[-1]
            memory = select.g_slot[self.slot].u_word_ram.mem
            memory[self.address].value = int(memory[self.address].value) ^ WORD_RAM_PARITY


@cocotb.test()
async def test_ext_parity(dut):
    """Parity of an extrinsic release. A flipped parity bit of the last parity symbol (n - 1)
    of a competitor's slot, which the message check of a word without extrinsic never reads,
    restarts the word when it is flipped as the check starts (retried, values as the model
    says). Flipped once the release stream has begun, it poisons the word: FAILED, poisoned,
    not retried, with all k bytes and n symbols sent as read."""
    bench = Bench(dut, dma_rate=0.8, ext_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    found = find_ext_word(rng, {"competitor"})
    assert found is not None, "no word with a competitor"
    prof, llr, _ = found
    beta = 40

    flip = CompetitorFlip(dut, 12, prof.n - 1)
    got = await bench.run(prof, llr, hook=flip, beta=beta)
    assert flip.slot is not None, "never reached the check"
    compare(dut, prof, llr, got, f"competitor slot {flip.slot} flipped in the check",
            retried=True, beta=beta)

    flip = CompetitorFlip(dut, 13, prof.n - 1)
    got = await bench.run(prof, llr, hook=flip, beta=beta)
    assert flip.slot is not None, "never reached the release"
    model = sp.soft_decode(llr, prof)
    res = got["result"]
    want = {"status": STATUS["FAILED"], "path": PATH_SOFT, "flags": FLAG_SCREENED | FLAG_POISONED,
            "corrected": 0, "list_size": 0, "passes": 0}
    problems = list(got["problems"])
    problems += [f"{name} {res[name]}, expected {value}" for name, value in want.items()
                 if res[name] != value]
    if got["message"] != [int(v) for v in model.word[:prof.k]]:
        problems.append(f"message differs from the released word ({len(got['message'])} bytes)")
    compare_ext(prof, llr, got, model, beta, problems)
    for line in problems:
        dut._log.error(f"flip in the extrinsic release: {line}")
    assert not problems, f"flip in the extrinsic release: {len(problems)} mismatches"


@cocotb.test()
async def test_ext_abort(dut):
    """Abort in the middle of an extrinsic release, with symbols inside the extrinsic datapath:
    the engine is idle within the bound with no byte or symbol offered, and the next extrinsic
    word gives the model's values."""
    bench = Bench(dut, ext_rate=0.5)
    await bench.start()
    rng = numpy_rng()
    found = find_ext_word(rng, {"competitor"})
    assert found is not None, "no word with a competitor"
    prof, llr, _ = found
    for delay in (3, prof.k + 5):
        await bench.request(prof, llr, 4, beta=90)
        dut.start_valid.value = 1
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0
        waited = 0
        while int(dut.u_engine.state_q.value) != 13:
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < WORD_LIMIT, "never reached the release"
        symbols = 0
        for _ in range(delay):
            dut.dma_ready.value = 1
            dut.ext_ready.value = int(random.random() < 0.5)
            await Timer(1, unit="ns")
            symbols += int(dut.ext_valid.value) and int(dut.ext_ready.value)
            await FallingEdge(dut.clk)
        dut.dma_ready.value = 0
        dut.ext_ready.value = 0
        busy = int(dut.u_engine.u_release.u_extrinsic.out_valid.value)
        dut.tb_abort.value = 1
        await FallingEdge(dut.clk)
        dut.tb_abort.value = 0
        waited = 1
        while not int(dut.start_ready.value):
            assert not int(dut.ext_valid.value) and not int(dut.dma_valid.value)
            await FallingEdge(dut.clk)
            waited += 1
            assert waited <= 10 * ABORT_CYCLES, "engine not idle after the abort"
        assert waited <= ABORT_CYCLES, f"idle {waited} cycles after the abort"
        assert not int(dut.ext_valid.value) and not int(dut.dma_valid.value)
        dut._log.info(f"abort {delay} cycles into the extrinsic release ({symbols} symbols taken, "
                      f"datapath holding a symbol {busy}): idle after {waited}")
        got = await bench.run(prof, llr, beta=90)
        compare(dut, prof, llr, got, f"extrinsic word after the abort {delay} cycles into the "
                f"release", beta=90)


def failing_word(code, prof, rng):
    """A word without a candidate at the profile's list size."""
    for _ in range(300):
        llr = channel_word(code, rng, 6.2, code.t + 2, code.t + 5)
        if rule_a.soft_decode(llr, prof, False, 0).status == "FAILED":
            return llr
    raise AssertionError("no failing word in 300 tries")


def check_handed_over(dut, prof, llr, got, label, flags):
    model = rule_a.soft_decode(llr, prof, False, 0)
    problems = list(got["problems"])
    handed = got["handed_over"]
    if handed is None or got["result"] is not None:
        problems.append("the word was not handed over")
    else:
        want = {"status": STATUS["FAILED"], "path": PATH_SOFT, "flags": flags, "corrected": 0,
                "list_size": model.list_size, "passes": model.passes, "rob_idx": (dut_seq(dut)) % 64,
                "ret_slot": 3}
        for name, value in want.items():
            if handed[name] != value:
                problems.append(f"ask {name} {handed[name]}, expected {value}")
    if len(got["asks"]) != 1:
        problems.append(f"{len(got['asks'])} asks")
    for line in problems[:10]:
        dut._log.error(f"{label}: {line}")
    assert not problems, f"{label}: {len(problems)} mismatches"
    dut._log.info(f"{label}: handed over at L {model.list_size}, passes {model.passes}")


def dut_seq(dut):
    return int(dut.req_seq.value)


@cocotb.test()
async def test_ask_taken(dut):
    """Words without a candidate are handed over: no byte, no done beat, the engine idle again,
    and a following word decodes as usual."""
    bench = Bench(dut, dma_rate=0.7, done_rate=0.7)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    for word in range(scaled(4, 2)):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=(1, 3)[word % 2],
                          stop_rule=("A", "B")[word % 2])
        llr = failing_word(code, prof, rng)
        bench.ask_take = True
        bench.ask_wait = (0, 4)
        got = await bench.run(prof, llr)
        check_handed_over(dut, prof, llr, got, f"handed-over word {word}", FLAG_SCREENED)
        # the next word on the same engine, refused if it asks
        bench.ask_take = False
        llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"word after hand-over {word}")


@cocotb.test()
async def test_ask_refused(dut):
    """An ask answered not taken after a wait: the word streams its hard decisions and completes
    FAILED as before."""
    bench = Bench(dut, dma_rate=0.6, done_rate=0.6)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    bench.ask_wait = (3, 12)
    for word in range(scaled(4, 2)):
        prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=2,
                          stop_rule=("A", "B")[word % 2])
        llr = failing_word(code, prof, rng)
        got = await bench.run(prof, llr)
        compare(dut, prof, llr, got, f"refused word {word}")


@cocotb.test()
async def test_ask_retried(dut):
    """A word restarted after a retention parity error shows the retried flag on its request
    port from the restart, and its ask carries it into the hand-over."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=2, stop_rule="A")
    llr = failing_word(code, prof, rng)
    await bench.fault(17, 1)
    bench.ask_take = True
    got = await bench.run(prof, llr)
    await bench.fault(0, 0)
    check_handed_over(dut, prof, llr, got, "retried hand-over", FLAG_SCREENED | FLAG_RETRIED)
    rob_idx = dut_seq(dut) % 64
    seen = {flags for flags, index in got["word_reqs"] if index == rob_idx}
    assert FLAG_SCREENED in seen, f"request flags before the restart not shown: {seen}"
    assert FLAG_SCREENED | FLAG_RETRIED in seen, f"retried flag not shown after the restart: {seen}"


@cocotb.test()
async def test_no_ask_poisoned(dut):
    """A word poisoned by a second parity error streams its hard decisions without asking, even
    when the scheduler would take it."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=2, stop_rule="A")
    llr = failing_word(code, prof, rng)
    bench.ask_take = True
    await bench.fault(9, 15)
    got = await bench.run(prof, llr)
    await bench.fault(0, 0)
    compare(dut, prof, llr, got, "poisoned word", retried=True, poisoned=True)


@cocotb.test()
async def test_abort_while_asking(dut):
    """An abort while the ask waits for its answer: the engine drops the ask, is idle within the
    bound with nothing sent, and the next word decodes as the model says."""
    bench = Bench(dut)
    await bench.start()
    rng = numpy_rng()
    code = sp.Code(0x11D, 1, 40, 32)
    prof = sp.Profile(poly=0x11D, fcr=1, n=40, k=32, budget=640, max_list=2, stop_rule="B")
    llr = failing_word(code, prof, rng)
    await bench.request(prof, llr, 6)
    dut.start_valid.value = 1
    await FallingEdge(dut.clk)
    dut.start_valid.value = 0
    waited = 0
    while not int(dut.ask_valid.value):
        assert not int(dut.dma_valid.value) and not int(dut.done_valid.value), "output before the ask"
        await FallingEdge(dut.clk)
        waited += 1
        assert waited < WORD_LIMIT, "no ask"
    first = int(dut.ask_result.value)
    for _ in range(6):
        await FallingEdge(dut.clk)
        assert int(dut.ask_valid.value) and int(dut.ask_result.value) == first, "ask not held"
        assert not int(dut.dma_valid.value) and not int(dut.done_valid.value), "output while asking"
    dut.tb_abort.value = 1
    await FallingEdge(dut.clk)
    dut.tb_abort.value = 0
    waited = 1
    while not int(dut.start_ready.value):
        assert not int(dut.ask_valid.value), "ask after the abort"
        await FallingEdge(dut.clk)
        waited += 1
        assert waited <= 10 * ABORT_CYCLES, "engine not idle after the abort"
    assert waited <= ABORT_CYCLES, f"idle {waited} cycles after the abort"
    llr = channel_word(code, rng, 6.2, code.t + 1, code.t + 3)
    got = await bench.run(prof, llr)
    compare(dut, prof, llr, got, "word after the abort while asking")
