"""Combining store behind ingest and the frame buffer, against the combining reference."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "ingest"))

from ingest_env import (HDR_COPIES_LSB, HDR_INCOMPLETE_LSB, HDR_TAG_LSB,  # noqa: E402
                        SNAP_FIELDS, SNAP_W, USER_FIELDS, Env, Profile, frame_beats, reference)
from sizes import scaled  # noqa: E402

SUB_WORDS = 256
SLOT_PARITY_BIT = 130
RATE_TARGET = 0.98


def copies_of(env, profile, index, tag, count, length=None):
    """count copies of one tag, LAST_COPY on the last, each with its own noise."""
    full = profile.depth * profile.n
    beats = []
    for copy in range(count):
        beats += frame_beats(env.rng, profile, length or full, tag=tag, copy=copy,
                             last_copy=int(copy == count - 1), profile_index=index)
    return beats


def with_user(profile, **changes):
    """The profile recompiled with some of its user fields changed, the rest equal."""
    user_lsb = SNAP_W - SNAP_FIELDS[0][1]
    user = profile.snap >> user_lsb
    lsb = SNAP_FIELDS[0][1]
    for name, width in USER_FIELDS:
        lsb -= width
        if name in changes:
            user = (user & ~(((1 << width) - 1) << lsb)) | (changes[name] << lsb)
    snap = (profile.snap & ((1 << user_lsb) - 1)) | (user << user_lsb)
    return Profile(changes.get("n", profile.n), changes.get("k", profile.k),
                   changes.get("depth", profile.depth), snap)


def slot_ram(dut, slot, symbol):
    word = symbol // 2
    ram = dut.u_combine.g_slot[slot].g_sub[word // SUB_WORDS].u_ram
    return ram, word % SUB_WORDS


async def wait_until(env, condition, limit=100000):
    for _ in range(limit):
        await FallingEdge(env.dut.clk)
        if condition():
            return
    raise AssertionError("time-out waiting for the bench")


def follow_timeouts(env):
    """Note each timeout with the tag it releases and the frames judged before it."""
    dut = env.dut
    combine = dut.u_combine

    async def watch():
        judged = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(combine.timeout_fire.value):
                tag = int(combine.released_insert_tag.value)
                env.timeouts.setdefault(judged, []).append(tag)
            judged += int(combine.judge.value)

    return cocotb.start_soon(watch())


def accept_fraction(env):
    cycles = env.accept_cycles
    return len(cycles) / (cycles[-1] - cycles[0] + 1)


@cocotb.test()
async def test_two_to_four_copies(dut):
    """Tags of two, three and four copies with single copies between, under backpressure."""
    env = Env(dut, 101)
    await env.start()
    small = env.add_profile(1, 31, 25, 3)
    odd = env.add_profile(2, 15, 11, 5)
    tag = 0
    for count in (2, 3, 4, 1, 4, 2, 3):
        for profile, index in ((small, 1), (odd, 2)):
            env.send(copies_of(env, profile, index, tag, count))
            env.send(copies_of(env, small, 1, 1000 + tag, 1))
            tag += 1
    env.ready_prob = 0.7
    env.valid_prob = 0.9
    words = await env.finish()
    copies = {(w.hdr >> HDR_COPIES_LSB) & 3 for w in words}
    assert copies == {0, 1, 2, 3}, f"copy counts seen {copies}"


@cocotb.test()
async def test_copy_three_and_short_copies(dut):
    """Copy 3 releases without LAST_COPY; short copies combine by the incomplete rule."""
    env = Env(dut, 102)
    await env.start()
    profile = env.add_profile(3, 40, 30, 4)
    full = profile.depth * profile.n
    for copy in range(4):
        env.send(frame_beats(env.rng, profile, full, tag=5, copy=copy, last_copy=0,
                             profile_index=3))
    # Codewords 2 and 3 are incomplete in the first copy only, so they end complete
    env.send(frame_beats(env.rng, profile, full - 3, tag=6, copy=0, last_copy=0, profile_index=3))
    env.send(frame_beats(env.rng, profile, full, tag=6, copy=1, last_copy=1, profile_index=3))
    # Codeword 3 is incomplete in both
    env.send(frame_beats(env.rng, profile, full - 1, tag=7, copy=0, last_copy=0, profile_index=3))
    env.send(frame_beats(env.rng, profile, full - 2, tag=7, copy=1, last_copy=1, profile_index=3))
    words = await env.finish()
    incomplete = [(w.hdr >> HDR_INCOMPLETE_LSB) & 1 for w in words]
    assert incomplete == [0] * 4 + [0] * 4 + [0, 0, 0, 1], f"incomplete flags {incomplete}"


@cocotb.test()
async def test_drop_rules(dut):
    """Late, duplicate and mismatched copies are dropped and counted, in the rules' order."""
    env = Env(dut, 103)
    await env.start()
    first = env.add_profile(4, 20, 14, 2)
    env.add_profile(5, 20, 14, 2)
    second = env.table[5]

    def one(tag, copy, last_copy, profile=first, index=4):
        env.send(frame_beats(env.rng, profile, 40, tag=tag, copy=copy, last_copy=last_copy,
                             profile_index=index))

    one(1, 1, 0)                      # late: no slot and not copy 0
    one(2, 0, 0)                      # opens
    one(2, 0, 0)                      # duplicate copy 0
    one(2, 1, 0, second, 5)           # profile mismatch
    one(2, 1, 0)                      # added
    one(2, 1, 1)                      # duplicate, even with LAST_COPY
    one(2, 2, 1)                      # added and released
    one(2, 3, 1)                      # late: released
    one(2, 0, 0)                      # late: among the released tags
    one(2, 0, 1)                      # a single copy passes
    env.ready_prob = 0.5
    await env.finish()
    assert env.events["copy_late"] == 3
    assert env.events["copy_duplicate"] == 2
    assert env.events["copy_profile_mismatch"] == 1


