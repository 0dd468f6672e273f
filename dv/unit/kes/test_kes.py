"""Key-equation solver against galois codewords and a reference Berlekamp-Massey."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import kes_ref as ref
from sizes import scaled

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
    erased: list = field(default_factory=list)
    erase_count: int = None
    codeword: list = None
    received: list = None
    ctx_fill: int = 0
    ctx: int = None
    accept_cycle: int = None
    valid_cycle: int = None
    decoded_checked: bool = False

    def __post_init__(self):
        if self.erase_count is None:
            self.erase_count = len(self.erased)

    @property
    def t(self):
        return self.nk // 2

    @property
    def points(self):
        """Points of the first 32 erased symbols, which is all the solver gets."""
        return ref.erasure_points(self.poly, self.n, self.erased[: ref.ERASE_POINTS])

    @property
    def latency(self):
        return self.valid_cycle - self.accept_cycle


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


def errata_word(rng, errors, erasures, profile):
    """Syndromes of random errors plus erased positions whose error value may
    be 0, a transmitted 0 that needs no correction."""
    poly, fcr, nk, n = profile
    positions = rng.sample(range(n), errors + erasures)
    erased = sorted(positions[:erasures])
    planted = {pos: rng.randrange(1, 256) for pos in positions[erasures:]}
    for pos in erased:
        planted[pos] = 0 if rng.random() < 0.25 else rng.randrange(1, 256)
    synd = ref.error_syndromes(poly, n, fcr, nk, planted)
    return Word(poly, fcr, nk, n, synd, planted, erased)


def erased_codeword_word(rng, errors, erasures, profile):
    """A codeword of galois's generator polynomial with its erased symbols
    received as 0 and random errors elsewhere, syndromes by Horner's rule."""
    poly, fcr, nk, n = profile
    word = ref.product_codeword(poly, n, nk, fcr, rng)
    positions = rng.sample(range(n), errors + erasures)
    erased = sorted(positions[:erasures])
    received = list(word)
    planted = {}
    for pos in erased:
        received[pos] = 0
        planted[pos] = word[pos]
    for pos in positions[erasures:]:
        planted[pos] = rng.randrange(1, 256)
        received[pos] ^= planted[pos]
    synd = ref.table_syndromes(poly, received, fcr, nk)
    return Word(poly, fcr, nk, n, synd, planted, erased, codeword=word, received=received)


def sequence_word(rng, syndromes, profile):
    poly, fcr, nk, n = profile
    return Word(poly, fcr, nk, n, list(syndromes[:nk]) + [0] * (ref.NK_MAX - nk))


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_syndromes.value = 0
    dut.in_erasures.value = 0
    dut.in_nk.value = 0
    dut.in_red.value = 0
    dut.in_ctx_fill.value = 0
    dut.out_ready.value = 0
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def expected_result(word):
    """Psi (Psi_0 = 1) and L that the solver must give up to a scale."""
    f = word.erase_count
    points = word.points
    if f <= word.nk:
        return ref.errata_solver(word.poly, word.syndromes[: word.nk], word.nk, points)
    # Over n - k erasures only the first n - k points have a step to run in
    psi = [1]
    for point in points[: word.nk]:
        psi = ref.tables(word.poly).poly_mul(psi, [1, point])
    return psi, word.nk


