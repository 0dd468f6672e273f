"""Syndrome unit against galois: codewords with errors, random words, mixed
profiles, and the erasure count and points of flagged symbols."""

import random
import sys
from dataclasses import dataclass
from functools import cached_property
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# Fields, codewords and syndromes come from the solver suite's reference
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "kes"))
import kes_ref as ref  # noqa: E402
from sizes import FULL, scaled  # noqa: E402

CLOCK_NS = 10
ERASE_POINTS = 32


@dataclass
class Word:
    poly: int
    fcr: int
    nk: int
    symbols: list
    poison: list
    poisoned: int
    erased: list = None
    ctx_fill: int = None
    ctx_other: int = None
    last_cycle: int = None
    valid_cycle: int = None

    def __post_init__(self):
        if self.erased is None:
            self.erased = [0] * len(self.symbols)

    @cached_property
    def expected(self):
        return ref.syndromes(self.poly, self.symbols, self.fcr, self.nk)

    @cached_property
    def expected_erasures(self):
        """f and the points alpha^(n-1-s) of the first 32 erased indices s, from galois."""
        gf = ref.field(self.poly)
        n = len(self.symbols)
        indices = [s for s, flag in enumerate(self.erased) if flag]
        points = [int(gf.primitive_element ** (n - 1 - s)) for s in indices[:ERASE_POINTS]]
        return len(indices), points + [0] * (ERASE_POINTS - len(points))

    @cached_property
    def alpha_top(self):
        gf = ref.field(self.poly)
        return int(gf.primitive_element ** (len(self.symbols) - 1))

    @cached_property
    def constants(self):
        """Inputs that hold for the whole word"""
        return (self.nk, ref.pack(ref.red_constants(self.poly)), self.poly & 0xFF, self.alpha_top,
                ref.pack(roots(self.poly, self.fcr, self.nk)), self.poisoned)


def roots(poly, fcr, nk):
    tab = ref.tables(poly)
    return [tab.pow_alpha(fcr + i) for i in range(nk)] + [0] * (ref.NK_MAX - nk)


def codeword_word(rng, profile, errors, poison_rate=0.0):
    poly, fcr, nk, n = profile
    clean = ref.codeword(poly, n, nk, fcr, rng)
    assert ref.syndromes(poly, clean, fcr, nk) == [0] * ref.NK_MAX, "galois codeword"
    received, _ = ref.plant_errors(clean, min(errors, n), rng)
    return make_word(rng, profile, received, poison_rate)


def random_word(rng, profile, poison_rate=0.0):
    return make_word(rng, profile, [rng.randrange(256) for _ in range(profile[3])], poison_rate)


def make_word(rng, profile, symbols, poison_rate, erase_rate=None):
    """erase_rate None draws one: no erasures, a few, or many."""
    poly, fcr, nk, _ = profile
    poison = [int(rng.random() < poison_rate) for _ in symbols]
    poisoned = int(poison_rate > 0 and rng.random() < 0.1)
    if erase_rate is None:
        erase_rate = rng.choice([0.0, 0.0, 0.02, 0.1, 0.5])
    erased = [int(rng.random() < erase_rate) for _ in symbols]
    # An erased symbol has zero LLRs, so its hard decision is 0
    symbols = [0 if flag else value for value, flag in zip(symbols, erased)]
    return Word(poly, fcr, nk, symbols, poison, poisoned, erased)


def marked_word(rng, profile, indices):
    """A random word with exactly the given stream indices erased."""
    word = make_word(rng, profile, [rng.randrange(256) for _ in range(profile[3])], 0.0, 0.0)
    for index in indices:
        word.erased[index] = 1
        word.symbols[index] = 0
    return word


# The per-word inputs last written, so that they are written again only when they change
_constants_driven = []