@cocotb.test()
async def test_recommit_between_copies(dut):
    """A recommit with another n, depth or polynomial between copy 0 and copy 1 makes copy 1 a
    mismatch, and a copy taken after a recommit with copy 0's values is still added."""
    env = Env(dut, 110)
    await env.start()
    index = 6
    base = env.add_profile(index, 20, 14, 2)
    poly = (base.snap >> (SNAP_W - 8)) ^ 0x3C
    variants = [with_user(base, n=24), with_user(base, depth=3), with_user(base, poly=poly)]
    assert all(variant.snap != base.snap for variant in variants)

    async def send_copy(profile, tag, copy, last_copy):
        env.set_profile(index, profile)
        taken = len(env.accepted) + profile.depth * profile.n
        env.send(frame_beats(env.rng, profile, profile.depth * profile.n, tag=tag, copy=copy,
                             last_copy=last_copy, profile_index=index))
        await wait_until(env, lambda: len(env.accepted) >= taken)

    for tag, variant in enumerate(variants, start=0x40):
        await send_copy(base, tag, 0, 0)
        await send_copy(variant, tag, 1, 1)
        await send_copy(Profile(base.n, base.k, base.depth, base.snap), tag, 2, 1)
    env.ready_prob = 0.6
    words = await env.finish()
    assert env.events["copy_profile_mismatch"] == len(variants)
    assert len(words) == len(variants) * base.depth
    copies = {(word.hdr >> HDR_COPIES_LSB) & 3 for word in words}
    assert copies == {1}, f"copy counts {copies}, want copies 0 and 2 added"


