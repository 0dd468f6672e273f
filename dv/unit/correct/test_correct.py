"""Root search and correction (cbt_chien into cbt_correct) against rs_ref, galois and reedsolo."""

import copy

import cocotb
from cocotb.triggers import FallingEdge

import rs_ref
from correct_env import (ESC_LOCATOR, ESC_RECHECK, ESC_SCREEN, HARD_RING, PATH_HARD, STATUS_FAILED,
                         STATUS_OK, Env, build_word, expected)

N_FULL, K_FULL = 255, 223

# (poly, fcr, n, k): full and shortened codes, k = 1 with n = 2t + 1, n below
# the eight Chien lanes, and t = 1
PROFILES = [
    (0x11D, 0, 255, 223),
    (0x12B, 1, 255, 239),
    (0x163, 120, 204, 188),
    (0x187, 0, 33, 1),
    (0x1F5, 1, 17, 1),
    (0x14D, 120, 64, 32),
    (0x12D, 0, 7, 3),
    (0x169, 120, 255, 253),
]

_codes = {}


def code_for(poly, fcr, n, k):
    key = (poly, fcr, n, k)
    if key not in _codes:
        _codes[key] = rs_ref.Code(poly, fcr, n, k)
    return _codes[key]


class Sequence:
    def __init__(self):
        self.next = 0

    def __call__(self):
        value = self.next
        self.next += 1
        return value


async def setup(dut, seed, **options):
    rng = rs_ref.make_rng(seed)
    env = Env(dut, rng, **options)
    await env.start()
    return env, rng


def finish(env, words=None):
    faults = env.check(words)
    assert not faults, "\n".join(faults[:20])