async def start(dut):
    _constants_driven.clear()
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    for name in ("in_valid", "in_sym", "in_erased", "in_first", "in_last", "in_poison", "in_nk",
                 "in_red", "in_poly", "in_alpha_top", "in_roots", "in_poisoned", "in_ctx_fill",
                 "out_ready"):
        getattr(dut, name).value = 0
    await Timer(3 * CLOCK_NS, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def drive_symbol(dut, word, index, ctx_width):
    if word.ctx_fill is None:
        word.ctx_fill = random.getrandbits(ctx_width)
    dut.in_valid.value = 1
    dut.in_sym.value = word.symbols[index]
    dut.in_erased.value = word.erased[index]
    dut.in_first.value = int(index == 0)
    dut.in_last.value = int(index == len(word.symbols) - 1)
    dut.in_poison.value = word.poison[index]
    if _constants_driven != [word.constants]:
        nk, red, poly, alpha_top, packed_roots, poisoned = word.constants
        dut.in_nk.value = nk
        dut.in_red.value = red
        dut.in_poly.value = poly
        dut.in_alpha_top.value = alpha_top
        dut.in_roots.value = packed_roots
        dut.in_poisoned.value = poisoned
        _constants_driven[:] = [word.constants]
    dut.in_ctx_fill.value = word.ctx_fill


def drive_idle(dut, ctx_width):
    dut.in_valid.value = 0
    dut.in_sym.value = random.getrandbits(8)
    dut.in_erased.value = random.getrandbits(1)
    dut.in_first.value = random.getrandbits(1)
    dut.in_last.value = random.getrandbits(1)
    dut.in_poison.value = random.getrandbits(1)
    dut.in_ctx_fill.value = random.getrandbits(ctx_width)


async def run_words(dut, words, in_gap=0.0, out_ready_rate=1.0, stall_burst=0, solver_extra=None):
    """Stream the words back to back, take the results under the given
    backpressure and check each. Returns the number of stalled symbols.

    solver_extra paces the output as the solver does: after taking a word it
    is ready again nk + solver_extra cycles later."""
    ctx_width = len(dut.in_ctx_fill)
    word_index = 0
    sym_index = 0
    in_flight = []
    problems = []
    stalls = 0
    stall_left = 0
    cycle = 0
    seen_valid = False
    held = None
    stalled = False
    limit = sum(len(w.symbols) + 4 for w in words) * 20 + 1000
    solver_free = 0

    while (word_index < len(words) or in_flight) and cycle < limit:
        # A stalled symbol stays on the input until it is taken
        driving = stalled or (word_index < len(words) and random.random() >= in_gap)
        if driving:
            drive_symbol(dut, words[word_index], sym_index, ctx_width)
        else:
            drive_idle(dut, ctx_width)

        if stall_left > 0:
            stall_left -= 1
            ready = 0
        else:
            ready = int(random.random() < out_ready_rate)
            if not ready and stall_burst:
                stall_left = random.randint(0, stall_burst)
        if solver_extra is not None:
            ready = int(cycle >= solver_free)
        dut.out_ready.value = ready

        await Timer(1, unit="ns")
        in_ready = int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)

        # Result side
        if out_valid:
            payload = (
                int(dut.out_syndromes.value),
                int(dut.out_poisoned.value),
                int(dut.out_ctx_other.value),
                int(dut.out_erase_count.value),
                int(dut.out_erase_points.value),
            )
            assert in_flight, f"cycle {cycle}: result with no word in flight"
            word = in_flight[0]
            if not seen_valid:
                word.valid_cycle = cycle
                seen_valid = True
            elif payload != held:
                problems.append(f"cycle {cycle}: result changed while stalled")
            held = payload
            if ready:
                in_flight.pop(0)
                seen_valid = False
                if solver_extra is not None:
                    solver_free = cycle + word.nk + solver_extra
                syndromes, poisoned, ctx_other, erase_count, erase_points = payload
                label = f"poly {word.poly:#x} fcr {word.fcr} nk {word.nk} n {len(word.symbols)}"
                got = ref.unpack(syndromes, ref.NK_MAX)
                if got != word.expected:
                    problems.append(f"{label}: syndromes {got}, galois {word.expected}")
                want_poisoned = int(word.poisoned or any(word.poison))
                if poisoned != want_poisoned:
                    problems.append(f"{label}: poisoned {poisoned}, want {want_poisoned}")
                want_count, want_points = word.expected_erasures
                got_points = ref.unpack(erase_points, ERASE_POINTS)
                if (erase_count, got_points) != (want_count, want_points):
                    problems.append(f"{label}: erasures {erase_count} {got_points}, "
                                    f"galois {want_count} {want_points}")
                if ctx_other != word.ctx_other:
                    problems.append(f"{label}: context not passed on")
                if word.valid_cycle - word.last_cycle != 1:
                    problems.append(f"{label}: {word.valid_cycle - word.last_cycle} cycles after the last symbol")

        # Input side
        stalled = driving and not in_ready
        if driving:
            word = words[word_index]
            if in_ready:
                if sym_index == 0:
                    word.ctx_other = int(dut.in_ctx_other.value)
                sym_index += 1
                if sym_index == len(word.symbols):
                    word.last_cycle = cycle
                    in_flight.append(word)
                    word_index += 1
                    sym_index = 0
            else:
                stalls += 1
                if sym_index != len(word.symbols) - 1:
                    problems.append(f"cycle {cycle}: symbol {sym_index} of {len(word.symbols)} stalled")

        await FallingEdge(dut.clk)
        cycle += 1

    assert cycle < limit, "words did not finish"
    for line in problems[:10]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems in {len(words)} words"
    return stalls