@cocotb.test()
async def test_released_table_holds_sixteen(dut):
    """A copy 0 is late while its tag is among the last 16 released, then opens again."""
    env = Env(dut, 104)
    await env.start()
    profile = env.add_profile(6, 6, 4, 1)
    for tag in range(17):
        env.send(copies_of(env, profile, 6, tag, 2))
    env.send(frame_beats(env.rng, profile, 6, tag=1, copy=0, last_copy=0, profile_index=6))
    env.send(frame_beats(env.rng, profile, 6, tag=0, copy=0, last_copy=0, profile_index=6))
    env.send(frame_beats(env.rng, profile, 6, tag=0, copy=1, last_copy=1, profile_index=6))
    await env.finish()
    assert env.events["copy_late"] == 1


@cocotb.test()
async def test_eviction_replay_under_backpressure(dut):
    """A fifth copy 0 evicts the oldest slot and fills it behind the replay's reads."""
    env = Env(dut, 105)
    await env.start()
    profile = env.add_profile(7, 255, 223, 8)
    full = profile.depth * profile.n
    for tag in range(5):
        env.send(frame_beats(env.rng, profile, full, tag=tag, copy=0, last_copy=0,
                             profile_index=7))
    env.send(copies_of(env, profile, 7, 90, 1))
    for tag in (1, 4):
        env.send(frame_beats(env.rng, profile, full, tag=tag, copy=1, last_copy=1,
                             profile_index=7))
    env.send(frame_beats(env.rng, profile, full, tag=0, copy=1, last_copy=1, profile_index=7))
    env.ready_prob = 0.25
    behind = []

    async def watch():
        combine = dut.u_combine
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(combine.ram_write.value) & int(combine.drain_pending_q.value):
                behind.append(int(combine.replay_done_words.value))

    watcher = cocotb.start_soon(watch())
    await env.finish(limit=400000)
    watcher.cancel()
    assert env.events["slot_evicted"] == 1
    assert env.events["copy_late"] == 1
    assert behind, "no write into the evicted slot while its replay was pending"


@cocotb.test()
async def test_deferred_release_behind_replay(dut):
    """Releases judged while a replay waits go through slots and replay behind it, in order."""
    env = Env(dut, 114)
    await env.start()
    profile = env.add_profile(11, 60, 50, 4)
    full = profile.depth * profile.n
    env.comb_timeout = 1000
    watcher = follow_timeouts(env)
    modes = []

    async def watch_modes():
        combine = dut.u_combine
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(combine.judge.value):
                modes.append(int(combine.judge_mode.value))

    mode_watcher = cocotb.start_soon(watch_modes())
    env.ready_prob = 0.0
    env.send(frame_beats(env.rng, profile, full, tag=1, copy=0, last_copy=0, profile_index=11))
    await wait_until(env, lambda: env.events["slot_timeout"] == 1, limit=3000)
    env.send(copies_of(env, profile, 11, 2, 2))
    env.send(copies_of(env, profile, 11, 6, 1))
    await wait_until(env, lambda: not env.queue and env.current is None, limit=3000)
    await env.wait_cycles(500)
    assert not env.words
    env.ready_prob = 0.6
    await env.finish()
    watcher.cancel()
    mode_watcher.cancel()
    order = [(w.hdr >> HDR_TAG_LSB) & 0xFFFF for w in env.words[::profile.depth]]
    assert order == [1, 2, 6], f"release order {order}"
    assert modes == [2, 2, 5, 6], f"judged modes {modes}"