def check_result(dut, word, locator, evaluator, length, erasures, syndromes, ctx):
    """Compare one result with the references; returns a list of problems."""
    problems = []
    t = word.t
    f = word.erase_count
    errors = "none planted" if word.errors is None else len(word.errors) - len(word.erased)
    label = f"poly {word.poly:#x} fcr {word.fcr} nk {word.nk} n {word.n} errors {errors} erasures {f}"

    if syndromes != word.syndromes:
        problems.append(f"{label}: syndromes not passed on")
    if ctx != word.ctx:
        problems.append(f"{label}: context not passed on")
    if erasures != f:
        problems.append(f"{label}: f {erasures}")
    want_psi, want_length = expected_result(word)
    if length != want_length:
        problems.append(f"{label}: L {length}, reference {want_length}")
    if locator[0] == 0:
        problems.append(f"{label}: Psi_0 is zero")
        return problems

    # Psi and Omega, both divided by Psi_0
    tab = ref.tables(word.poly)
    scale = tab.inv(locator[0])
    got_psi = ref.scale_by(word.poly, locator, scale)
    got_omega = ref.scale_by(word.poly, evaluator, scale)
    if got_psi != (want_psi + [0] * (ref.NK_MAX + 1))[: ref.NK_MAX + 1]:
        problems.append(f"{label}: Psi {ref.normalize(word.poly, locator)}, reference {want_psi}")
    want_omega = ref.evaluator(word.poly, word.syndromes, want_psi, word.nk)
    want_omega = (want_omega + [0] * ref.NK_MAX)[: ref.NK_MAX]
    if got_omega != want_omega:
        problems.append(f"{label}: Omega {got_omega}, S*Psi mod x^nk {want_omega}")

    # Without erasures, the textbook Berlekamp-Massey as a second reference
    if f == 0:
        bm_locator, bm_length = ref.berlekamp_massey(word.poly, word.syndromes[: word.nk])
        if length != bm_length:
            problems.append(f"{label}: L {length}, textbook Berlekamp-Massey {bm_length}")
        elif bm_length <= t and ref.normalize(word.poly, locator) != ref.normalize(word.poly, bm_locator):
            problems.append(f"{label}: Lambda {got_psi}, textbook Berlekamp-Massey {bm_locator}")

    # Within reach, the roots are the planted positions and the values correct
    if word.errors is None or f > word.nk:
        return problems
    error_count = len(word.errors) - f
    if 2 * error_count + f > word.nk:
        return problems
    if length != error_count + f:
        problems.append(f"{label}: L {length} for {error_count} errors and {f} erasures")
    from_positions = ref.locator_from_positions(word.poly, word.n, list(word.errors))
    if ref.normalize(word.poly, locator) != from_positions:
        problems.append(f"{label}: Psi {got_psi}, from the errata positions {from_positions}")
    if word.codeword is None:
        for pos, value in word.errors.items():
            found = ref.forney(word.poly, locator, evaluator, word.fcr, word.n, pos)
            if found != value:
                problems.append(f"{label}: Forney value at index {pos} is {found}, planted {value}")
    else:
        corrected = ref.errata_correct(word.poly, word.n, word.fcr, locator, evaluator, word.received)
        if corrected != word.codeword:
            problems.append(f"{label}: Psi and Omega do not correct the word to its codeword")
        decoded = ref.reedsolo_decode(word.poly, word.fcr, word.nk, word.received, word.erased)
        if decoded != corrected:
            problems.append(f"{label}: reedsolo decodes to another word")
        word.decoded_checked = True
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
            dut.in_erasures.value = ref.pack_erasures(current.erase_count, current.points)
            dut.in_nk.value = current.nk
            dut.in_red.value = ref.pack(ref.red_constants(current.poly))
            dut.in_ctx_fill.value = current.ctx_fill
        dut.in_valid.value = int(current is not None)
        if current is None:
            dut.in_syndromes.value = random.getrandbits(256)
            dut.in_erasures.value = random.getrandbits(len(dut.in_erasures))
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
                int(dut.out_erasures.value),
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
                locator, evaluator, length, erasures, syndromes, ctx = payload
                problems += check_result(
                    dut,
                    word,
                    ref.unpack(locator, ref.NK_MAX + 1),
                    ref.unpack(evaluator, ref.NK_MAX),
                    length,
                    erasures,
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
    # 500 words in CI, 1,500 in make regress
    for _ in range(scaled(1500, 500)):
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
    # 200 words in CI, 600 in make regress
    for _ in range(scaled(600, 200)):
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
    dut.in_erasures.value = 0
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


def latency_summary(words):
    spread = {}
    for word in words:
        spread[word.latency - word.nk] = spread.get(word.latency - word.nk, 0) + 1
    return ", ".join(f"nk + {extra}: {count}" for extra, count in sorted(spread.items()))


def shortened_n(rng, least):
    return 255 if rng.random() < 0.4 else rng.randint(least, 254)


@cocotb.test()
async def test_erasures_every_pair(dut):
    """nk = 32: every e and f with 2e + f <= 32, and 2e + f of 33 and 34, each as
    a codeword checked against reedsolo and as bare syndromes."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    nk = ref.NK_MAX
    pairs = [(e, f) for f in range(nk + 1) for e in range((nk - f) // 2 + 1)]
    pairs += [(e, f) for f in range(nk + 1) for e in range(nk) if 2 * e + f in (nk + 1, nk + 2)]
    words = []
    for errors, erasures in pairs:
        poly = rng.choice(ref.EXHAUSTIVE_POLYS)
        fcr = rng.choice([0, 1, 120, rng.randrange(256)])
        profile = (poly, fcr, nk, shortened_n(rng, nk + 1))
        words.append(erased_codeword_word(rng, errors, erasures, profile))
        words.append(errata_word(rng, errors, erasures, profile))
    assert sum(1 for e, f in pairs if 2 * e + f <= nk) == 289 and len(pairs) == 289 + 33
    # Every third pair in CI, both of its words, and every pair in make regress
    kept = range(0, len(pairs), scaled(1, 3))
    pairs = [pairs[index] for index in kept]
    words = [word for index in kept for word in words[2 * index:2 * index + 2]]
    done = await run_words(dut, words, in_gap=0.1, out_ready_rate=0.8)
    assert len(done) == len(words)
    within = sum(1 for e, f in pairs if 2 * e + f <= nk)
    decoded = sum(w.decoded_checked for w in done)
    dut._log.info(f"checked {len(done)} words over {len(pairs)} pairs, {within} of them within reach, "
                  f"{decoded} codewords corrected and compared with reedsolo; "
                  f"cycles from accept to valid: {latency_summary(done)}")
    assert within < len(pairs) and decoded == within


@cocotb.test()
async def test_erasures_small_odd_n(dut):
    """Small and odd n, odd and even nk, k = 1, errors and erasures within reach
    and just past it."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    k_one = 0
    # 150 words in CI, 400 in make regress
    for _ in range(scaled(400, 150)):
        n = rng.choice([3, 5, 7, 9, 15, 17, 31, 33, 35, 41, 63, rng.randrange(3, 80, 2)])
        nk = rng.randint(2, min(ref.NK_MAX, n - 1))
        if rng.random() < 0.3:
            nk = min(ref.NK_MAX, n - 1)
        k_one += nk == n - 1
        erasures = rng.randint(0, nk)
        reach = (nk - erasures) // 2
        errors = rng.choice([rng.randint(0, reach), reach, reach + 1])
        errors = min(errors, n - erasures)
        profile = (rng.choice(ref.EXHAUSTIVE_POLYS), rng.choice([0, 1, rng.randrange(256)]), nk, n)
        words.append(erased_codeword_word(rng, errors, erasures, profile))
    done = await run_words(dut, words, in_gap=0.1, out_ready_rate=0.7)
    assert len(done) == len(words)
    decoded = sum(w.decoded_checked for w in done)
    dut._log.info(f"checked {len(done)} words, {k_one} with k = 1, {decoded} corrected and compared "
                  f"with reedsolo; cycles from accept to valid: {latency_summary(done)}")
    assert k_one >= 20 and decoded >= len(done) // 2


@cocotb.test()
async def test_erasures_fields(dut):
    """Every primitive polynomial with first roots 0, 1, 120 and random,
    codewords with errors and erasures within reach, against reedsolo."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for poly in ref.PRIMITIVE_POLYS:
        for fcr in (0, 1, 120, rng.randrange(256)):
            nk = rng.randint(2, ref.NK_MAX)
            n = shortened_n(rng, nk + 1)
            erasures = rng.randint(1, nk)
            errors = rng.randint(0, (nk - erasures) // 2)
            words.append(erased_codeword_word(rng, errors, erasures, (poly, fcr, nk, n)))
    done = await run_words(dut, words, out_ready_rate=0.6)
    decoded = sum(w.decoded_checked for w in done)
    dut._log.info(f"checked {len(done)} words over {len(ref.PRIMITIVE_POLYS)} polynomials, "
                  f"{decoded} corrected and compared with reedsolo")
    assert decoded == len(words)


@cocotb.test()
async def test_erasures_over_nk(dut):
    """f above nk, up to n and past 32 points: L = nk, Psi from the first nk
    points, f passed on whole."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for _ in range(150):
        nk = rng.randint(2, ref.NK_MAX)
        n = rng.randint(nk + 1, 255)
        erasures = rng.randint(nk + 1, min(n, nk + 40)) if rng.random() < 0.7 else rng.randint(nk + 1, n)
        profile = (rng.choice(ref.EXHAUSTIVE_POLYS), rng.randrange(256), nk, n)
        errors = rng.randint(0, min(4, n - erasures))
        words.append(errata_word(rng, errors, erasures, profile))
    done = await run_words(dut, words, in_gap=0.1, out_ready_rate=0.7)
    over_points = sum(1 for w in done if w.erase_count > ref.ERASE_POINTS)
    dut._log.info(f"checked {len(done)} words, {over_points} with f > 32")
    assert over_points >= 10


@cocotb.test()
async def test_erasures_backpressure(dut):
    """Mixed profiles with errors and erasures under long output stalls."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    # 100 words in CI, 300 in make regress
    for _ in range(scaled(300, 100)):
        nk = rng.randint(2, ref.NK_MAX)
        profile = (rng.choice(ref.EXHAUSTIVE_POLYS), rng.randrange(256), nk, shortened_n(rng, nk + 1))
        erasures = rng.randint(0, nk)
        errors = rng.randint(0, (nk - erasures) // 2 + 1)
        words.append(errata_word(rng, errors, erasures, profile))
    await run_words(dut, words, in_gap=0.3, out_ready_rate=0.3, stall_burst=40)


@cocotb.test()
async def test_erasures_cycles(dut):
    """Back-to-back words at every nk from 2 to 32, f of 0, 1, nk / 2, nk and
    over nk: cycles from accept to valid and the word period."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for nk in range(2, ref.NK_MAX + 1):
        for erasures in sorted({0, 1, nk // 2, nk, nk + 1}):
            profile = (rng.choice(ref.EXHAUSTIVE_POLYS), rng.randrange(256), nk, 255)
            errors = max(0, (nk - erasures) // 2) if erasures <= nk else 0
            words.append(errata_word(rng, errors, erasures, profile))
    done = await run_words(dut, words)
    for word in done:
        assert word.latency <= word.nk + LATENCY_EXTRA_MAX, f"nk {word.nk} f {word.erase_count}: {word.latency}"
    by_f = {}
    for word in done:
        kind = "f = 0" if word.erase_count == 0 else ("f > nk" if word.erase_count > word.nk else "0 < f <= nk")
        by_f.setdefault(kind, set()).add(word.latency - word.nk)
    dut._log.info("cycles from accept to valid: " + "; ".join(
        f"{kind}: nk + {'/'.join(map(str, sorted(extra)))}" for kind, extra in sorted(by_f.items())))
    periods = [b.accept_cycle - a.accept_cycle for a, b in zip(done, done[1:])]
    spare = sorted({period - word.nk for word, period in zip(done, periods)})
    dut._log.info(f"word period at full rate: nk + {'/'.join(map(str, spare))} cycles")
    assert max(spare) <= LATENCY_EXTRA_MAX


@cocotb.test()
async def test_period_k1_codes(dut):
    """Words of k = 1 codes (n = nk + 1) back to back with the output always
    ready, with and without erasures: every word must be taken within n cycles
    of the previous one, or the solver falls behind one symbol per cycle."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for nk in range(2, ref.NK_MAX + 1):
        profile = (rng.choice(ref.EXHAUSTIVE_POLYS), rng.randrange(256), nk, nk + 1)
        words.append(error_word(rng, rng.randint(0, nk // 2), profile))
        erasures = rng.randint(1, nk)
        words.append(errata_word(rng, (nk - erasures) // 2, erasures, profile))
        words.append(error_word(rng, nk // 2, profile))
    done = await run_words(dut, words)
    periods = [(b.accept_cycle - a.accept_cycle, a) for a, b in zip(done, done[1:])]
    late = [f"n {word.n}: {period}" for period, word in periods if period > word.n]
    offsets = sorted({period - word.n for period, word in periods})
    dut._log.info(f"k = 1 word period: n {' / '.join(f'{o:+d}' for o in offsets)} cycles")
    assert not late, f"{len(late)} words taken later than n cycles apart: {late[:6]}"