def profile_set(rng, count, short_only=False):
    profiles = []
    for index in range(count):
        poly = ref.EXHAUSTIVE_POLYS[index % len(ref.EXHAUSTIVE_POLYS)]
        profile = ref.random_profile(rng, polys=[poly])
        if short_only:
            poly, fcr, nk, _ = profile
            profile = (poly, fcr, nk, rng.randint(nk + 1, nk + 4))
        profiles.append(profile)
    return profiles


@cocotb.test()
async def test_mixed_profiles(dut):
    """Codewords with 0 to t + 2 errors, mixed profiles back to back, random
    output backpressure and poison."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    profiles = profile_set(rng, 15)
    profiles += [(0x11D, 0, 32, 255), (0x12B, 120, 16, 255), (0x163, 1, 2, 255)]
    words = []
    for _ in range(90):
        profile = rng.choice(profiles)
        errors = rng.randint(0, profile[2] // 2 + 2)
        words.append(codeword_word(rng, profile, errors, poison_rate=0.004))
    assert any(w.poisoned or any(w.poison) for w in words)
    assert any(not (w.poisoned or any(w.poison)) for w in words)
    await run_words(dut, words, out_ready_rate=0.5, stall_burst=30)


@cocotb.test()
async def test_full_rate(dut):
    """Output always ready: no symbol ever stalls, even for the shortest words."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for nk in range(2, ref.NK_MAX + 1, 2):
        for n in (nk + 1, nk + 2, rng.randint(nk + 1, 255), 255):
            words.append(random_word(rng, ref.random_profile(rng, nk=nk, n=n)))
    rng.shuffle(words)
    stalls = await run_words(dut, words)
    assert stalls == 0, f"{stalls} symbols stalled with the output always ready"


@cocotb.test()
async def test_every_field(dut):
    """Random words under all 16 primitive polynomials and FCR 0, 1, 120 and random."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    for poly in ref.PRIMITIVE_POLYS:
        for fcr in (0, 1, 120, rng.randrange(256)):
            nk = 2 * rng.randint(1, ref.NK_MAX // 2)
            words.append(random_word(rng, (poly, fcr, nk, rng.randint(nk + 1, 255)), 0.01))
    await run_words(dut, words, out_ready_rate=0.8)


@cocotb.test()
async def test_short_words_slow_consumer(dut):
    """Words of nk + 1 to nk + 4 symbols against a slow consumer: only last
    symbols stall, and nothing is lost or overwritten."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    profiles = profile_set(rng, 10, short_only=True)
    words = [random_word(rng, rng.choice(profiles), 0.05) for _ in range(120)]
    stalls = await run_words(dut, words, out_ready_rate=0.15, stall_burst=10)
    assert stalls > 0, "the slow consumer never stalled the input"