async def random_copies(dut, seed, timeout=0, flush=False):
    env = Env(dut, seed)
    await env.start()
    rng = env.rng
    env.comb_timeout = timeout
    watcher = follow_timeouts(env)
    # Profile 14 has profile 12's code under another index, for mismatches
    profiles = [(12, env.add_profile(12, 31, 25, 3)), (13, env.add_profile(13, 40, 34, 2)),
                (14, env.add_profile(14, 31, 25, 3))]
    active = list(range(6))
    fresh = 6
    next_copy = {}
    # 100 frames in CI, 200 in make regress
    for _ in range(scaled(200, 100)):
        slot = rng.randrange(len(active))
        tag = active[slot]
        copy = next_copy.get(tag, 0)
        roll = rng.random()
        if roll < 0.06:
            copy = max(copy - 1, 0)
        elif roll < 0.12:
            copy = rng.randrange(4)
        elif roll < 0.16:
            tag, copy = rng.randrange(fresh), 0
        last_copy = int(rng.random() < 0.3)
        index, profile = profiles[0] if tag % 2 else profiles[1]
        if rng.random() < 0.1:
            index, profile = profiles[2]
        full = profile.depth * profile.n
        length = full if rng.random() < 0.8 else rng.randint(1, full - 1)
        env.send(frame_beats(rng, profile, length, tag=tag, copy=copy, last_copy=last_copy,
                             profile_index=index))
        next_copy[tag] = max(next_copy.get(tag, 0), copy + 1)
        if last_copy or copy >= 3:
            active[slot] = fresh
            fresh += 1
    env.ready_prob = 0.5
    env.valid_prob = 0.9
    if timeout or flush:
        await wait_until(env, lambda: not env.queue and env.current is None, limit=400000)
        await env.wait_cycles(3 * timeout + 3000)
    if flush:
        assert int(dut.u_combine.desc_head_valid.value) == 0
        env.flush = True
        env.flush_drain = 1
    await env.finish(limit=400000)
    watcher.cancel()
    if flush:
        assert int(dut.combine_idle.value) == 1
    names = ("copy_late", "copy_duplicate", "copy_profile_mismatch", "slot_evicted",
             "slot_timeout")
    dut._log.info("random copies: %d words, %s", len(env.words),
                  {name: env.events[name] for name in names})
    return env


@cocotb.test()
async def test_random_copies(dut):
    """Interleaved tags with random copy numbers, lengths, profiles and backpressure.

    A flush at the end releases the slots still resident.
    """
    env = await random_copies(dut, 115, flush=True)
    for name in ("copy_late", "copy_duplicate", "copy_profile_mismatch", "slot_evicted"):
        assert env.events[name] > 0, f"no {name} in the random stream"


@cocotb.test()
async def test_random_copies_with_timeouts(dut):
    """As above with a residency limit shorter than some tags take, against the same reference."""
    env = await random_copies(dut, 116, timeout=1500)
    for name in ("copy_late", "slot_evicted", "slot_timeout"):
        assert env.events[name] > 0, f"no {name} in the random stream"


@cocotb.test()
async def test_timeout_release(dut):
    """A slot left alone times out, its late copy is dropped, and a later tag still combines."""
    env = Env(dut, 106)
    await env.start()
    profile = env.add_profile(8, 31, 27, 2)
    env.comb_timeout = 400
    env.send(frame_beats(env.rng, profile, 62, tag=3, copy=0, last_copy=0, profile_index=8))
    await wait_until(env, lambda: env.events["slot_timeout"] == 1, limit=2000)
    env.send(frame_beats(env.rng, profile, 62, tag=3, copy=1, last_copy=1, profile_index=8))
    env.send(copies_of(env, profile, 8, 4, 3))
    env.timeouts = {1: [3]}
    await env.finish()
    assert env.events["copy_late"] == 1


@cocotb.test()
async def test_flush_drain(dut):
    """Under flush_drain every resident slot is released in opening order, uncounted."""
    env = Env(dut, 107)
    await env.start()
    profile = env.add_profile(9, 50, 40, 3)
    for tag in (9, 4, 7):
        env.send(frame_beats(env.rng, profile, 150, tag=tag, copy=0, last_copy=0,
                             profile_index=9))
    env.send(frame_beats(env.rng, profile, 150, tag=4, copy=1, last_copy=0, profile_index=9))
    await wait_until(env, lambda: not env.queue and env.current is None)
    await env.wait_cycles(400)
    assert not env.words and not int(dut.combine_idle.value)
    env.flush = True
    env.flush_drain = 1
    words = await env.finish()
    assert [(w.hdr >> HDR_TAG_LSB) & 0xFFFF for w in words[::3]] == [9, 4, 7]
    assert [(w.hdr >> HDR_COPIES_LSB) & 3 for w in words[::3]] == [0, 1, 0]
    assert env.events["slot_evicted"] == 0 and env.events["slot_timeout"] == 0
    assert int(dut.combine_idle.value) == 1