@cocotb.test()
async def test_decode_profiles(dut):
    """0 to t errors on several fields, FCRs and lengths decode as galois does."""
    env, rng = await setup(dut, 11)
    seq = Sequence()
    for poly, fcr, n, k in PROFILES:
        code = code_for(poly, fcr, n, k)
        for count in sorted({0, 1, code.t // 2, code.t}):
            word = build_word(code, rng, seq(), count)
            env.submit(word)
            message, galois_errors = code.galois_decode(word.received)
            assert galois_errors == count, "galois did not see the injected errors"
            data, outcome, accepted = expected(word)
            assert accepted and data == message, "reference disagrees with galois"
            assert outcome[:3] == ("rob", STATUS_OK, PATH_HARD)
    await env.drain()
    finish(env)


@cocotb.test()
async def test_locator_scale_and_degree(dut):
    """Lambda and Omega scaled by any constant decode alike; a degree that is
    not L, or L over t, rejects the locator."""
    env, rng = await setup(dut, 12)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    words = []
    for scale in (1, 2, 0x80, 0xFF):
        words.append(build_word(code, rng, seq(), 5, scale=scale))

    def short_length(lam, omega, length):
        return lam, omega, length - 1

    def zero_lead(lam, omega, length):
        lam = list(lam)
        lam[length] = 0
        return lam, omega, length

    def over_t(lam, omega, length):
        return lam, omega, code.t + 1

    for tamper in (short_length, zero_lead, over_t):
        words.append(build_word(code, rng, seq(), 4, tamper=tamper))
    for word in words:
        env.submit(word)
    await env.drain()
    for word in words[4:]:
        assert word.outcomes and word.outcomes[0][:2] == ("esc", ESC_LOCATOR), word.outcomes
    finish(env)


@cocotb.test()
async def test_uncorrectable(dut):
    """Words past t stream their hard decisions and escalate, or fail when
    the profile's list size is 0."""
    env, rng = await setup(dut, 13)
    seq = Sequence()
    codes = [code_for(0x11D, 0, N_FULL, K_FULL), code_for(0x12B, 1, 64, 48)]
    reasons = set()
    for max_list in (2, 1, 0):
        batch = []
        for code in codes:
            for count in (code.t + 1, code.t + 3, 2 * code.t, 2 * code.t + 5):
                batch.append(build_word(code, rng, seq(), count, max_list=max_list))
        for word in batch:
            env.submit(word)
        await env.drain()
        for word in batch:
            _, outcome, _ = expected(word)
            if outcome[0] == "esc":
                reasons.add(outcome[1])
            else:
                assert max_list == 0 or outcome[1] == STATUS_OK
    assert ESC_LOCATOR in reasons, "no rejected locator among the uncorrectable words"
    finish(env)


@cocotb.test()
async def test_recheck(dut):
    """An accepted locator whose values do not clear the syndromes escalates
    for the re-check, with the corrected bytes sent."""
    env, rng = await setup(dut, 14)
    seq = Sequence()
    code = code_for(0x163, 120, 204, 188)

    def bent_omega(lam, omega, length):
        omega = list(omega)
        omega[0] ^= 0x5A
        return lam, omega, length

    words = [build_word(code, rng, seq(), count, tamper=bent_omega) for count in (1, 3, 8)]
    for word in words:
        env.submit(word)
    await env.drain()
    for word in words:
        data, outcome, accepted = expected(word)
        assert accepted and outcome[:2] == ("esc", ESC_RECHECK), outcome
    more = [build_word(code, rng, seq(), 2, tamper=bent_omega, max_list=0)]
    for word in more:
        env.submit(word)
    await env.drain()
    assert more[0].outcomes[0][:3] == ("rob", STATUS_FAILED, PATH_HARD)
    finish(env)


@cocotb.test()
async def test_screen(dut):
    """The screen fires only when every corrected position is at or above the
    threshold, and never on a word without corrections."""
    env, rng = await setup(dut, 15)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    thr = 60
    env.settings(thr=thr)

    def at_least(value):
        return [rng.randint(value, 128) for _ in range(8)]

    def with_min(value):
        mags = at_least(value)
        mags[rng.randrange(8)] = value
        return mags

    cases = []
    positions = rng.sample(range(code.n), 3)
    cases.append(("all at thr", build_word(code, rng, seq(), positions=positions,
                  error_magnitudes={p: with_min(thr) for p in positions}), True))
    positions = rng.sample(range(code.n), 3)
    mags = {p: at_least(thr) for p in positions}
    mags[positions[1]] = with_min(thr - 1)
    cases.append(("one below", build_word(code, rng, seq(), positions=positions,
                  error_magnitudes=mags), False))
    cases.append(("clean, high", build_word(code, rng, seq(), 0, low=100, high=128), False))
    positions = [code.n - 1]
    cases.append(("parity position", build_word(code, rng, seq(), positions=positions,
                  error_magnitudes={p: with_min(128) for p in positions}), True))
    for _, word, _ in cases:
        env.submit(word)
    await env.drain()
    fired = 0
    for name, word, fires in cases:
        _, outcome, _ = expected(word)
        if fires:
            fired += 1
            assert outcome[:2] == ("esc", ESC_SCREEN), f"{name}: {outcome}"
        else:
            assert outcome[:3] == ("rob", STATUS_OK, PATH_HARD), f"{name}: {outcome}"

    positions = rng.sample(range(code.n), 2)
    late = build_word(code, rng, seq(), positions=positions, max_list=0,
                      error_magnitudes={p: at_least(thr) for p in positions})
    env.submit(late)
    await env.drain()
    assert late.outcomes[0][:3] == ("rob", STATUS_FAILED, PATH_HARD)
    assert late.outcomes[0][3] & 1, "screened flag missing on the failed word"
    fired += 1
    assert env.stats["word_screened"] == fired, env.stats
    assert env.stats["word_escalated"] == fired - 1, env.stats
    finish(env)


@cocotb.test()
async def test_incomplete_and_poisoned(dut):
    """Incomplete words take no corrections; poisoned words fail on the hard path."""
    env, rng = await setup(dut, 16)
    seq = Sequence()
    code = code_for(0x12B, 1, N_FULL, 239)
    words = [
        build_word(code, rng, seq(), 3, incomplete=True, length_error=True),
        build_word(code, rng, seq(), 2, incomplete=True, length_error=False, copies=2),
        build_word(code, rng, seq(), 4, poisoned=True),
        build_word(code, rng, seq(), code.t + 2, poisoned=True),
        build_word(code, rng, seq(), 1, copies=1, length_error=True),
    ]
    for word in words:
        env.submit(word)
    await env.drain()
    assert words[0].data and [b for b, _ in words[0].data] == words[0].received[: code.k]
    assert env.stats["word_escalated"] == 0
    finish(env)


@cocotb.test()
async def test_parity_retry(dut):
    """A flipped bit in the hard word buffer restarts the word from the
    retention store with the retried flag; a retention error poisons it."""
    env, rng = await setup(dut, 17, solver_delay=0)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    flips = [(0,), (1,), (code.k // 2,), (code.k - 1,), (code.k,), (code.n - 1,), (5, 200)]
    words = []
    for where in flips:
        words.append(build_word(code, rng, seq(), rng.randint(0, code.t), hbuf_flips=where))
        words.append(build_word(code, rng, seq(), rng.randint(0, code.t)))
    poisoned = build_word(code, rng, seq(), 3, hbuf_flips=(40,), ret_errors=(100,))
    words.append(poisoned)
    small = code_for(0x12D, 0, 7, 3)
    words.append(build_word(small, rng, seq(), 2, hbuf_flips=(6,)))
    words.append(build_word(small, rng, seq(), 1))
    # Hold the solver side until the buffer is full, so the stream runs back
    # to back and a flip on symbol n-1 meets the next word's first read
    env.hold_kes = True
    for word in words:
        env.submit(word)
    while len(env.kes_queue) < 4:
        await env_cycle(env)
    env.hold_kes = False
    await env.drain(limit=40000)
    assert poisoned.outcomes[0][:3] == ("rob", STATUS_FAILED, PATH_HARD)
    assert any(offered for _, offered in env.parity_events), \
        "no parity error met a word waiting at the Chien output"
    flipped = sum(1 for w in words if w.hbuf_flips)
    assert env.stats["parity_error"] == flipped + 1, env.stats
    reads = {}
    for slot, address in env.ret_reads:
        reads.setdefault(slot, []).append(address)
    for word in words:
        if word.hbuf_flips:
            got = reads.get(word.ret_slot, [])
            assert got[: word.code.n] == list(range(word.code.n)), f"word {word.seq} retry reads"
    finish(env)


@cocotb.test()
async def test_throughput(dut):
    """Back-to-back words at n = 255, nk = 32 stream at one word per n cycles."""
    env, rng = await setup(dut, 18)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    env.hold_kes = True
    words = [build_word(code, rng, seq(), rng.randint(0, code.t)) for _ in range(16)]
    for word in words:
        env.submit(word)
    while len(env.kes_queue) < 4:
        await env_cycle(env)
    env.hold_kes = False
    await env.drain(limit=40000)
    finish(env)
    gaps = [b - a for a, b in zip(env.credit_cycles, env.credit_cycles[1:])]
    dut._log.info("credit spacing: %s", gaps)
    starts = sorted(w.first_byte_cycle for w in words)
    byte_gaps = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info("first byte spacing: %s", byte_gaps)
    assert all(g == code.n for g in gaps), f"cycles per word {gaps}"
    assert all(g == code.n for g in byte_gaps), f"first byte spacing {byte_gaps}"


@cocotb.test()
async def test_latency(dut):
    """Unloaded latency of a word through the Chien stage and to its first byte."""
    env, rng = await setup(dut, 19)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    rows = []
    for count in (0, 1, 8, 16):
        word = build_word(code, rng, seq(), count)
        env.submit(word)
        await env.drain()
        chien = word.chien_cycle - word.kes_cycle
        first = word.first_byte_cycle - word.kes_cycle
        rows.append((count, chien, first))
    crowded = build_word(code, rng, seq(), positions=list(range(16)))
    env.submit(crowded)
    await env.drain()
    rows.append(("16 in two blocks", crowded.chien_cycle - crowded.kes_cycle,
                 crowded.first_byte_cycle - crowded.kes_cycle))
    for row in rows:
        dut._log.info("errors %s: word offered %d cycles, first DMA byte %d cycles", *row)
    finish(env)
    assert all(first > chien for _, chien, first in rows)


@cocotb.test()
async def test_backpressure(dut):
    """Random DMA and escalation backpressure on a mix of word kinds."""
    env, rng = await setup(dut, 20, dma_ready_rate=0.45, esc_ready_rate=0.3, solver_delay=0)
    seq = Sequence()
    codes = [code_for(0x11D, 0, N_FULL, K_FULL), code_for(0x1F5, 1, 17, 1),
             code_for(0x165, 120, 40, 20)]
    env.settings(thr=100)
    for _ in range(24):
        code = rng.choice(codes)
        kind = rng.random()
        if kind < 0.5:
            word = build_word(code, rng, seq(), rng.randint(0, code.t))
        elif kind < 0.75:
            word = build_word(code, rng, seq(), rng.randint(code.t + 1, code.nk + 2), max_list=1)
        elif kind < 0.85:
            word = build_word(code, rng, seq(), rng.randint(1, code.t), low=100, high=128)
        else:
            word = build_word(code, rng, seq(), rng.randint(0, code.t),
                              hbuf_flips=(rng.randrange(code.n),))
        env.submit(word)
    await env.drain(limit=60000)
    finish(env)


async def env_cycle(env):
    await FallingEdge(env.dut.clk)


# Extrinsic output

EXT_PROFILES = [
    (0x11D, 0, 255, 223),
    (0x12D, 0, 7, 3),
    (0x1F5, 1, 17, 1),
    (0x14D, 120, 64, 32),
    (0x163, 120, 203, 187),
]


def ext_word(code, rng, seq, errors, beta=None, **options):
    if beta is None:
        beta = rng.choice((0, 1, 64, 127, rng.randrange(128)))
    return build_word(code, rng, seq, errors, ext_en=True, beta=beta, **options)


async def run_back_to_back(env, words, limit=60000):
    env.hold_kes = True
    for word in words:
        env.submit(word)
    while len(env.kes_queue) < min(4, len(words)):
        await env_cycle(env)
    env.hold_kes = False
    await env.drain(limit=limit)


@cocotb.test()
async def test_ext_values(dut):
    """Extrinsic words with beta 0 and 127, odd and small n, interleaved with
    plain words, uncorrectable, incomplete and poisoned ones."""
    env, rng = await setup(dut, 21, solver_delay=0)
    seq = Sequence()
    words = []
    for poly, fcr, n, k in EXT_PROFILES:
        code = code_for(poly, fcr, n, k)
        for beta in (0, 127):
            words.append(ext_word(code, rng, seq(), rng.randint(0, code.t), beta=beta))
            words.append(build_word(code, rng, seq(), rng.randint(0, code.t)))
        words.append(ext_word(code, rng, seq(), code.t + 2, max_list=2))
        words.append(ext_word(code, rng, seq(), code.t + 2, max_list=0))
    code = code_for(0x12B, 1, 33, 17)
    words.append(ext_word(code, rng, seq(), 3, incomplete=True, length_error=True))
    words.append(ext_word(code, rng, seq(), 2, poisoned=True))
    words.append(ext_word(code, rng, seq(), 2, copies=2))
    await run_back_to_back(env, words)
    betas = {w.beta for w in words if w.ext_en}
    assert {0, 127} <= betas
    assert sum(1 for w in words if w.ext_en and w.outcomes and w.outcomes[0][0] == "esc") >= 4
    finish(env)


@cocotb.test()
async def test_ext_backpressure(dut):
    """Random stalls on both outputs and on escalation, on a random mix of
    extrinsic and plain words, some with parity flips."""
    env, rng = await setup(dut, 22, dma_ready_rate=0.5, ext_ready_rate=0.35,
                           esc_ready_rate=0.3, solver_delay=0)
    seq = Sequence()
    codes = [code_for(*profile) for profile in EXT_PROFILES]
    env.settings(thr=100)
    words = []
    for _ in range(30):
        code = rng.choice(codes)
        options = {}
        kind = rng.random()
        if kind < 0.15:
            options["hbuf_flips"] = (rng.randrange(code.n),)
        elif kind < 0.25:
            options["ret_first_errors"] = (rng.randrange(code.n),)
        errors = rng.randint(0, code.t) if rng.random() < 0.7 else code.t + 1
        if rng.random() < 0.6:
            words.append(ext_word(code, rng, seq(), errors, **options))
        else:
            options.pop("ret_first_errors", None)
            words.append(build_word(code, rng, seq(), errors, **options))
    await run_back_to_back(env, words, limit=150000)
    finish(env)


@cocotb.test()
async def test_ext_parity(dut):
    """An extrinsic word reads no LLR sums in its first run, so a retention
    error there meets no read and the word completes as if clean. A flip in
    its hard word buffer entry reruns it from the retention store with the
    retried flag, right values and no byte sent twice, and an error in the
    second run poisons it."""
    env, rng = await setup(dut, 23, dma_ready_rate=0.8, ext_ready_rate=0.6, solver_delay=0)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    small = code_for(0x12D, 0, 7, 3)
    words = []
    for where in (0, 1, code.k - 1, code.k, code.k + 1, code.n - 1):
        words.append(ext_word(code, rng, seq(), rng.randint(0, code.t), ret_first_errors=(where,)))
        words.append(build_word(code, rng, seq(), rng.randint(0, code.t)))
    for where in (0, code.k // 2, code.n - 1):
        words.append(ext_word(code, rng, seq(), rng.randint(0, code.t), hbuf_flips=(where,)))
    words.append(ext_word(code, rng, seq(), 4, hbuf_flips=(90,), ret_first_errors=(30,)))
    words.append(ext_word(small, rng, seq(), 1, ret_first_errors=(6,)))
    words.append(ext_word(small, rng, seq(), 2, hbuf_flips=(2,)))
    poisoned = [
        ext_word(code, rng, seq(), 3, hbuf_flips=(50,), ret_errors=(10,)),
        ext_word(code, rng, seq(), 3, hbuf_flips=(200,), ret_errors=(230,)),
        ext_word(code, rng, seq(), code.t + 2, hbuf_flips=(5,), ret_errors=(254,), max_list=2),
        ext_word(small, rng, seq(), 1, hbuf_flips=(1,), ret_errors=(0, 6)),
    ]
    words.extend(poisoned)
    words.append(ext_word(code, rng, seq(), 2))
    await run_back_to_back(env, words, limit=120000)
    finish(env)
    for word in words:
        if word.ext_en and word.retried and not word.ret_errors:
            assert word.outcomes and word.outcomes[0][3] & 2, f"word {word.seq} not retried"
        if not word.hbuf_flips:
            assert word.outcomes[0][0] == "esc" or not word.outcomes[0][3] & 6, \
                f"word {word.seq} retried or poisoned without a buffer flip"
    for word in poisoned:
        assert word.outcomes[0][:3] == ("rob", STATUS_FAILED, PATH_HARD), word.outcomes
        assert word.outcomes[0][3] & 6 == 6, f"word {word.seq} flags {word.outcomes[0][3]:#x}"
    want = sum(w.parity_errors for w in words)
    assert env.stats["parity_error"] == want, (env.stats, want)
    assert len({slot for slot, _ in env.ret_reads}) <= sum(1 for w in words if w.hbuf_flips)


@cocotb.test()
async def test_ext_throughput(dut):
    """Extrinsic words at RS(255,223) keep one symbol per cycle on both
    outputs with no gap, and the first data byte is as early as a plain word's."""
    env, rng = await setup(dut, 24)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    rows = []
    plain = build_word(code, rng, seq(), 8)
    twin = copy.deepcopy(plain)
    twin.seq, twin.ext_en, twin.beta = seq(), True, 40
    for word in (plain, twin):
        env.submit(word)
        await env.drain()
        rows.append(word.first_byte_cycle - word.kes_cycle)
    dut._log.info("first data byte after the solver, plain and extrinsic: %s", rows)
    assert rows[0] == rows[1], f"extrinsic word's first byte later {rows}"

    words = [ext_word(code, rng, seq(), rng.randint(0, code.t)) for _ in range(12)]
    credits_before = len(env.credit_cycles)
    await run_back_to_back(env, words)
    finish(env)
    gaps = [b - a for a, b in zip(env.credit_cycles[credits_before:],
                                  env.credit_cycles[credits_before + 1:])]
    starts = [w.first_byte_cycle for w in words]
    byte_gaps = [b - a for a, b in zip(starts, starts[1:])]
    ext_cycles = [c for w in words for c in w.ext_cycles]
    ext_steps = {b - a for a, b in zip(ext_cycles, ext_cycles[1:])}
    dut._log.info("credit spacing %s, first byte spacing %s, extrinsic steps %s",
                  gaps, byte_gaps, ext_steps)
    assert all(g == code.n for g in gaps), f"cycles per word {gaps}"
    assert all(g == code.n for g in byte_gaps), f"first byte spacing {byte_gaps}"
    assert ext_steps == {1}, f"extrinsic symbols not one per cycle: {ext_steps}"


# Erasures

ERASE_MAX_FULL = 30


def erasure_word(code, rng, seq, erasures, errors, erase_max, *, where=None, **options):
    """A word of an ERASE_EN profile with the given erased count and errors
    elsewhere; where picks the erased positions (default random)."""
    if where is None:
        where = rng.sample(range(code.n), erasures)
    return build_word(code, rng, seq, errors, erased=tuple(where), erase_en=True,
                      erase_max=erase_max, **options)


def errors_within(code, f):
    """Most errors the hard path corrects beside f erasures: 2e + f <= n - k,
    and e + f <= n - k - 2 once f >= 1 (the erasure guard)."""
    e = (code.nk - f) // 2
    return max(0, min(e, code.nk - 2 - f)) if f else e


def check_independent(word, thr):
    """A word within reach decodes to the codeword, by reedsolo as well."""
    word.thr = thr
    data, outcome, accepted = expected(word)
    corrected = word.code.reedsolo_decode(word.received, word.marks)
    assert accepted and corrected == word.codeword, f"word {word.seq}: reference or reedsolo fails"
    assert data == word.message, f"word {word.seq}: reference message differs from the codeword's"
    assert outcome[:3] == ("rob", STATUS_OK, PATH_HARD), outcome


@cocotb.test()
async def test_erasure_reach(dut):
    """f = 0, 1, ERASE_MAX and ERASE_MAX + 1 with the most errors the hard path
    takes and one more, on RS(255,223) and shortened and odd codes: words
    within reach are corrected, one more error fails the locator (past 2e + f
    <= n - k or past the erasure guard) and escalates, and over the limit the
    word fails on the hard path with ERASE_LIMIT and never escalates."""
    env, rng = await setup(dut, 31, solver_delay=0)
    seq = Sequence()
    cases = [(code_for(0x11D, 0, N_FULL, K_FULL), ERASE_MAX_FULL),
             (code_for(0x163, 120, 203, 187), 14),
             (code_for(0x12B, 1, 41, 25), 10)]
    words, within, past, limit = [], [], [], []
    for code, erase_max in cases:
        for f in (0, 1, erase_max, erase_max + 1):
            e = errors_within(code, f)
            at = erasure_word(code, rng, seq(), f, e, erase_max, max_list=2)
            over = erasure_word(code, rng, seq(), f, e + 1, erase_max, max_list=2)
            for word in (at, over):
                words.append(word)
            if f > erase_max:
                limit.extend((at, over))
            else:
                within.append(at)
                past.append(over)
    for word in within:
        check_independent(word, env.thr)
    for word in past:
        e, f, nk = len(word.injected), word.erasures, word.code.nk
        assert 2 * e + f in (nk + 1, nk + 2) or (f and e + f == nk - 1), (word.seq, e, f)
    await run_back_to_back(env, words)
    finish(env)
    for word in within:
        assert word.outcomes[0][:3] == ("rob", STATUS_OK, PATH_HARD), word.outcomes
        assert word.outcomes[0][5:] == (word.erasures, 0)
    # Past the reach a word can still land on another codeword within the
    # remaining distance, which the reference decides; the rest escalate
    landed = [w for w in past if w.outcomes[0][0] == "rob"]
    for word in past:
        if word.outcomes[0][0] == "esc":
            assert word.outcomes[0][4] == word.erasures
        else:
            assert [b for b, _ in word.data] != word.message, f"word {word.seq} decoded past its reach"
    dut._log.info("one past the reach: %d of %d escalated, %d landed on another codeword",
                  len(past) - len(landed), len(past), len(landed))
    assert len(landed) < len(past)
    for word in limit:
        assert word.outcomes[0][:3] == ("rob", STATUS_FAILED, PATH_HARD), word.outcomes
        assert word.outcomes[0][5:] == (word.erasures, 1), word.outcomes
        assert [b for b, _ in word.data] == word.received[: word.code.k], "slot not the hard decisions"
    assert env.stats["word_escalated"] == len(past) - len(landed)


@cocotb.test()
async def test_erasure_positions(dut):
    """Erasures at the first and last stream indices and in every lane of a
    block, on small, odd and shortened n, every FCR of the suite's profiles,
    and ERASE_EN off, where zero-LLR symbols are plain hard decisions."""
    env, rng = await setup(dut, 32, solver_delay=0)
    seq = Sequence()
    words = []
    for poly, fcr, n, k in PROFILES:
        code = code_for(poly, fcr, n, k)
        erase_max = code.nk - 2
        ends = sorted({0, code.n - 1})
        words.append(erasure_word(code, rng, seq(), 0, 0, erase_max, where=ends))
        f = min(erase_max, 9, code.n)
        block = list(range(min(8, code.n)))[:f]
        e = errors_within(code, len(block))
        words.append(erasure_word(code, rng, seq(), 0, e, erase_max, where=block))
        tail = list(range(code.n - f, code.n))
        e = errors_within(code, f)
        words.append(erasure_word(code, rng, seq(), 0, e, erase_max, where=tail))
        # ERASE_EN off: the lost symbols decode as errors of value 0 or not at all
        off = build_word(code, rng, seq(), 0, erased=tuple(ends[: max(1, code.t)]))
        words.append(off)
    for word in words:
        if word.erase_limit:
            assert expected(word)[1][5:] == (word.erasures, 1)
        elif word.erase_en:
            check_independent(word, env.thr)
        else:
            assert word.erasures == 0
    await run_back_to_back(env, words, limit=100000)
    finish(env)
    fcrs = {w.code.fcr for w in words if w.erase_en}
    assert fcrs == {0, 1, 120}, fcrs


@cocotb.test()
async def test_erasure_screen(dut):
    """The screen looks at corrections outside erased positions only: planted
    corrections at reliable positions fire it, erasure corrections alone never
    do, even at SCREEN_THR 0, and an in-lock symbol of reliability 0 counts as
    informative."""
    env, rng = await setup(dut, 33, solver_delay=0)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)

    def reliable():
        return [rng.randint(100, 128) for _ in range(8)]

    cases = []
    thr = 60
    # erasures only, every other symbol reliable
    where = rng.sample(range(code.n), 12)
    cases.append((thr, "erasures only", erasure_word(code, rng, seq(), 0, 0, 30, where=where, low=100), "ok"))
    # erasures plus planted errors at reliable positions
    where = rng.sample(range(code.n), 10)
    free = [p for p in range(code.n) if p not in where]
    planted = rng.sample(free, 3)
    cases.append((thr, "planted reliable", erasure_word(
        code, rng, seq(), 0, 0, 30, where=where, positions=planted,
        error_magnitudes={p: reliable() for p in planted}), "screen"))
    # one planted error below the threshold stops it
    where = rng.sample(range(code.n), 10)
    free = [p for p in range(code.n) if p not in where]
    planted = rng.sample(free, 3)
    mags = {p: reliable() for p in planted}
    mags[planted[0]][3] = thr - 1
    cases.append((thr, "one planted low", erasure_word(
        code, rng, seq(), 0, 0, 30, where=where, positions=planted, error_magnitudes=mags), "ok"))
    # SCREEN_THR 0: erasure corrections have reliability 0 and still never count
    where = rng.sample(range(code.n), 20)
    cases.append((0, "erasures at thr 0", erasure_word(code, rng, seq(), 0, 0, 30, where=where), "ok"))
    # an in-lock symbol with one zero LLR is informative, reliability 0
    where = rng.sample(range(code.n), 6)
    free = [p for p in range(code.n) if p not in where]
    lock = rng.sample(free, 2)
    cases.append((0, "in-lock rel 0 at thr 0", erasure_word(
        code, rng, seq(), 0, 0, 30, where=where, zero_bits={p: [rng.randrange(8)] for p in lock}),
        "depends"))
    where = rng.sample(range(code.n), 6)
    free = [p for p in range(code.n) if p not in where]
    lock = rng.sample(free, 2)
    cases.append((1, "in-lock rel 0 at thr 1", erasure_word(
        code, rng, seq(), 0, 0, 30, where=where, zero_bits={p: [rng.randrange(8)] for p in lock}),
        "depends"))
    fired = 0
    for thr_value, name, word, want in cases:
        env.settings(thr=thr_value)
        env.submit(word)
        await env.drain()
        _, outcome, _ = expected(word)
        if want == "ok":
            assert outcome[:3] == ("rob", STATUS_OK, PATH_HARD), f"{name}: {outcome}"
        elif want == "screen":
            assert outcome[:2] == ("esc", ESC_SCREEN), f"{name}: {outcome}"
        if outcome[:2] == ("esc", ESC_SCREEN):
            fired += 1
        dut._log.info("%s: %s", name, outcome[:3])
    finish(env)
    assert env.stats["word_screened"] == fired, (env.stats, fired)
    lock_words = [word for _, name, word, _ in cases if name.startswith("in-lock")]
    fixed_lock = [any(w.received[p] != w.codeword[p] for p in range(code.n) if p not in w.marks
                      and min(w.magnitudes[p]) == 0) for w in lock_words]
    if fixed_lock[0]:
        assert expected(lock_words[0])[1][:2] == ("esc", ESC_SCREEN), "rel 0 correction at thr 0 did not fire"
    if fixed_lock[1]:
        assert expected(lock_words[1])[1][:3] == ("rob", STATUS_OK, PATH_HARD)


@cocotb.test()
async def test_erasure_parity_retry(dut):
    """A flip in the hard word buffer of a word with erasures reruns it from
    the retention store, which must rebuild the erasure marks: at SCREEN_THR 0
    a lost mark would fire the screen on the erasure corrections."""
    env, rng = await setup(dut, 34, solver_delay=0)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    small = code_for(0x12D, 0, 7, 3)
    env.settings(thr=0)
    words = []
    # Erasure corrections only, so that the screen stays off exactly when the
    # marks are right
    for flip in (0, 40, code.k - 1, code.n - 1):
        where = rng.sample(range(code.n), 24)
        words.append(erasure_word(code, rng, seq(), 0, 0, 30, where=where, hbuf_flips=(flip,),
                                  ext_en=True, beta=32))
        words.append(erasure_word(code, rng, seq(), 0, 2, 30, where=where))
    words.append(erasure_word(code, rng, seq(), 0, 0, 30, where=list(range(20)), hbuf_flips=(3,),
                              ret_errors=(100,)))
    words.append(erasure_word(code, rng, seq(), 0, 0, 30, where=list(range(31)), hbuf_flips=(7,),
                              max_list=2))
    words.append(erasure_word(small, rng, seq(), 0, 0, 2, where=[1, 5], hbuf_flips=(5,)))
    await run_back_to_back(env, words, limit=80000)
    finish(env)
    for word in words:
        if word.hbuf_flips and not word.ret_errors and not word.erase_limit:
            assert word.outcomes[0][:3] == ("rob", STATUS_OK, PATH_HARD), (word.seq, word.outcomes)
            assert word.outcomes[0][3] & 2, f"word {word.seq} not retried"
    assert words[-2].outcomes[0][5:] == (31, 1), words[-2].outcomes


@cocotb.test()
async def test_erasure_throughput(dut):
    """Back-to-back RS(255,223) words with up to 30 erasures and errors within
    reach stream at one symbol per cycle with no gap between words."""
    env, rng = await setup(dut, 35)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    words = []
    for i in range(14):
        f = rng.choice((0, 5, 16, 29, 30))
        e = rng.randint(0, errors_within(code, f))
        start = rng.randrange(code.n - f + 1)
        where = list(range(start, start + f)) if i % 2 else None
        words.append(erasure_word(code, rng, seq(), f, e, ERASE_MAX_FULL, where=where,
                                  ext_en=bool(i % 3 == 0), beta=9))
    credits_before = len(env.credit_cycles)
    await run_back_to_back(env, words)
    finish(env)
    gaps = [b - a for a, b in zip(env.credit_cycles[credits_before:],
                                  env.credit_cycles[credits_before + 1:])]
    starts = [w.first_byte_cycle for w in words]
    byte_gaps = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info("credit spacing %s, first byte spacing %s", gaps, byte_gaps)
    assert all(g == code.n for g in gaps), f"cycles per word {gaps}"
    assert all(g == code.n for g in byte_gaps), f"first byte spacing {byte_gaps}"


@cocotb.test()
async def test_erasure_latency(dut):
    """Unloaded latency from the solver's result to the first output byte at
    RS(255,223) with 0 and 30 roots, the most an accepted locator has under
    the erasure guard, and the unit's limit of 32 roots, which a word of
    ERASE_MAX 32 (a value the profile compiler rejects) reaches only on a
    locator that the guard rejects."""
    env, rng = await setup(dut, 36)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    cases = [
        ("0 roots", erasure_word(code, rng, seq(), 0, 0, ERASE_MAX_FULL)),
        ("30 roots, first 30", erasure_word(code, rng, seq(), 0, 1, ERASE_MAX_FULL,
                                            where=list(range(29)), positions=[29])),
        ("30 roots, spread", erasure_word(code, rng, seq(), 29, 1, ERASE_MAX_FULL)),
        ("30 roots, last 30", erasure_word(code, rng, seq(), 0, 0, ERASE_MAX_FULL,
                                           where=list(range(code.n - 30, code.n)))),
        ("32 erasures, first 32", erasure_word(code, rng, seq(), 0, 0, 32, where=list(range(32)),
                                               max_list=0)),
        ("32 erasures, spread", erasure_word(code, rng, seq(), 32, 0, 32, max_list=0)),
    ]
    rows = []
    for name, word in cases:
        env.submit(word)
        await env.drain()
        rows.append((name, word.chien_cycle - word.kes_cycle, word.first_byte_cycle - word.kes_cycle,
                     word.credits[0] - word.kes_cycle))
    for row in rows:
        dut._log.info("%s: word offered %d, first DMA byte %d, last symbol through %d cycles "
                      "after the solver", *row)
    finish(env)
    for name, word in cases:
        want = STATUS_FAILED if name.startswith("32") else STATUS_OK
        assert word.outcomes[0][:3] == ("rob", want, PATH_HARD), (name, word.outcomes)


# Decision stage held for the output's takes

LAST_STALL = 120
HELD_CODES = [(0x1F5, 1, 17, 1), (0x187, 0, 33, 1)]


class HoldProbe:
    """Cycles in which a word's last symbol waits at the decision stage behind
    a held outcome, and the waits counted by the output that owes a take."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles = 0
        self.waits = {"dma": 0, "ext": 0}
        self.waiting = False

    async def run(self):
        correct = self.dut.u_correct
        decide = correct.u_decide
        while True:
            await FallingEdge(self.dut.clk)
            # With an item, its word and its root at hand, the offer is kept
            # back only for a last symbol that finds the stage busy
            ready = (int(correct.item_valid.value) and int(correct.word_valid.value)
                     and not int(correct.root_wait.value))
            waiting = bool(int(decide.hold_q.value) and ready and not int(correct.d_offer.value))
            if waiting:
                self.cycles += 1
                if not self.waiting:
                    if int(correct.data_wait_q.value):
                        self.waits["dma"] += 1
                    if int(correct.ext_wait_q.value):
                        self.waits["ext"] += 1
            self.waiting = waiting


def held_word(code, rng, seq, kind, ext_en):
    options = {"ext_en": ext_en, "beta": rng.randrange(128) if ext_en else 0}
    if kind == "esc":
        return build_word(code, rng, seq, code.t + 1, max_list=1, **options)
    if kind == "failed":
        return build_word(code, rng, seq, code.t + 2, max_list=0, **options)
    return build_word(code, rng, seq, rng.randint(0, code.t), **options)


@cocotb.test()
async def test_last_symbol_while_held(dut):
    """Back-to-back k = 1 words while the output DMA keeps every last byte,
    and then every last extrinsic symbol, waiting for many cycles: the next
    word's last symbol reaches the decision stage while the outcome before it
    is still held, waits there, and every word decides right and in order."""
    env, rng = await setup(dut, 37, dma_last_stall=LAST_STALL, solver_delay=0)
    probe = HoldProbe(dut)
    cocotb.start_soon(probe.run())
    seq = Sequence()
    codes = [code_for(*profile) for profile in HELD_CODES]
    kinds = ["ok", "ok", "esc", "ok", "failed", "ok"]

    # Last bytes held, extrinsic output free
    first = [held_word(codes[i % 2], rng, seq(), kinds[i % len(kinds)], ext_en=(i % 3 == 1))
             for i in range(12)]
    await run_back_to_back(env, first)
    dma_waits = probe.waits["dma"]
    ext_before = probe.waits["ext"]

    # Last extrinsic symbols held, extrinsic and plain words in turn
    env.last_stall = {"dma": 0, "ext": LAST_STALL}
    second = [held_word(codes[(i // 2) % 2], rng, seq(), kinds[i % len(kinds)], ext_en=(i % 2 == 0))
              for i in range(12)]
    await run_back_to_back(env, second)
    ext_waits = probe.waits["ext"] - ext_before

    words = first + second
    dut._log.info("last symbols waiting on a held outcome: %d on the data output, %d on the "
                  "extrinsic output, %d cycles", dma_waits, ext_waits, probe.cycles)
    finish(env)
    for before, after in zip(words, words[1:]):
        assert after.credits[0] > before.outcome_cycle, \
            f"word {after.seq} passed its last symbol before word {before.seq} decided"
    assert {w.outcomes[0][0] for w in words} == {"rob", "esc"}
    # Every k = 1 word behind another finds the stage held for the data
    # output, and every plain word behind an extrinsic one for the extrinsic
    # output
    assert dma_waits >= len(first) - 1, f"only {dma_waits} waits behind a held last byte"
    assert ext_waits >= len(second) // 2, f"only {ext_waits} waits behind a held last symbol"


@cocotb.test()
async def test_list0_fallback(dut):
    """On a profile with MAX_LIST 0, a hard failure (rejected locator, failed
    re-check or screen) completes FAILED with path hard while TP_ETA is 0 and
    escalates, carrying TP_ETA and MAX_LIST 0, when TP_ETA is 1 to 4. Words
    that decode, and poisoned, incomplete and over-ERASE_MAX words, never
    escalate whatever TP_ETA is."""
    env, rng = await setup(dut, 41, solver_delay=0)
    thr = 60
    env.settings(thr=thr)
    seq = Sequence()
    code = code_for(0x11D, 0, N_FULL, K_FULL)
    small = code_for(0x12B, 1, 64, 48)

    def bent_omega(lam, omega, length):
        omega = list(omega)
        omega[0] ^= 0x5A
        return lam, omega, length

    def screened(tp_eta, **options):
        positions = rng.sample(range(code.n), 3)
        mags = {p: [rng.randint(thr, 128) for _ in range(8)] for p in positions}
        return build_word(code, rng, seq(), positions=positions, error_magnitudes=mags,
                          max_list=0, tp_eta=tp_eta, **options)

    failures, others = [], []
    for tp_eta in (0, 1, 2, 4):
        ext = {"ext_en": tp_eta % 2 == 0, "beta": 40}
        failures.append(("locator", ESC_LOCATOR,
                         build_word(code, rng, seq(), code.t + 2, max_list=0, tp_eta=tp_eta, **ext)))
        failures.append(("locator, short code", ESC_LOCATOR,
                         build_word(small, rng, seq(), 2 * small.t + 3, max_list=0, tp_eta=tp_eta)))
        failures.append(("re-check", ESC_RECHECK,
                         build_word(code, rng, seq(), 3, tamper=bent_omega, max_list=0,
                                    tp_eta=tp_eta)))
        failures.append(("screen", ESC_SCREEN, screened(tp_eta, **ext)))
        others.append(build_word(code, rng, seq(), rng.randint(0, code.t), max_list=0,
                                 tp_eta=tp_eta, **ext))
    for tp_eta in (1, 4):
        others.append(build_word(code, rng, seq(), code.t + 2, max_list=0, tp_eta=tp_eta,
                                 poisoned=True))
        others.append(build_word(code, rng, seq(), code.t + 2, max_list=0, tp_eta=tp_eta,
                                 incomplete=True, length_error=True))
        others.append(erasure_word(code, rng, seq(), 12, 2, 10, max_list=0, tp_eta=tp_eta))

    await run_back_to_back(env, [word for _, _, word in failures] + others)
    finish(env)

    escalated = 0
    for name, reason, word in failures:
        _, _, accepted = expected(word)
        if reason == ESC_LOCATOR:
            assert not accepted, f"{name}: word {word.seq} is not a locator failure"
            assert [b for b, _ in word.data] == word.received[: word.code.k], \
                f"{name}: data slot is not the hard decisions"
        got = word.outcomes[0]
        if word.tp_eta == 0:
            assert got[:3] == ("rob", STATUS_FAILED, PATH_HARD), f"{name}, TP_ETA 0: {got}"
        else:
            escalated += 1
            assert got[:2] == ("esc", reason), f"{name}, TP_ETA {word.tp_eta}: {got}"
            assert word.esc_extra[2:] == (0, word.tp_eta), f"{name}: request {word.esc_extra[2:]}"
        flags = got[3] if got[0] == "rob" else got[2]
        if reason == ESC_SCREEN:
            assert flags & 1, f"{name}, TP_ETA {word.tp_eta}: screened flag missing"
    for word in others:
        got = word.outcomes[0]
        assert got[0] == "rob", f"word {word.seq} (TP_ETA {word.tp_eta}) escalated: {got}"
        if word.poisoned or word.incomplete or word.erase_limit:
            assert got[1] == STATUS_FAILED, got
        else:
            assert got[1:3] == (STATUS_OK, PATH_HARD), got
    assert escalated == 12
    assert env.stats["word_escalated"] == escalated, env.stats


@cocotb.test()
async def test_erasure_guard_decide(dut):
    """RS(40,32) with ERASE_MAX 6. At f = n - k - 2 a word that is not final as OK
    (a rejected locator or a failed re-check) completes FAILED with path hard, without
    ERASE_LIMIT and without an escalation request, whatever MAX_LIST and TP_ETA are.
    A clean word at that f still completes OK, and at f = n - k - 3 a hard failure
    escalates as before."""
    env, rng = await setup(dut, 43, solver_delay=0)
    seq = Sequence()
    code = code_for(0x11D, 1, 40, 32)
    erase_max = code.nk - 2

    def bent_omega(lam, omega, length):
        omega = list(omega)
        omega[0] ^= 0x5A
        return lam, omega, length

    def locator_failure(f, **options):
        for _ in range(50):
            word = erasure_word(code, rng, seq(), f, (code.nk - f) // 2 + 1, erase_max, **options)
            word.thr = env.thr
            if not expected(word)[2]:
                return word
        raise AssertionError(f"no rejected locator at f = {f} in 50 words")

    routes = ({"max_list": 2}, {"max_list": 0, "tp_eta": 2}, {"max_list": 4, "tp_eta": 4})
    at_guard, clean, below = [], [], []
    for options in routes:
        at_guard.append(("locator", locator_failure(erase_max, **options)))
        at_guard.append(("re-check", erasure_word(code, rng, seq(), erase_max, 0, erase_max,
                                                  tamper=bent_omega, **options)))
        clean.append(erasure_word(code, rng, seq(), erase_max, 0, erase_max, **options))
        below.append(("locator", ESC_LOCATOR, locator_failure(erase_max - 1, **options)))
        below.append(("re-check", ESC_RECHECK, erasure_word(code, rng, seq(), erase_max - 1, 0,
                                                            erase_max, tamper=bent_omega,
                                                            **options)))
    words = [word for _, word in at_guard] + clean + [word for _, _, word in below]
    await run_back_to_back(env, words)
    finish(env)

    for name, word in at_guard:
        got = word.outcomes[0]
        assert word.erasures == code.nk - 2, word.erasures
        assert got[0] == "rob", f"{name} at f = {word.erasures}, word {word.seq}: escalated {got}"
        assert got[1:3] == (STATUS_FAILED, PATH_HARD), f"{name}, word {word.seq}: {got}"
        assert got[5:] == (word.erasures, 0), f"{name}, word {word.seq}: ERASED, ERASE_LIMIT {got[5:]}"
        if name == "locator":
            assert [b for b, _ in word.data] == word.received[: code.k], \
                f"word {word.seq}: data slot is not the hard decisions"
    for word in clean:
        got = word.outcomes[0]
        assert got[:3] == ("rob", STATUS_OK, PATH_HARD), f"clean word {word.seq}: {got}"
        assert [b for b, _ in word.data] == word.message
    for name, reason, word in below:
        got = word.outcomes[0]
        assert word.erasures == code.nk - 3, word.erasures
        assert got[:2] == ("esc", reason), f"{name} at f = {word.erasures}, word {word.seq}: {got}"
        assert got[4] == word.erasures, got
    assert env.stats["word_escalated"] == len(below), env.stats


# Erasure guard

@cocotb.test()
async def test_erasure_guard(dut):
    """With f >= 1 the locator is accepted only for L <= n - k - 2: one error
    beside f = n - k - 2 erasures (L = n - k - 1) is rejected and the word
    keeps its hard decisions, while one error beside f = n - k - 3 erasures
    (L = n - k - 2) is corrected. MAX_LIST and TP_ETA are 0, so a rejected
    word completes FAILED on the hard path."""
    env, rng = await setup(dut, 41, solver_delay=0)
    seq = Sequence()
    codes = [code_for(0x11D, 0, N_FULL, K_FULL), code_for(0x163, 120, 203, 187),
             code_for(0x12D, 0, 7, 3), code_for(0x187, 0, 33, 1)]
    rejected, accepted = [], []
    for code in codes:
        for _ in range(2):
            f = code.nk - 2
            rejected.append(erasure_word(code, rng, seq(), f, 1, f, max_list=0))
            f = code.nk - 3
            accepted.append(erasure_word(code, rng, seq(), f, 1, f, max_list=0))
    for word in rejected:
        assert word.length == word.erasures + 1 == word.code.nk - 1, (word.seq, word.length)
        assert not expected(word)[2], f"word {word.seq}: reference accepts past the guard"
    for word in accepted:
        assert word.length == word.erasures + 1 == word.code.nk - 2, (word.seq, word.length)
        check_independent(word, env.thr)
    await run_back_to_back(env, rejected + accepted)
    finish(env)
    for word in rejected:
        assert word.outcomes[0][:3] == ("rob", STATUS_FAILED, PATH_HARD), word.outcomes
        assert [b for b, _ in word.data] == word.received[: word.code.k], "guarded word corrected"
    for word in accepted:
        assert word.outcomes[0][:3] == ("rob", STATUS_OK, PATH_HARD), word.outcomes
        assert [b for b, _ in word.data] == word.message


# Word rate of short codes

RATE_CODES = [
    (0x11D, 0, 16, 8),
    (0x11D, 0, 16, 14),
    (0x12B, 1, 32, 16),
    (0x12B, 1, 32, 30),
    (0x187, 0, 33, 1),
    (0x165, 120, 40, 8),
    (0x14D, 120, 64, 32),
    (0x11D, 0, N_FULL, K_FULL),
]
RATE_WORDS = 48
# Entry to the last symbol through correction, past 2n: syndromes, solver,
# Chien set-up and scan, and the Forney pipeline ahead of an early root
LATENCY_ROOM = 120


async def word_rate(dut, seed, code_keys):
    """Back-to-back words with up to t errors from word entry at one symbol
    per cycle. Returns rows of (code, entry cycles per word, cycles per word
    at the last symbol through correction, first bytes per word)."""
    env, rng = await setup(dut, seed, solver_delay=None)
    seq = Sequence()
    rows = []
    for key in code_keys:
        code = code_for(*key)
        count = RATE_WORDS if code.n <= 64 else RATE_WORDS // 3
        words = [build_word(code, rng, seq(), rng.randint(0, code.t)) for _ in range(count)]
        for word in words:
            env.submit(word)
        await env.drain(limit=200000)
        span = count - 1
        half = count // 2
        entry = (words[-1].entry_cycle - words[0].entry_cycle) / span
        through = (words[-1].credits[0] - words[0].credits[0]) / span
        later = (words[-1].credits[0] - words[half].credits[0]) / (count - 1 - half)
        first = (words[-1].first_byte_cycle - words[0].first_byte_cycle) / span
        latency = max(w.credits[0] - w.entry_cycle for w in words)
        rows.append((code, entry, through, first, latency, words))
        dut._log.info("RS(%d,%d): %.2f cycles per word at entry, %.2f at the last symbol through "
                      "(%.2f over the second half), %.2f at the first byte, longest entry to last "
                      "symbol %d cycles", code.n, code.k, entry, through, later, first, latency)
    finish(env)
    return rows


def check_rate(rows):
    """Entry stalls only for hard-path credits, so a stage that falls behind
    shows there once the words it holds back fill the credits, which 48 words
    do for a shortfall of a cycle per word. The output side then differs from
    entry only by the spread of word latencies, which stays bounded."""
    faults = []
    for code, entry, through, first, latency, words in rows:
        if entry > code.n:
            faults.append(f"RS({code.n},{code.k}): {entry:.2f} cycles per word at entry")
        end = words[-1].credits[0] - words[0].entry_cycle
        if end > (len(words) - 1) * code.n + latency:
            faults.append(f"RS({code.n},{code.k}): last symbol through {end} cycles after the first entry")
        if latency > 2 * code.n + LATENCY_ROOM:
            faults.append(f"RS({code.n},{code.k}): {latency} cycles from entry to the last symbol through")
    assert not faults, "; ".join(faults)


@cocotb.test()
async def test_word_rate(dut):
    """Words of codes from n = 16 to 255 follow one another at n cycles per
    word from word entry to the end of the correction stream."""
    check_rate(await word_rate(dut, 42, RATE_CODES))


@cocotb.test()
async def test_word_rate_short(dut):
    """Words of n = 3, 4, 6, 7 and 8 back to back at n cycles per word."""
    check_rate(await word_rate(dut, 43, [(0x11D, 0, 3, 1), (0x11D, 0, 6, 2), (0x11D, 0, 7, 3),
                                         (0x11D, 0, 8, 4), (0x11D, 0, 4, 2)]))


# Chien set-up of short codes

PERIOD_CODES = [(0x11D, 0, 3, 1), (0x11D, 0, 4, 2), (0x11D, 0, 6, 2), (0x11D, 0, 7, 3), (0x11D, 0, 8, 4),
                (0x12B, 1, 16, 8)]
# Six words stay within the six headers, so no load waits for the stream
PERIOD_WORDS = 6


def chien_period(code):
    """Cycles per word that the specification gives the Chien stage:
    clog2(n - k + 1) set-up steps for a word that one scan cycle covers, six
    otherwise, and a cycle per block of eight indices."""
    if code.n <= 8:
        return code.nk.bit_length() + 1
    return 6 + -(-code.n // 8)


@cocotb.test()
async def test_chien_period_short(dut):
    """Words waiting at the solver enter the Chien stage back to back at the
    stage's own pace, which follows n - k for n <= 8."""
    env, rng = await setup(dut, 44, solver_delay=0)
    seq = Sequence()
    faults = []
    for key in PERIOD_CODES:
        code = code_for(*key)
        words = [build_word(code, rng, seq(), rng.randint(0, code.t)) for _ in range(PERIOD_WORDS)]
        env.hold_kes = True
        for word in words:
            env.submit(word)
        while len(env.kes_queue) < len(words):
            await env_cycle(env)
        env.hold_kes = False
        await env.drain(limit=20000)
        gaps = [b.kes_cycle - a.kes_cycle for a, b in zip(words, words[1:])]
        dut._log.info("RS(%d,%d): Chien loads %s cycles apart, %d expected", code.n, code.k, gaps,
                      chien_period(code))
        if max(gaps) > chien_period(code):
            faults.append(f"RS({code.n},{code.k}): loads {gaps} cycles apart, {chien_period(code)} expected")
    finish(env)
    assert not faults, "; ".join(faults)


@cocotb.test()
async def test_header_parity(dut):
    """A parity error in the Chien stage's header RAM reads the entry again.
    A flip that is gone by then leaves the word to decode as usual, and one
    that stays poisons it: FAILED, path hard, flag poisoned. Bits 0 and 8 held
    the hard slot and the reorder-buffer index when the whole header sat in
    the RAM, and bit 20 below the top is a syndrome. Every erroneous read
    counts, and the words around the hit one decode."""
    env, rng = await setup(dut, 45)
    seq = Sequence()
    faults = []
    counted = 0
    for key in [(0x11D, 0, 3, 1), (0x12B, 1, 16, 8), (0x11D, 0, N_FULL, K_FULL)]:
        code = code_for(*key)
        for bit, once in [(8, False), (0, True), (-20, False), (-20, True)]:
            words = [build_word(code, rng, seq(), code.t) for _ in range(5)]
            words[2].header_flip = bit
            words[2].header_flip_once = once
            for word in words:
                env.submit(word)
            await env.drain(limit=20000)
            counted += 1 if once else 2
            for fault in env.check(words):
                faults.append(f"RS({code.n},{code.k}) flip at bit {bit}{' once' if once else ''}: {fault}")
            if env.stats["header_parity_error"] != counted:
                faults.append(f"RS({code.n},{code.k}) flip at bit {bit}{' once' if once else ''}: "
                              f"{env.stats['header_parity_error']} header parity errors counted, "
                              f"{counted} expected")
                counted = env.stats["header_parity_error"]
    assert env.stats["parity_error"] == 0, "the header flip reached the hard word buffer's count"
    assert not faults, "; ".join(faults[:10])


@cocotb.test()
async def test_ring_retry_last(dut):
    """A hard word buffer parity error on the last symbol of an RS(3,1) word
    runs it again from the retention store. Its three ring entries come back
    once, after the second run, and the short words behind it read their own
    entries, through more than one turn of the ring."""
    env, rng = await setup(dut, 46, solver_delay=0)
    seq = Sequence()
    code = code_for(0x11D, 0, 3, 1)
    other = code_for(0x12D, 0, 7, 3)
    words = []
    for i in range(60):
        flips = (code.n - 1,) if i % 10 == 3 else ()
        words.append(build_word(code, rng, seq(), rng.randint(0, code.t), hbuf_flips=flips))
        if i % 15 == 7:
            words.append(build_word(other, rng, seq(), rng.randint(0, other.t),
                                    hbuf_flips=(other.n - 1,)))
    # Batches stay below the bench's 22 retention slots, which it hands out
    # in turn without waiting for their words
    for start in range(0, len(words), 16):
        env.hold_kes = True
        for word in words[start:start + 16]:
            env.submit(word)
        while len(env.kes_queue) < 4:
            await env_cycle(env)
        env.hold_kes = False
        await env.drain(limit=40000)
    flipped = sum(1 for w in words if w.hbuf_flips)
    assert env.stats["parity_error"] == flipped, env.stats
    for word in words:
        assert len(word.credits) == 1, f"word {word.seq}: {len(word.credits)} ring credits"
        if word.hbuf_flips:
            flags = word.outcomes[0][3 if word.outcomes[0][0] == "rob" else 2] if word.outcomes else 0
            assert word.runs == 1 and flags & 2, \
                f"word {word.seq} not run again from the retention store: {word.outcomes}"
    assert env.ring_free == HARD_RING, f"{env.ring_free} ring entries free at the end"
    finish(env)


@cocotb.test()
async def test_word_rate_mid(dut):
    """Words of n = 9 to 16, which take hard slots, back to back at n cycles
    per word."""
    check_rate(await word_rate(dut, 47, [(0x11D, 0, 9, 1), (0x11D, 0, 9, 3), (0x11D, 0, 10, 2),
                                         (0x11D, 0, 11, 1), (0x11D, 0, 12, 4), (0x11D, 0, 13, 1),
                                         (0x11D, 0, 15, 1), (0x11D, 0, 16, 2)]))