@cocotb.test()
async def test_input_gaps(dut):
    """Gaps on the input as well as backpressure on the output."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    profiles = profile_set(rng, 6)
    words = [codeword_word(rng, rng.choice(profiles), rng.randint(0, 4), 0.01) for _ in range(30)]
    words += [random_word(rng, ref.random_profile(rng, n=rng.randint(3, 40)), 0.01)
              for _ in range(30)]
    rng.shuffle(words)
    # the first 30 words in CI, all 60 in make regress
    await run_words(dut, words[:scaled(60, 30)], in_gap=0.3, out_ready_rate=0.6)


@cocotb.test()
async def test_reset_mid_word(dut):
    """A reset inside a word and with a result held; the next words are clean."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    ctx_width = len(dut.in_ctx_fill)
    word = random_word(rng, ref.random_profile(rng, n=12))
    for index in range(len(word.symbols)):
        drive_symbol(dut, word, index, ctx_width)
        await FallingEdge(dut.clk)
    other = random_word(rng, ref.random_profile(rng, n=40))
    for index in range(10):
        drive_symbol(dut, other, index, ctx_width)
        await FallingEdge(dut.clk)
    assert int(dut.out_valid.value) == 1
    dut.rst_n.value = 0
    await Timer(2, unit="ns")
    assert int(dut.out_valid.value) == 0
    drive_idle(dut, ctx_width)
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    dut.out_ready.value = 1
    for _ in range(5):
        assert int(dut.out_valid.value) == 0
        await FallingEdge(dut.clk)
    words = [random_word(rng, ref.random_profile(rng, n=rng.randint(3, 60))) for _ in range(10)]
    await run_words(dut, words, out_ready_rate=0.7)


@cocotb.test()
async def test_erasure_points(dut):
    """f and the points at the edges: none, the first and last index, exactly 32,
    33 and every symbol erased, in every field, full and shortened lengths."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    words = []
    # Every set in CI too, but only one of the three lengths of each polynomial,
    # taken in turn, so n = 255 and 33 both stay
    kept = []
    for number, poly in enumerate(ref.PRIMITIVE_POLYS):
        for choice, n in enumerate((255, rng.randint(40, 254), 33)):
            profile = (poly, rng.choice([0, 1, 120]), 2 * rng.randint(1, 16), n)
            sets = [[], [0], [n - 1], [0, n - 1], list(range(n)),
                    sorted(rng.sample(range(n), 32)), sorted(rng.sample(range(n), 33)),
                    sorted(rng.sample(range(n), rng.randint(1, n)))]
            marked = [marked_word(rng, profile, indices) for indices in sets]
            words += marked
            if FULL or choice == number % 3:
                kept += marked
    rng.shuffle(words)
    kept = {id(word) for word in kept}
    words = [word for word in words if id(word) in kept]
    counts = {word.expected_erasures[0] for word in words}
    assert {0, 1, 2, 32, 33, 255} <= counts
    await run_words(dut, words, out_ready_rate=0.7, stall_burst=5)


@cocotb.test()
async def test_erasures_back_to_back(dut):
    """Short words with erasures at full rate: a word's points never leak into the
    next one, and the held result keeps its erasures while the next word fills."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    profiles = profile_set(rng, 8, short_only=True)
    # the first 50 words of each run in CI, all 150 in make regress
    kept = scaled(150, 50)
    words = [make_word(rng, profile, [rng.randrange(256) for _ in range(profile[3])], 0.0,
                       rng.choice([0.0, 0.3, 1.0]))
             for profile in (rng.choice(profiles) for _ in range(150))]
    await run_words(dut, words[:kept])
    words = [make_word(rng, profile, [rng.randrange(256) for _ in range(profile[3])], 0.0,
                       rng.choice([0.0, 0.3, 1.0]))
             for profile in (rng.choice(profiles) for _ in range(150))]
    await run_words(dut, words[:kept], out_ready_rate=0.2, stall_burst=10)


@cocotb.test()
async def test_hand_over_at_solver_pace(dut):
    """k = 1 words (n = nk + 1) back to back into a consumer paced as the hard
    path's solver, which takes a word every nk + 1 cycles: no symbol may
    stall. The same words at the nk + 2 pace of a solver that takes its next
    word only after the hand-over are measured for comparison."""
    await start(dut)
    rng = random.Random(random.getrandbits(32))
    profiles = [(ref.EXHAUSTIVE_POLYS[nk % len(ref.EXHAUSTIVE_POLYS)], rng.randrange(256), nk, nk + 1)
                for nk in range(2, ref.NK_MAX + 1)]
    words = [random_word(rng, profile) for profile in profiles for _ in range(4)]
    slow = [random_word(rng, profile) for profile in profiles for _ in range(4)]
    stalls = await run_words(dut, words, solver_extra=1)
    slow_stalls = await run_words(dut, slow, solver_extra=2)
    dut._log.info(f"k = 1 words: {stalls} stalled symbols in {len(words)} words at the nk + 1 "
                  f"pace, {slow_stalls} in {len(slow)} at the nk + 2 pace")
    assert stalls == 0, f"{stalls} symbols stalled at the solver's pace"