@cocotb.test()
async def test_slot_parity_both_readers(dut):
    """Errors that the stream and replay readers meet in the same cycle count one each."""
    env = Env(dut, 112)
    await env.start()
    follow_timeouts(env)
    profile = env.add_profile(10, 25, 19, 3)
    full = profile.depth * profile.n
    pair_words = (full + 1) // 2
    for tag in (1, 2):
        env.send(frame_beats(env.rng, profile, full, tag=tag, copy=0, last_copy=0,
                             profile_index=10))
    await wait_until(env, lambda: not env.queue and env.current is None)
    await env.wait_cycles(200)
    # Tag 1 sits in slot 0 and tag 2 in slot 1. Every pair word of both fails parity.
    for slot in (0, 1):
        for word in range(pair_words):
            ram, row = slot_ram(dut, slot, 2 * word)
            ram.mem[row].value = int(ram.mem[row].value) ^ (1 << SLOT_PARITY_BIT)

    # Copy 1 of tag 2 reads slot 1 while the timeout replay of tag 1 reads slot 0
    combine = dut.u_combine
    both = []

    async def watch():
        judged = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            judged += int(combine.judge.value)
            if judged and not env.comb_timeout:
                env.comb_timeout = 1
            if int(dut.comb_parity_errors.value) == 2:
                both.append(env.cycle)

    watcher = cocotb.start_soon(watch())
    env.send(frame_beats(env.rng, profile, full, tag=2, copy=1, last_copy=0, profile_index=10))
    await wait_until(env, lambda: env.events["slot_timeout"] == 2, limit=5000)
    words, stats, _ = reference(env.accepted_preview(), env.combiner())
    await env.drain(len(words), 0)
    watcher.cancel()
    words, stats, _ = reference(env.accepted, env.combiner())
    poison = {(w, i): (1, words[w].llrs[i]) for w in range(len(words))
              for i in range(profile.n)}
    # Each failed pair word is read once more, and both reads count
    env.check(words, stats, poison, comb_parity_errors=2 * 2 * pair_words)
    assert both, "the two readers never met errors in the same cycle"
    dut._log.info(f"{len(both)} cycles with an error from each reader")


async def slot_parity_case(dut, seed, persistent):
    env = Env(dut, seed)
    await env.start()
    profile = env.add_profile(10, 25, 19, 3)
    full = profile.depth * profile.n
    env.send(frame_beats(env.rng, profile, full, tag=1, copy=0, last_copy=0, profile_index=10))
    await wait_until(env, lambda: not env.queue and env.current is None)
    await env.wait_cycles(200)
    # Read-out symbols 30 and 31 (codeword 1, symbols 5 and 6) share pair word 15 of slot 0
    ram, row = slot_ram(dut, 0, 31)
    stored = int(ram.mem[row].value)
    ram.mem[row].value = stored ^ (1 << SLOT_PARITY_BIT)
    env.send(frame_beats(env.rng, profile, full, tag=1, copy=1, last_copy=1, profile_index=10))
    reads = 0
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(ram.read_enable.value) and int(ram.address.value) == row:
            reads += 1
            if not persistent:
                await FallingEdge(dut.clk)
                ram.mem[row].value = stored
            break
    if not persistent:
        await env.finish(comb_parity_errors=1)
        return
    words, stats, _ = reference(env.accepted_preview(), env.combiner())
    await env.drain(len(words), 0)
    words, stats, _ = reference(env.accepted, env.combiner())
    poison = {(1, i): (1, words[1].llrs[i]) for i in (5, 6)}
    env.check(words, stats, poison, comb_parity_errors=2)


