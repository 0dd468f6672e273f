"""Ingest, deinterleaver and combining store against the Python reference."""

import cocotb
from cocotb.triggers import FallingEdge, Timer
from cocotb.types import LogicArray

from ingest_env import (HDR_INCOMPLETE_LSB, HDR_LOW_W, PROF_COMPILING, PROF_INVALID, PROF_VALID,
                        Beat, Env, Profile, frame_beats, make_snap, random_llrs)
from sizes import scaled

RAM_WORDS = 512  # words per sub-bank at the default four sub-banks


def stray_beats(env, count, tlast_at=None, profile_index=0):
    beats = [Beat(random_llrs(env.rng), profile=profile_index) for _ in range(count)]
    if tlast_at is not None:
        beats[tlast_at].tlast = 1
    return beats


def frame_ends(env):
    """Accept cycles of the tlast beats, in order."""
    return [cycle for (beat, _), cycle in zip(env.accepted, env.accept_cycles) if beat.tlast]


def ram_of(dut, bank, address):
    return dut.u_deinterleave.g_bank[bank].g_sub[address // RAM_WORDS].u_ram, address % RAM_WORDS


@cocotb.test()
async def test_depth_sweep(dut):
    """Read-out order for depth 1 to 8, two code lengths each, shortened codes included."""
    env = Env(dut, 11)
    await env.start()
    lengths = {1: (255, 3), 2: (4, 100), 3: (17, 64), 4: (9, 200), 5: (3, 41), 6: (6, 13),
               7: (255, 5), 8: (255, 30)}
    index = 0
    for depth, pair in lengths.items():
        for n in pair:
            profile = env.add_profile(index, n, n - 2, depth)
            env.send(frame_beats(env.rng, profile, depth * n, tag=index, profile_index=index))
            index += 1
    env.valid_prob = 0.9
    await env.finish()


@cocotb.test()
async def test_full_rate_255_223_depth8(dut):
    """Back-to-back RS(255,223) depth-8 frames: tready never drops and the read-out is gapless."""
    env = Env(dut, 12)
    await env.start()
    frames = 6
    profile = env.add_profile(2, 255, 223, 8)
    for tag in range(frames):
        env.send(frame_beats(env.rng, profile, 8 * 255, tag=tag, profile_index=2))
    await env.finish()

    ends = frame_ends(env)
    first_accept = env.accept_cycles[0]
    stalls_after_first = [cycle for cycle in env.stall_cycles if cycle > ends[0]]
    offered = env.accept_cycles[-1] - ends[0]
    ratio = (offered - len(stalls_after_first)) / offered
    dut._log.info(f"tready ratio after the first frame: {ratio:.4f} "
                  f"({len(stalls_after_first)} stall cycles in {offered}), "
                  f"stalls in the first frame: {len(env.stall_cycles)}")
    assert not env.stall_cycles, f"tready low with tvalid high in cycles {env.stall_cycles[:10]}"
    assert env.accept_cycles == list(range(first_accept, first_accept + frames * 2040))

    symbols = env.symbol_cycles
    assert len(symbols) == frames * 2040
    gaps = [b - a for a, b in zip(symbols, symbols[1:]) if b - a != 1]
    assert not gaps, f"{len(gaps)} gaps in the read-out"
    latency = env.first_cycles[0] - ends[0]
    dut._log.info(f"latency from the last beat to the first symbol: {latency} cycles")
    assert latency <= 8, f"latency {latency}"


@cocotb.test()
async def test_random_backpressure(dut):
    """Mixed codes and lengths with random tvalid gaps and random downstream ready."""
    env = Env(dut, 13)
    await env.start()
    codes = [(255, 223, 8), (31, 25, 3), (3, 1, 1), (60, 50, 5), (255, 239, 2)]
    profiles = [env.add_profile(i, *code) for i, code in enumerate(codes)]
    for tag in range(14):
        index = env.rng.randrange(len(profiles))
        profile = profiles[index]
        full = profile.depth * profile.n
        length = full if env.rng.random() < 0.7 else env.rng.randint(1, full - 1)
        env.send(frame_beats(env.rng, profile, length, tag=tag, profile_index=index))
    env.valid_prob = 0.7
    env.ready_prob = 0.5
    await env.finish()


@cocotb.test()
async def test_early_tlast(dut):
    """Short frames: zeros in the missing positions and the incomplete flag per codeword."""
    env = Env(dut, 14)
    await env.start()
    big = env.add_profile(0, 255, 223, 8)
    small = env.add_profile(1, 37, 31, 3)
    one = env.add_profile(2, 3, 1, 1)
    lengths = [
        (big, 0, 1),                      # SOF with tlast
        (big, 0, 8 * 254 + 1),            # codeword 0 complete only
        (big, 0, 8 * 254 + 5),            # codewords 0 to 4 complete
        (big, 0, 8 * 254),                # none complete
        (big, 0, 1000),
        (small, 1, 3 * 36 + 2),           # codewords 0 and 1 complete
        (small, 1, 2),
        (one, 2, 2),
        (one, 2, 1),
    ]
    for tag, (profile, index, length) in enumerate(lengths):
        env.send(frame_beats(env.rng, profile, length, tag=tag, profile_index=index))
    words = await env.finish()
    flags = [(w.hdr >> HDR_INCOMPLETE_LSB) & 1 for w in words[8:16]]
    assert flags == [0, 1, 1, 1, 1, 1, 1, 1], f"incomplete flags of the second frame {flags}"
    assert env.events["frame_short"] == len(lengths)


@cocotb.test()
async def test_missing_tlast(dut):
    """Long frames close at D x n and drop beats up to the next tlast or SOF."""
    env = Env(dut, 15)
    await env.start()
    profile = env.add_profile(4, 20, 16, 4)
    full = 80
    # Long, then extra beats up to a tlast
    env.send(frame_beats(env.rng, profile, full, tag=1, profile_index=4, tlast=False))
    env.send(stray_beats(env, 7, tlast_at=6, profile_index=4))
    # Long with no extra beat, the next SOF right after
    env.send(frame_beats(env.rng, profile, full, tag=2, profile_index=4, tlast=False))
    # Long, then extra beats without tlast ended by an SOF
    env.send(frame_beats(env.rng, profile, full, tag=3, profile_index=4, tlast=False))
    env.send(stray_beats(env, 5, profile_index=4))
    env.send(frame_beats(env.rng, profile, full, tag=4, profile_index=4))
    # Beats after a tlast are outside any frame
    env.send(stray_beats(env, 3, profile_index=4))
    await env.finish()
    assert env.events["frame_long"] == 3
    assert env.events["beat_dropped"] == 7 + 5 + 3


@cocotb.test()
async def test_sof_inside_frame(dut):
    """An SOF inside an open frame closes it short and opens the next frame."""
    env = Env(dut, 16)
    await env.start()
    profile = env.add_profile(5, 255, 223, 8)
    other = env.add_profile(6, 15, 11, 2)
    env.send(frame_beats(env.rng, profile, 700, tag=1, profile_index=5, tlast=False))
    env.send(frame_beats(env.rng, other, 20, tag=2, profile_index=6, tlast=False))
    env.send(frame_beats(env.rng, other, 12, tag=3, profile_index=6, tlast=False))
    env.send(frame_beats(env.rng, profile, 2040, tag=4, profile_index=5))
    await env.finish()
    assert env.events["frame_short"] == 3
    assert env.events["frame_long"] == 0


@cocotb.test()
async def test_beats_outside_frame(dut):
    """Beats without SOF while no frame is open are dropped and counted."""
    env = Env(dut, 17)
    await env.start()
    profile = env.add_profile(7, 10, 8, 2)
    env.send(stray_beats(env, 4, tlast_at=2, profile_index=7))
    env.send(frame_beats(env.rng, profile, 20, tag=1, profile_index=7))
    env.send(stray_beats(env, 6, tlast_at=5, profile_index=7))
    env.send(frame_beats(env.rng, profile, 20, tag=2, profile_index=7))
    env.send(stray_beats(env, 2, profile_index=7))
    await env.finish()
    assert env.events["beat_dropped"] == 12
    assert int(dut.input_idle.value) == 1


@cocotb.test()
async def test_invalid_profile(dut):
    """Frames of an invalid profile are dropped whole, counted and raise DROP."""
    env = Env(dut, 18)
    await env.start()
    good = env.add_profile(8, 12, 8, 3)
    bad = env.add_profile(9, 12, 8, 3, state=PROF_INVALID)
    env.send(frame_beats(env.rng, bad, 36, tag=1, profile_index=9))
    env.send(frame_beats(env.rng, good, 36, tag=2, profile_index=8))
    env.send(frame_beats(env.rng, bad, 1, tag=3, profile_index=9))
    env.send(frame_beats(env.rng, bad, 10, tag=4, profile_index=9, tlast=False))
    env.send(frame_beats(env.rng, good, 36, tag=5, profile_index=8))
    # Invalid frame without tlast, its later beats are part of it until tlast
    env.send(frame_beats(env.rng, bad, 5, tag=6, profile_index=9, tlast=False))
    env.send(stray_beats(env, 4, tlast_at=3, profile_index=9))
    env.send(stray_beats(env, 2, profile_index=9))
    await env.finish()
    assert env.events["frame_invalid_profile"] == 4
    assert env.events["drop_event"] == 4
    assert env.events["beat_dropped"] == 2
    assert len(env.words) == 6


@cocotb.test()
async def test_compiling_profile_waits(dut):
    """A compiling profile holds its SOF beat; the frame then follows the new state."""
    env = Env(dut, 19)
    await env.start()
    old = env.add_profile(10, 40, 30, 2, state=PROF_COMPILING)
    env.add_profile(11, 40, 30, 2, state=PROF_COMPILING)
    env.send(frame_beats(env.rng, old, 80, tag=1, profile_index=10))
    await env.wait_cycles(60)
    assert not env.accepted, "SOF of a compiling profile was taken"
    assert len(env.stall_cycles) >= 55
    assert int(dut.input_idle.value) == 1
    new = Profile(64, 60, 4, make_snap(env.rng, 10, 64, 60, 4), PROF_VALID)
    env.set_profile(10, new)
    await env.wait_cycles(4)
    assert env.accepted and env.accepted[0][1] is new
    # The same hold inside an open frame, ending in an invalid profile
    env.send(frame_beats(env.rng, new, 100, tag=2, profile_index=10, tlast=False))
    env.send(frame_beats(env.rng, new, 10, tag=3, profile_index=11))
    await env.wait_cycles(200)
    accepted = len(env.accepted)
    assert accepted == 80 + 100
    assert int(dut.input_idle.value) == 0
    env.set_profile(11, Profile(40, 30, 2, env.table[11].snap, PROF_INVALID))
    await env.finish()
    words = env.words
    assert words[0].hdr >> HDR_LOW_W == new.snap
    assert len(words) == 4 + 4
    assert env.events["frame_invalid_profile"] == 1


@cocotb.test()
async def test_snapshot_kept(dut):
    """A profile rewrite after SOF does not change the frame already accepted."""
    env = Env(dut, 20)
    await env.start()
    first = env.add_profile(12, 50, 40, 4)
    env.send(frame_beats(env.rng, first, 200, tag=1, profile_index=12))
    while len(env.accepted) < 20:
        await FallingEdge(dut.clk)
    second = env.add_profile(12, 50, 40, 4)
    env.send(frame_beats(env.rng, second, 200, tag=2, profile_index=12))
    await env.finish()
    assert all(w.hdr >> HDR_LOW_W == first.snap for w in env.words[:4])
    assert all(w.hdr >> HDR_LOW_W == second.snap for w in env.words[4:])
    assert first.snap != second.snap


def idle_values(env):
    """tuser, tdata and tlast of the beats an idle source may leave on the bus."""
    values = []
    for profile in range(16):
        for sof in (0, 1):
            tuser = (env.rng.getrandbits(19) | (profile << 19) | (sof << 23)
                     | (env.rng.getrandbits(1) << 24))
            values.append((tuser, env.rng.getrandbits(48), profile & 1))
    values.append((0, 0, 0))
    values.append(((1 << 25) - 1, (1 << 48) - 1, 1))
    values.append((LogicArray("X" * 25), LogicArray("X" * 48), LogicArray("X")))
    values.append((LogicArray("1" + "X" * 24), LogicArray("Z" * 48), LogicArray("X")))
    return values


async def idle_ready(env):
    """The ready seen for every idle value, driven in turn in one low clock phase."""
    dut = env.dut
    await FallingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert int(dut.s_axis_soft_tvalid.value) == 0, "a beat is on offer"
    seen = set()
    for tuser, tdata, tlast in idle_values(env):
        dut.s_axis_soft_tuser.value = tuser
        dut.s_axis_soft_tdata.value = tdata
        dut.s_axis_soft_tlast.value = tlast
        await Timer(60, unit="ps")
        seen.add(str(dut.s_axis_soft_tready.value))
    # Both simulators take X on an input as 0 here, so the X rows repeat defined values
    if "x" not in str(dut.s_axis_soft_tuser.value).lower():
        env.x_resolved = True
    assert len(seen) == 1 and seen <= {"0", "1"}, f"tready took {sorted(seen)} with tvalid low"
    return int(seen.pop())


@cocotb.test()
async def test_idle_ready_ignores_beat_fields(dut):
    """With tvalid low, tready stays put while tuser, tdata and tlast change or are X, in the
    idle, open, discarding and overrun states and with the frame buffer full."""
    env = Env(dut, 23)
    await env.start()
    valid = env.add_profile(2, 30, 24, 2)
    env.add_profile(1, 30, 24, 2, state=PROF_COMPILING)
    env.add_profile(3, 30, 24, 2, state=PROF_INVALID)
    await env.wait_cycles(2)
    assert await idle_ready(env) == 1, "tready low in the idle state with free banks"

    async def send_and_wait(beats):
        taken = len(env.accepted) + len(beats)
        env.send(beats)
        for _ in range(2000):
            await FallingEdge(dut.clk)
            if len(env.accepted) >= taken:
                return
        raise AssertionError("beats not taken")

    # Open frame, part sent
    beats = frame_beats(env.rng, valid, 60, tag=1, profile_index=2)
    await send_and_wait(beats[:25])
    for _ in range(3):
        assert await idle_ready(env) == 1, "tready low inside an open frame with room"
    await send_and_wait(beats[25:])

    # Discarding a frame of an invalid profile
    invalid = frame_beats(env.rng, valid, 10, tag=2, profile_index=3)
    await send_and_wait(invalid[:4])
    assert await idle_ready(env) == 1, "tready low while discarding"
    await send_and_wait(invalid[4:])

    # Overrun after a frame with no tlast at its end
    await send_and_wait(frame_beats(env.rng, valid, 60, tag=3, profile_index=2, tlast=False)
                        + stray_beats(env, 3))
    assert await idle_ready(env) == 1, "tready low in the overrun state"
    await send_and_wait(stray_beats(env, 2, tlast_at=1))

    # Word entry stopped, so the frames stay in both banks of the frame buffer
    env.ready_prob = 0.0
    await send_and_wait(frame_beats(env.rng, valid, 60, tag=4, profile_index=2))
    await env.wait_cycles(200)
    stopped = [await idle_ready(env) for _ in range(3)]
    assert len(set(stopped)) == 1
    dut._log.info(f"tready with tvalid low and both banks taken: {stopped[0]}")
    env.ready_prob = 1.0
    await env.finish()
    assert len(env.words) == 2 + 2 + 2
    if getattr(env, "x_resolved", False):
        dut._log.info("X driven on the idle inputs was read back as defined bits")


async def parity_case(dut, seed, persistent):
    env = Env(dut, seed)
    await env.start()
    profile = env.add_profile(14, 64, 56, 4)
    env.ready_prob = 0.0
    env.send(frame_beats(env.rng, profile, 256, tag=7, profile_index=14))
    await env.wait_cycles(300)
    assert len(env.accepted) == 256 and not env.words
    # Codeword 2, symbol 10 of the first frame, which sits in bank 0
    address = 10 * 4 + 2
    ram, word_address = ram_of(dut, 0, address)
    stored = int(ram.mem[word_address].value)
    flipped = stored ^ (1 << 9)
    ram.mem[word_address].value = flipped
    env.watch_ram = ram
    env.ready_prob = 1.0
    if not persistent:
        while not any(a == word_address for _, a in env.ram_reads):
            await FallingEdge(dut.clk)
        ram.mem[word_address].value = stored
    await env.finish(poison=_poison(persistent, flipped), parity_errors=2 if persistent else 1)
    reads = [cycle for cycle, a in env.ram_reads if a == word_address]
    assert len(reads) == 2, f"address read in cycles {reads}"
    # The symbol behind the failed one was in stage 1 and had to be held aside
    assert [held for _, held in env.retries] == [1], f"retries {env.retries}"
    return env


def _poison(persistent, flipped):
    if not persistent:
        return {}
    llrs = []
    for b in range(8):
        raw = (flipped >> (6 * b)) & 0x3F
        llrs.append(raw - 64 if raw & 0x20 else raw)
    return {(2, 10): (1, llrs)}


@cocotb.test()
async def test_parity_reread_recovers(dut):
    """A parity error that does not repeat is cured by the second read."""
    await parity_case(dut, 22, persistent=False)


@cocotb.test()
async def test_parity_poison(dut):
    """A parity error on both reads passes the symbol on poisoned."""
    await parity_case(dut, 23, persistent=True)


@cocotb.test()
async def test_in_en_pauses(dut):
    """IN_EN low pauses a frame, which then continues. The flush hold stops the input too, and
    closes the frame at the beats it has, so the rest of it is dropped as beats outside a frame."""
    env = Env(dut, 24)
    await env.start()
    profile = env.add_profile(15, 100, 90, 5)
    env.send(frame_beats(env.rng, profile, 500, tag=1, profile_index=15))
    while len(env.accepted) < 120:
        await FallingEdge(dut.clk)
    for control in ("in_en", "flush_hold"):
        setattr(env, control, 1 - getattr(env, control))
        await env.wait_cycles(2)
        taken = len(env.accepted)
        stalls = len(env.stall_cycles)
        await env.wait_cycles(50)
        assert len(env.accepted) == taken, f"beats taken with {control} toggled"
        assert len(env.stall_cycles) - stalls == 50
        setattr(env, control, 1 - getattr(env, control))
        await env.wait_cycles(40)
    await env.finish()


@cocotb.test()
async def test_random_mix(dut):
    """Random stream of every frame kind, stray beats, copies and backpressure, with
    the erasure flag on a fifth of the beats and ERASE_EN drawn per profile."""
    env = Env(dut, 25)
    await env.start()
    codes = [(255, 223, 8), (31, 25, 3), (3, 1, 1), (12, 4, 7), (255, 251, 1), (40, 20, 6)]
    profiles = [env.add_profile(i, *code) for i, code in enumerate(codes)]
    env.add_profile(len(codes), 20, 10, 2, state=PROF_INVALID)
    rng = env.rng
    for tag in range(40):
        index = rng.randrange(len(codes) + 1)
        profile = env.table[index]
        full = profile.depth * profile.n
        kind = rng.choice(["normal", "normal", "short", "long", "interrupted", "stray"])
        copy, last_copy = (0, 1) if rng.random() < 0.8 else (rng.randrange(4), rng.randrange(2))
        if kind == "normal":
            beats = frame_beats(rng, profile, full, tag, copy, last_copy, index)
        elif kind == "short":
            beats = frame_beats(rng, profile, rng.randint(1, full - 1), tag, copy, last_copy, index)
        elif kind == "long":
            beats = frame_beats(rng, profile, full, tag, copy, last_copy, index, tlast=False)
            extra = rng.randint(0, 5)
            beats += stray_beats(env, extra, tlast_at=extra - 1 if extra else None)
        elif kind == "interrupted":
            beats = frame_beats(rng, profile, rng.randint(1, full), tag, copy, last_copy, index,
                                tlast=False)
        else:
            beats = stray_beats(env, rng.randint(1, 4))
        for beat in beats:
            beat.erase = int(rng.random() < 0.2)
        env.send(beats)
    env.send(frame_beats(rng, profiles[0], 8 * 255, 99, 0, 1, 0))
    env.valid_prob = 0.8
    env.ready_prob = 0.7
    await env.finish()


@cocotb.test()
async def test_tiny_code_rates(dut):
    """Measured input rate for small frames with downstream always ready."""
    env = Env(dut, 26)
    await env.start()
    codes = [(3, 1, 1), (4, 2, 2), (16, 8, 1), (64, 56, 1), (255, 223, 1), (64, 56, 8),
             (255, 223, 4)]
    frames = 8
    spans = []
    for index, (n, k, depth) in enumerate(codes):
        profile = env.add_profile(index, n, k, depth)
        for tag in range(frames):
            env.send(frame_beats(env.rng, profile, n * depth, tag=tag, profile_index=index))
        spans.append((n, k, depth, n * depth * frames))
    await env.finish()
    position = 0
    for n, k, depth, beats in spans:
        cycles = env.accept_cycles[position:position + beats]
        rate = beats / (cycles[-1] - cycles[0] + 1)
        dut._log.info(f"RS({n},{k}) depth {depth}: {beats} beats in {cycles[-1] - cycles[0] + 1} "
                      f"cycles, tready ratio {rate:.3f}")
        position += beats


@cocotb.test()
async def test_flush_closes_frames(dut):
    """Flushes at random points of a random stream: an open frame closes at the beats received, with
    the length-error flag and without a FRAMES_SHORT count, a dropped invalid frame ends, nothing is
    taken while held, and the buffer and combining unit report idle once drained."""
    env = Env(dut, 26)
    await env.start()
    codes = [(255, 223, 8), (31, 25, 3), (12, 4, 7), (40, 20, 6)]
    profiles = [env.add_profile(i, *code) for i, code in enumerate(codes)]
    env.add_profile(len(codes), 20, 10, 2, state=PROF_INVALID)
    rng = env.rng
    # 12 frames in CI, 30 in make regress
    for tag in range(scaled(30, 12)):
        index = rng.randrange(len(codes) + 1)
        profile = profiles[index] if index < len(codes) else env.table[index]
        full = profile.depth * profile.n
        env.send(frame_beats(rng, profile, full, tag=tag, profile_index=index))
    idle_seen = 0
    while env.queue or env.current is not None:
        await env.wait_cycles(rng.randint(20, 600))
        env.flush_hold = 1
        await env.wait_cycles(2)
        taken = len(env.accepted)
        for _ in range(30000):
            await FallingEdge(dut.clk)
            if int(dut.buffer_idle.value) and int(dut.combine_idle.value) and int(dut.input_idle.value):
                idle_seen += 1
                break
        assert len(env.accepted) == taken, "beats taken during a flush hold"
        env.flush_hold = 0
    await env.finish()
    assert env.flushes >= 3, f"only {env.flushes} flushes"
    assert idle_seen == env.flushes, f"idle reported in {idle_seen} of {env.flushes} flushes"


def flag(beats, indices):
    for index in indices:
        beats[index].erase = 1
    return beats


@cocotb.test()
async def test_erase_flag(dut):
    """ERASE zeroes the stored LLRs only on an ERASE_EN snapshot, on SOF and tlast
    beats too, and has no effect on dropped beats or frames."""
    env = Env(dut, 31)
    await env.start()
    rng = env.rng
    on = env.add_profile(0, 30, 24, 3, erase_en=1)
    off = env.add_profile(1, 30, 24, 3, erase_en=0)
    one = env.add_profile(2, 5, 3, 1, erase_en=1)
    env.add_profile(3, 30, 24, 3, state=PROF_INVALID, erase_en=1)
    full = 90

    # SOF, tlast and a run inside the frame, on both profiles
    for tag, (profile, index) in enumerate(((on, 0), (off, 1))):
        beats = frame_beats(rng, profile, full, tag=tag, profile_index=index)
        env.send(flag(beats, [0, 1, 2, 40, 41, 42, 43, full - 1]))
    # Every beat flagged, and a frame closed short on a flagged beat
    env.send(flag(frame_beats(rng, on, full, tag=2, profile_index=0), range(full)))
    env.send(flag(frame_beats(rng, on, 50, tag=3, profile_index=0), [49]))
    # One-beat and one-column frames
    env.send(flag(frame_beats(rng, one, 1, tag=4, profile_index=2), [0]))
    env.send(flag(frame_beats(rng, one, 5, tag=5, profile_index=2), [0, 4]))
    # Flagged beats that are dropped: stray, after a long frame, in an invalid frame
    env.send(flag(stray_beats(env, 3, tlast_at=2, profile_index=0), range(3)))
    env.send(flag(frame_beats(rng, on, full, tag=6, profile_index=0, tlast=False), [full - 1]))
    env.send(flag(stray_beats(env, 2, tlast_at=1, profile_index=0), range(2)))
    env.send(flag(frame_beats(rng, on, 10, tag=7, profile_index=3), range(10)))
    # An SOF inside an open frame takes the new frame's profile
    env.send(flag(frame_beats(rng, off, 20, tag=8, profile_index=1, tlast=False), [19]))
    env.send(flag(frame_beats(rng, on, full, tag=9, profile_index=0), [0, 1]))
    env.send(flag(frame_beats(rng, on, 20, tag=10, profile_index=0, tlast=False), [19]))
    env.send(flag(frame_beats(rng, off, full, tag=11, profile_index=1), [0, 1]))
    env.valid_prob = 0.8
    words = await env.finish()

    zero = [0] * 8
    first = words[0:3]
    assert [w.llrs[0] for w in first] == [zero] * 3, "flagged SOF beat and its neighbours"
    assert words[3].llrs[0] != zero, "ERASE acted on a profile without ERASE_EN"
    assert all(symbol == zero for w in words[6:9] for symbol in w.llrs)


@cocotb.test()
async def test_erase_snapshot_and_copies(dut):
    """A frame keeps the ERASE_EN it took at SOF when the profile changes under it,
    and a position flagged in one copy only sums to that copy's partner."""
    env = Env(dut, 32)
    await env.start()
    rng = env.rng
    profile = env.add_profile(4, 40, 32, 2, erase_en=1)
    beats = flag(frame_beats(rng, profile, 80, tag=1, profile_index=4), range(0, 80, 3))
    env.send(beats[:10])
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if len(env.accepted) >= 10:
            break
    env.add_profile(4, 40, 32, 2, erase_en=0)
    env.send(beats[10:])
    await env.wait_cycles(200)

    # Copies 0 and 1 of a tag, flagged at different positions
    copy_profile = env.add_profile(5, 40, 32, 2, erase_en=1)
    copy0 = flag(frame_beats(rng, copy_profile, 80, tag=2, copy=0, last_copy=0, profile_index=5),
                 range(0, 40))
    copy1 = flag(frame_beats(rng, copy_profile, 80, tag=2, copy=1, last_copy=1, profile_index=5),
                 range(20, 60))
    env.send(copy0 + copy1)
    words = await env.finish()
    zero = [0] * 8
    assert words[0].llrs[0] == zero and words[1].llrs[1] == zero
    assert words[0].llrs[15] == zero, "a beat after the profile change lost the frame's ERASE_EN"
    combined = words[2:4]
    erased = [i for w in combined for i, symbol in enumerate(w.llrs) if symbol == zero]
    assert erased, "no position flagged in both copies came out zero"


RATE_TARGET = 0.98
SHORT_CODES = [(3, 1, 1), (3, 1, 8), (4, 2, 1), (4, 2, 8), (16, 8, 1), (16, 8, 8), (33, 1, 1),
               (33, 1, 8)]


@cocotb.parametrize(code=SHORT_CODES)
async def test_short_code_rate(dut, code):
    """Single copies of a short code back to back with word entry always
    ready: the input must take a beat in at least 98% of its cycles and the
    words must leave with no gap between them."""
    n, k, depth = code
    env = Env(dut, 27 + n * 10 + depth)
    await env.start()
    profile = env.add_profile(3, n, k, depth)
    beats = n * depth
    frames = scaled(max(40, 4000 // beats), max(24, 720 // beats))
    for tag in range(frames):
        env.send(frame_beats(env.rng, profile, beats, tag=tag, profile_index=3))
    await env.finish()

    cycles = env.accept_cycles
    span = cycles[-1] - cycles[0] + 1
    fraction = len(cycles) / span
    starts = [cycle for (beat, _), cycle in zip(env.accepted, cycles) if beat.sof]
    frame_periods = sorted({b - a for a, b in zip(starts, starts[1:])})
    firsts = env.first_cycles
    word_periods = sorted({b - a for a, b in zip(firsts, firsts[1:])})
    symbols = env.symbol_cycles
    gaps = [b - a - 1 for a, b in zip(symbols, symbols[1:]) if b - a != 1]
    dut._log.info(f"RS({n},{k}) depth {depth}: {len(cycles)} beats in {span} cycles, input "
                  f"fraction {fraction:.4f} (target {RATE_TARGET}), frame period "
                  f"{'/'.join(map(str, frame_periods))} cycles for {beats} beats, word period "
                  f"{'/'.join(map(str, word_periods))} cycles, {sum(gaps)} idle cycles in "
                  f"{len(gaps)} read-out gaps")
    assert fraction >= RATE_TARGET, f"input fraction {fraction:.4f} under {RATE_TARGET}"
    assert not gaps, f"{len(gaps)} gaps in the read-out, {sum(gaps)} idle cycles"


@cocotb.test()
async def test_small_frames_beside_truncated_frames(dut):
    """Small frames written into the sub-banks that a truncated large frame has
    already given up while its missing positions still stream as zeros, and
    into a bank that still holds earlier small frames, with word entry slow, so
    that every sub-bank of both banks holds a closed frame at times."""
    env = Env(dut, 28)
    await env.start()
    large = env.add_profile(0, 255, 223, 8)
    tiny = env.add_profile(1, 3, 1, 1)
    small = env.add_profile(2, 64, 56, 8)
    rng = env.rng
    tag = 0
    for _ in range(scaled(12, 6)):
        env.send(frame_beats(rng, large, rng.randint(1, 600), tag=tag, profile_index=0))
        tag += 1
        for _ in range(rng.randint(4, 12)):
            profile, index = rng.choice(((tiny, 1), (small, 2)))
            length = profile.n * profile.depth
            if rng.random() < 0.2:
                length = rng.randint(1, length)
            env.send(frame_beats(rng, profile, length, tag=tag, profile_index=index))
            tag += 1
    env.ready_prob = 0.6
    await env.finish(limit=400000)


@cocotb.test()
async def test_small_frame_behind_truncated_frame(dut):
    """A truncated RS(255,223) depth-8 frame of 100 beats holds sub-bank 0 of
    its bank and gives the others up at its close. A small frame then goes into
    sub-bank 1 of that bank, and a full frame follows it there while the
    truncated frame still streams zeros. The full frame's writes must wait for
    the small frame's read-out, though the truncated frame's last codeword
    passes sub-bank 1 before that."""
    env = Env(dut, 29)
    await env.start()
    large = env.add_profile(0, 255, 223, 8)
    small = env.add_profile(1, 64, 56, 8)
    rng = env.rng
    plan = [(small, 1, 512), (small, 1, 512), (large, 0, 100), (small, 1, 512), (small, 1, 512),
            (small, 1, 512), (large, 0, 2040)]
    for tag, (profile, index, length) in enumerate(plan):
        env.send(frame_beats(rng, profile, length, tag=tag, profile_index=index))
    await env.finish(limit=100000)
