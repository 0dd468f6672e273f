"""Key-equation solver against galois codewords and a reference Berlekamp-Massey."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import kes_ref as ref

CLOCK_NS = 10
LATENCY_EXTRA_MAX = 4


@dataclass
class Word:
    poly: int
    fcr: int
    nk: int
    n: int
    syndromes: list
    errors: dict = None
    ctx_fill: int = 0
    ctx: int = None
    accept_cycle: int = None
    valid_cycle: int = None

    @property
    def t(self):
        return self.nk // 2


def error_word(rng, errors, profile=None):
    """Syndromes of the given number of random errors, which are those of any
    codeword with these errors."""
    poly, fcr, nk, n = profile or ref.random_profile(rng)
    planted = ref.random_errors(n, min(errors, n), rng)
    return Word(poly, fcr, nk, n, ref.error_syndromes(poly, n, fcr, nk, planted), planted)


def codeword_word(rng, errors, profile):
    """A galois codeword with random errors, syndromes by polynomial evaluation."""
    poly, fcr, nk, n = profile
    word = ref.codeword(poly, n, nk, fcr, rng)
    received, planted = ref.plant_errors(word, min(errors, n), rng)
    return Word(poly, fcr, nk, n, ref.syndromes(poly, received, fcr, nk), planted)


def sequence_word(rng, syndromes, profile):
    poly, fcr, nk, n = profile
    return Word(poly, fcr, nk, n, list(syndromes[:nk]) + [0] * (ref.NK_MAX - nk))


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_syndromes.value = 0
    dut.in_nk.value = 0
    dut.in_red.value = 0
    dut.in_ctx_fill.value = 0
    dut.out_ready.value = 0
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def check_result(dut, word, locator, evaluator, length, syndromes, ctx):
    """Compare one result with the references; returns a list of problems."""
    problems = []
    t = word.t
    ref_locator, ref_length = ref.berlekamp_massey(word.poly, word.syndromes[: word.nk])
    errors = "none planted" if word.errors is None else len(word.errors)
    label = f"poly {word.poly:#x} fcr {word.fcr} nk {word.nk} n {word.n} errors {errors}"

    if syndromes != word.syndromes:
        problems.append(f"{label}: syndromes not passed on")
    if ctx != word.ctx:
        problems.append(f"{label}: context not passed on")
    if length != ref_length:
        problems.append(f"{label}: L {length}, reference {ref_length}")
    planted = word.errors is not None and len(word.errors) <= t
    if planted and length != len(word.errors):
        problems.append(f"{label}: L {length} for {len(word.errors)} errors")
    if locator[0] == 0:
        problems.append(f"{label}: Lambda_0 is zero")
        return problems
    if ref_length > t:
        return problems

    # Locator, unique up to the scale when L <= t
    got = ref.normalize(word.poly, locator)
    if got != ref.normalize(word.poly, ref_locator):
        problems.append(f"{label}: Lambda {got}, reference {ref_locator}")
    if planted:
        from_positions = ref.locator_from_positions(word.poly, word.n, list(word.errors))
        if got != from_positions:
            problems.append(f"{label}: Lambda {got}, from the error positions {from_positions}")

    # Evaluator, with the same scale as the locator
    want_omega = ref.evaluator(word.poly, word.syndromes, locator, word.nk)
    want_omega = (want_omega + [0] * ref.T_MAX)[: ref.T_MAX]
    if evaluator != want_omega:
        problems.append(f"{label}: Omega {evaluator}, S*Lambda mod x^nk {want_omega}")
    if planted:
        for pos, value in word.errors.items():
            found = ref.forney(word.poly, locator, evaluator, word.fcr, word.n, pos)
            if found != value:
                problems.append(f"{label}: Forney value at index {pos} is {found}, planted {value}")
    return problems


async def run_words(dut, words, in_gap=0.0, out_ready_rate=1.0, stall_burst=0):
    """Drive the words, take the results under the given backpressure and check
    each one. Returns the words with their accept and valid cycles."""
    ctx_width = len(dut.in_ctx_fill)
    queue = deque(words)
    in_flight = deque()
    done = []
    problems = []
    current = None
    cycle = 0
    stall_left = 0
    seen_valid = False
    last_out = None
    limit = sum(w.nk + 8 for w in words) * 40 + 1000

    while (queue or current or in_flight) and cycle < limit:
        # Inputs for the coming edge
        if current is None and queue and random.random() >= in_gap:
            current = queue.popleft()
            current.ctx_fill = random.getrandbits(ctx_width)
            dut.in_syndromes.value = ref.pack(current.syndromes)
            dut.in_nk.value = current.nk
            dut.in_red.value = ref.pack(ref.red_constants(current.poly))
            dut.in_ctx_fill.value = current.ctx_fill
        dut.in_valid.value = int(current is not None)
        if current is None:
            dut.in_syndromes.value = random.getrandbits(256)
            dut.in_ctx_fill.value = random.getrandbits(ctx_width)

        if stall_left > 0:
            stall_left -= 1
            ready = 0
        else:
            ready = int(random.random() < out_ready_rate)
            if not ready and stall_burst:
                stall_left = random.randint(0, stall_burst)
        dut.out_ready.value = ready

        await Timer(1, unit="ns")
        in_fire = int(dut.in_valid.value) and int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)
        if in_fire:
            current.ctx = int(dut.in_ctx.value)

        # Result side
        if out_valid:
            payload = (
                int(dut.out_locator.value),
                int(dut.out_evaluator.value),
                int(dut.out_length.value),
                int(dut.out_syndromes.value),
                int(dut.out_ctx.value),
            )
            assert in_flight, f"cycle {cycle}: result with no word in flight"
            word = in_flight[0]
            if not seen_valid:
                word.valid_cycle = cycle
                seen_valid = True
            elif payload != last_out:
                problems.append(f"cycle {cycle}: result changed while stalled")
            last_out = payload
            if ready:
                in_flight.popleft()
                seen_valid = False
                locator, evaluator, length, syndromes, ctx = payload
                problems += check_result(
                    dut,
                    word,
                    ref.unpack(locator, ref.T_MAX + 1),
                    ref.unpack(evaluator, ref.T_MAX),
                    length,
                    ref.unpack(syndromes, ref.NK_MAX),
                    ctx,
                )
                latency = word.valid_cycle - word.accept_cycle
                if latency > word.nk + LATENCY_EXTRA_MAX:
                    problems.append(f"nk {word.nk}: {latency} cycles from accept to valid")
                done.append(word)

        if in_fire:
            current.accept_cycle = cycle
            in_flight.append(current)
            current = None

        await FallingEdge(dut.clk)
        cycle += 1

    assert cycle < limit, "words did not finish"
    for line in problems[:10]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems in {len(words)} words"
    return done


@cocotb.test()
async def test_correctable(dut):
    """0 to t errors on mixed profiles: locator from the positions, L, Forney values."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for _ in range(1500):
        profile = ref.random_profile(rng)
        words.append(error_word(rng, rng.randint(0, profile[2] // 2), profile))
    done = await run_words(dut, words, in_gap=0.2, out_ready_rate=0.7)
    assert len(done) == len(words)
    counts = {}
    for word in words:
        key = "t errors" if len(word.errors) == word.t else ("none" if not word.errors else "fewer")
        counts[key] = counts.get(key, 0) + 1
    dut._log.info(f"checked {len(done)} words: {counts}")
    assert counts.get("t errors", 0) > 20 and counts.get("none", 0) > 5


@cocotb.test()
async def test_galois_codewords(dut):
    """Received words built from galois Reed-Solomon codewords, 0 to t + 2 errors."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    profiles = [ref.random_profile(rng, polys=[poly]) for poly in ref.EXHAUSTIVE_POLYS]
    profiles += [(0x11D, 0, 32, 255), (0x12B, 120, 16, 255), (0x187, 1, 2, 20)]
    words = []
    for profile in profiles:
        t = profile[2] // 2
        for errors in (0, rng.randint(1, t), t, t + 1, t + 2):
            words.append(codeword_word(rng, errors, profile))
    await run_words(dut, words, out_ready_rate=0.5)


@cocotb.test()
async def test_every_nk_full_errors(dut):
    """Each nk from 2 to 32 with exactly t errors, for each of the five polynomials."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for poly in ref.EXHAUSTIVE_POLYS:
        for nk in range(2, ref.NK_MAX + 1, 2):
            profile = ref.random_profile(rng, polys=[poly], nk=nk)
            words.append(error_word(rng, nk // 2, profile))
    await run_words(dut, words)


@cocotb.test()
async def test_beyond_t(dut):
    """More than t errors: L equals the reference linear complexity."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for _ in range(600):
        profile = ref.random_profile(rng)
        nk = profile[2]
        words.append(error_word(rng, rng.randint(nk // 2 + 1, nk + 6), profile))
    done = await run_words(dut, words, in_gap=0.1, out_ready_rate=0.6)
    assert len(done) == len(words)

    # Syndromes of many errors look random, and a random sequence of length 2t
    # almost always has linear complexity t, so L > t is rare here.
    spread = {}
    for word in words:
        excess = ref.berlekamp_massey(word.poly, word.syndromes[: word.nk])[1] - word.t
        spread[excess] = spread.get(excess, 0) + 1
    dut._log.info(f"L - t over {len(words)} words: {dict(sorted(spread.items()))}")


@cocotb.test()
async def test_sequences(dut):
    """Random and structured syndrome sequences, L from 0 to nk."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for nk in range(2, ref.NK_MAX + 1, 2):
        profile = ref.random_profile(rng, nk=nk)
        tab = ref.tables(profile[0])
        base = rng.randrange(1, 256)
        ratio = rng.randrange(1, 256)
        sequences = [
            [0] * nk,
            [0] * (nk - 1) + [rng.randrange(1, 256)],
            [rng.randrange(1, 256)] + [0] * (nk - 1),
            [tab.mul(base, tab.exp[(tab.log[ratio] * i) % 255]) for i in range(nk)],
            [0] * (nk // 2) + [rng.randrange(1, 256) for _ in range(nk - nk // 2)],
        ]
        zeros = rng.randrange(nk)
        sequences.append([0] * zeros + [rng.randrange(1, 256) for _ in range(nk - zeros)])
        sequences += [[rng.randrange(256) for _ in range(nk)] for _ in range(6)]
        words += [sequence_word(rng, seq, profile) for seq in sequences]
    rng.shuffle(words)
    done = await run_words(dut, words, in_gap=0.1, out_ready_rate=0.8)
    excess = [ref.berlekamp_massey(w.poly, w.syndromes[: w.nk])[1] - w.t for w in done]
    assert excess.count(excess[0]) < len(excess)
    assert sum(1 for e in excess if e > 0) >= 2 * 16, "too few sequences with L > t"
    assert sum(1 for w, e in zip(done, excess) if e == w.t) >= 16, "too few with L = nk"


@cocotb.test()
async def test_cycles(dut):
    """Back-to-back words with the output always ready: cycles from accept to valid per nk."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for nk in range(2, ref.NK_MAX + 1, 2):
        for _ in range(2):
            profile = ref.random_profile(rng, nk=nk)
            words.append(error_word(rng, rng.randint(0, nk // 2), profile))
    done = await run_words(dut, words)
    measured = {}
    for word in done:
        measured.setdefault(word.nk, set()).add(word.valid_cycle - word.accept_cycle)
    for nk, cycles in sorted(measured.items()):
        assert max(cycles) <= nk + LATENCY_EXTRA_MAX, f"nk {nk}: {cycles} cycles"
    summary = ", ".join(f"{nk}:{'/'.join(map(str, sorted(c)))}" for nk, c in sorted(measured.items()))
    dut._log.info(f"cycles from accept to valid per nk: {summary}")

    # Word period at full rate, start of one accept to the next
    periods = [b.accept_cycle - a.accept_cycle for a, b in zip(done, done[1:])]
    for word, period in zip(done, periods):
        assert period <= word.nk + LATENCY_EXTRA_MAX, f"nk {word.nk}: period {period}"
    spare = sorted({period - word.nk for word, period in zip(done, periods)})
    dut._log.info(f"word period at full rate: nk + {'/'.join(map(str, spare))} cycles")


@cocotb.test()
async def test_backpressure(dut):
    """Long output stalls and input gaps, result held stable until taken."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = [error_word(rng, rng.randint(0, 20)) for _ in range(120)]
    await run_words(dut, words, in_gap=0.3, out_ready_rate=0.3, stall_burst=40)


@cocotb.test()
async def test_reset_mid_word(dut):
    """A reset during a word drops it, and the next words decode normally."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    word = error_word(rng, 3, ref.random_profile(rng, nk=32))
    word.ctx_fill = 0
    dut.in_syndromes.value = ref.pack(word.syndromes)
    dut.in_nk.value = word.nk
    dut.in_red.value = ref.pack(ref.red_constants(word.poly))
    dut.in_valid.value = 1
    dut.out_ready.value = 1
    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(2, unit="ns")
    assert int(dut.out_valid.value) == 0
    assert int(dut.in_ready.value) == 1
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    for _ in range(40):
        assert int(dut.out_valid.value) == 0, "result of a word dropped by reset"
        await FallingEdge(dut.clk)
    words = [error_word(rng, rng.randint(0, 8)) for _ in range(20)]
    await run_words(dut, words)