@cocotb.test()
async def test_slot_parity_reread_recovers(dut):
    """A slot parity error that does not repeat is cured by the second read."""
    await slot_parity_case(dut, 108, persistent=False)


@cocotb.test()
async def test_slot_parity_poison(dut):
    """A slot parity error on both reads poisons both symbols of the pair word."""
    await slot_parity_case(dut, 109, persistent=True)


async def rate_case(dut, seed, counts, prefill=0, filler=False, timeout=0):
    """Copies of RS(255,223) depth 8 back to back, a single copy after every tag.

    prefill copies 0 open slots ahead of the traffic, and filler puts another
    never-completed copy 0 ahead of each tag, so that four slots stay taken.
    """
    env = Env(dut, seed)
    await env.start()
    profile = env.add_profile(0, 255, 223, 8)
    env.comb_timeout = timeout
    watcher = follow_timeouts(env)

    def stale(tag):
        env.send(frame_beats(env.rng, profile, 2040, tag=tag, copy=0, last_copy=0,
                             profile_index=0))

    for opened in range(prefill):
        stale(500 + opened)
    for tag, count in enumerate(counts):
        if filler:
            stale(600 + tag)
        env.send(copies_of(env, profile, 0, tag, count))
        env.send(copies_of(env, profile, 0, 1000 + tag, 1))
    if timeout:
        # Every timeout has to be known to the reference before it counts words
        await wait_until(env, lambda: not env.queue and env.current is None, limit=600000)
        await env.wait_cycles(3 * timeout)
    await env.finish(limit=600000)
    watcher.cancel()
    fraction = accept_fraction(env)
    dut._log.info("COMBINE_RATE accept fraction %.4f (%d beats in %d cycles, target >= %.2f), "
                  "%d evicted, %d timed out", fraction, len(env.accept_cycles),
                  env.accept_cycles[-1] - env.accept_cycles[0] + 1, RATE_TARGET,
                  env.events["slot_evicted"], env.events["slot_timeout"])
    return env, fraction


@cocotb.test()
async def test_rate_copies_back_to_back(dut):
    """RS(255,223) depth 8, two to four copies per tag with single copies between."""
    env, fraction = await rate_case(dut, 110, (2, 3, 4, 2, 3, 4))
    assert fraction >= RATE_TARGET, f"accept fraction {fraction:.4f} under {RATE_TARGET}"


@cocotb.test()
async def test_rate_with_evictions(dut):
    """As above with four slots kept taken, so that every tag evicts.

    The filler and the copy 0 of the first tag both evict. Each later tag
    finds the slot of the previous tag free for its filler and evicts with
    its copy 0.
    """
    counts = (2, 3, 4, 2)
    env, fraction = await rate_case(dut, 111, counts, prefill=4, filler=True)
    assert env.events["slot_evicted"] == len(counts) + 1
    assert fraction >= RATE_TARGET, f"accept fraction {fraction:.4f} under {RATE_TARGET}"


@cocotb.test()
async def test_rate_with_timeout(dut):
    """As above with one stale slot that times out while the copies stream.

    The frame that each timeout falls before is taken from the store's own
    timing and given to the reference.
    """
    env, fraction = await rate_case(dut, 112, (2, 3, 4, 2), prefill=1, timeout=8000)
    assert env.events["slot_timeout"] == 1
    assert fraction >= RATE_TARGET, f"accept fraction {fraction:.4f} under {RATE_TARGET}"


@cocotb.test()
async def test_rate_with_clustered_timeouts(dut):
    """Four stale slots opened back to back time out one after another.

    Their replays hold word entry for four frame times in a row, so the
    releases judged meanwhile go through slots and replay behind them. Some
    three-copy tags time out as well at this short limit, and their last
    copies are late.
    """
    env, fraction = await rate_case(dut, 113, (2, 3, 2, 3), prefill=4, timeout=3000)
    assert env.events["slot_timeout"] >= 4
    assert fraction >= RATE_TARGET, f"accept fraction {fraction:.4f} under {RATE_TARGET}"


# Tags of a read-out test. Each frame fills a frame buffer bank and the
# eviction test starts with every slot taken, so the buffers are full from the
# second frame on, and a lag that grows by a cycle a frame still clears
# LAG_SPREAD within the six tags of a half at the CI size.
READ_OUT_TAGS = scaled(24, 12)

MODE_NAMES = {0: "drop", 1: "pass", 2: "open", 3: "add", 4: "add_last", 5: "add_defer",
              6: "pass_defer"}
# A steady stream may move a frame's lag by a cycle or two with the phase of
# the slot port, never by a cycle per frame
LAG_SPREAD = 4


def follow_read_out(env):
    """Note the store's judged modes and the cycle it takes each frame's last symbol."""
    dut = env.dut
    combine = dut.u_combine
    env.judged_modes = []
    env.frame_taken = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(combine.judge.value):
                env.judged_modes.append(MODE_NAMES[int(combine.judge_mode.value)])
            if (int(combine.buffer_combine_valid.value) and int(combine.combine_buffer_ready.value)
                    and int(combine.buffer_combine_frame_last.value)):
                env.frame_taken.append(env.cycle)

    return cocotb.start_soon(watch())


def frame_ends(env):
    """(tag, cycle) of the last beat of every frame, in input order."""
    return [(beat.tag, cycle) for (beat, _), cycle in zip(env.accepted, env.accept_cycles)
            if beat.tlast]


def release_ends(env, depth):
    """(tag, cycle of the last symbol) of every release of depth words, in output order."""
    ends = []
    symbols = 0
    for index, word in enumerate(env.words):
        symbols += len(word.llrs)
        if index % depth == depth - 1:
            ends.append(((word.hdr >> HDR_TAG_LSB) & 0xFFFF, env.symbol_cycles[symbols - 1]))
    return ends


def check_read_out(env, depth, kinds):
    """The read-out keeps pace with the input: no stalled input cycle after the
    first frame, the cycles from a frame's last beat to the store's take of its
    last symbol stay within LAG_SPREAD of each other from the second frame on,
    and the cycles to the last symbol of a release do not grow. kinds maps a
    tag to the class of its release, and the release lags of each class are
    compared between the first and the second half of the run, because a
    release that waits behind a replay has a longer lag by design.
    """
    log = env.dut._log
    ends = frame_ends(env)
    first_end = ends[0][1]
    stalls = [cycle for cycle in env.stall_cycles if cycle > first_end]
    taken = [took - end for (_, end), took in zip(ends, env.frame_taken)]
    assert len(env.frame_taken) == len(ends), (
        f"{len(env.frame_taken)} frames taken by the store, {len(ends)} sent")

    # A release's lag counts from the last beat of its tag's last frame before it ended
    out_lags = {}
    for tag, out_end in release_ends(env, depth):
        sent = max(end for frame_tag, end in ends if frame_tag == tag and end < out_end)
        out_lags.setdefault(kinds(tag), []).append(out_end - sent)

    def halves(lags):
        half = len(lags) // 2
        return max(lags[1:half + 1]), max(lags[half:])

    early, late = halves(taken)
    log.info("READ_OUT %d frames, %d stalled input cycles after the first frame, take lag "
             "%d to %d (first half max %d, second half max %d)", len(ends), len(stalls),
             min(taken[1:]), max(taken[1:]), early, late)
    grown = {}
    for kind, lags in sorted(out_lags.items()):
        early_out, late_out = halves(lags)
        log.info("READ_OUT %s: %d releases, last symbol %d to %d cycles after the last beat "
                 "(first half max %d, second half max %d)", kind, len(lags), min(lags),
                 max(lags), early_out, late_out)
        if late_out > early_out + LAG_SPREAD:
            grown[kind] = (early_out, late_out)
    counts = {mode: env.judged_modes.count(mode) for mode in MODE_NAMES.values()}
    log.info("READ_OUT judged modes %s", counts)
    assert not stalls, (f"{len(stalls)} stalled input cycles after the first frame, the first "
                        f"at cycle {stalls[0]}")
    assert max(taken[1:]) - min(taken[1:]) <= LAG_SPREAD, (
        f"take lag moved from {min(taken[1:])} to {max(taken[1:])} cycles over the run")
    assert not grown, f"release lags grew between the halves of the run: {grown}"
    return counts


async def read_out_case(dut, seed, counts, filler=False, prefill=0, timeout=0):
    """Tags of RS(255,223) depth 8 back to back at one beat per cycle, word entry always ready.

    counts gives the copies of each tag in turn. filler puts a never-completed
    copy 0 ahead of each tag and a single copy after it.
    """
    env = Env(dut, seed)
    await env.start()
    profile = env.add_profile(0, 255, 223, 8)
    env.comb_timeout = timeout
    timeouts = follow_timeouts(env)
    read_out = follow_read_out(env)
    for opened in range(prefill):
        env.send(frame_beats(env.rng, profile, 2040, tag=500 + opened, copy=0, last_copy=0,
                             profile_index=0))
    for tag, count in enumerate(counts):
        if filler:
            env.send(frame_beats(env.rng, profile, 2040, tag=600 + tag, copy=0, last_copy=0,
                                 profile_index=0))
        env.send(copies_of(env, profile, 0, tag, count))
        if filler:
            env.send(copies_of(env, profile, 0, 1000 + tag, 1))
    if timeout:
        await wait_until(env, lambda: not env.queue and env.current is None, limit=1000000)
        await env.wait_cycles(3 * timeout)
    await env.finish(limit=1000000)
    timeouts.cancel()
    read_out.cancel()

    def kinds(tag):
        return "combined" if tag < 500 else ("single" if tag >= 1000 else "replayed")

    return env, check_read_out(env, profile.depth, kinds)


@cocotb.test()
async def test_read_out_two_copies(dut):
    """Tags of two copies back to back: the read-out does not fall behind."""
    await read_out_case(dut, 120, [2] * READ_OUT_TAGS)


@cocotb.test()
async def test_read_out_three_copies(dut):
    """Tags of three copies back to back: the read-out does not fall behind."""
    await read_out_case(dut, 121, [3] * READ_OUT_TAGS)


@cocotb.test()
async def test_read_out_four_copies(dut):
    """Tags of four copies back to back: the read-out does not fall behind."""
    await read_out_case(dut, 122, [4] * READ_OUT_TAGS)


@cocotb.test()
async def test_read_out_with_evictions(dut):
    """Tags of two to four copies, each behind a stale copy 0 and ahead of a single copy.

    Four stale slots are opened first, so that every tag's copy 0 evicts the
    oldest slot and its replay runs while the copies stream.
    """
    env, modes = await read_out_case(dut, 123, [2, 3, 4] * (READ_OUT_TAGS // 3), filler=True, prefill=4)
    assert env.events["slot_evicted"] >= READ_OUT_TAGS, f"{env.events['slot_evicted']} evictions"
    assert modes["add_last"] >= READ_OUT_TAGS and modes["pass"] >= READ_OUT_TAGS


@cocotb.test()
async def test_read_out_with_timeouts(dut):
    """Tags as above, each stale copy 0 timing out about two frames after it opened.

    The timeout replays hold word entry while later releases are judged, so
    some of those go through slots as deferred adds and passes.
    """
    env, modes = await read_out_case(dut, 124, [2, 3, 2] * (READ_OUT_TAGS // 3), filler=True, timeout=4500)
    # every stale copy 0 but the last few times out
    assert env.events["slot_timeout"] >= READ_OUT_TAGS - 4, f"{env.events['slot_timeout']} timeouts"
    assert modes["add_defer"] + modes["pass_defer"] > 0, f"no deferred release in {modes}"
