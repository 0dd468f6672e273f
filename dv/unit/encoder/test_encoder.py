"""Encoder with the register block: codewords against galois and reedsolo, flow control and length rules."""

import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from sizes import scaled
from unit.regs.cbt_ref import (
    IRQ_BITS, PROF_COMPILING, PROF_INVALID, PROF_VALID, REGISTERS, STAT_BASE, STATISTICS,
    apb_manual, gf_field, import_without_rewrite, load_profile, pcode_addr, pcode_value, reset,
    start_bench, state_entry, wait_compile,
)

galois = import_without_rewrite("galois")
reedsolo = import_without_rewrite("reedsolo")

CTRL = REGISTERS["CTRL"][0]
COMMIT = REGISTERS["PROFILE_COMMIT"][0]
IRQ_STATUS = REGISTERS["IRQ_STATUS"][0]
ENC_EN = 0x2
STAT_NAMES = [name for name, _ in STATISTICS]
ENC_LENGTH_ERRORS = STAT_BASE + 4 * STAT_NAMES.index("ENC_LENGTH_ERRORS")
ENC_INVALID = STAT_BASE + 4 * STAT_NAMES.index("ENC_INVALID")

# One profile per primitive polynomial: full and shortened lengths, k = 1 with n = 2t + 1, n - k up to 32
PROFILE_SET = [
    (0x1D, 0, 255, 223),
    (0x2B, 1, 255, 239),
    (0x2D, 112, 204, 188),
    (0x4D, 120, 33, 1),
    (0x5F, 254, 3, 1),
    (0x63, 255, 255, 253),
    (0x65, 2, 64, 32),
    (0x69, 7, 100, 90),
    (0x71, 11, 255, 225),
    (0x87, 120, 255, 223),
    (0x8D, 200, 17, 5),
    (0xA9, 0, 40, 8),
    (0xC3, 1, 255, 247),
    (0xCF, 33, 150, 146),
    (0xE7, 250, 34, 2),
    (0xF5, 128, 255, 251),
]

_codecs = {}


def reference_codeword(profile, message):
    """Codeword of a k-byte message, from galois and from reedsolo, which must agree."""
    poly, fcr, n, k = profile
    assert len(message) == k
    nk = n - k
    if profile not in _codecs:
        field = gf_field(poly)
        _codecs[profile] = (
            field,
            galois.ReedSolomon(255, 255 - nk, c=fcr, field=field),
            reedsolo.RSCodec(nsym=nk, nsize=255, fcr=fcr, prim=0x100 | poly, generator=2, c_exp=8),
        )
    field, code, codec = _codecs[profile]
    from_galois = [int(x) for x in code.encode(field(np.array(message, dtype=np.int64)))]
    from_reedsolo = list(codec.encode(bytearray(message)))
    assert from_galois == from_reedsolo, f"galois and reedsolo disagree on {profile}"
    assert len(from_galois) == n
    return from_galois


def init_inputs(dut):
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.pprot.value = 0
    dut.s_axis_enc_tvalid.value = 0
    dut.s_axis_enc_tdata.value = 0
    dut.s_axis_enc_tuser.value = 0
    dut.s_axis_enc_tlast.value = 0
    dut.m_axis_enc_tready.value = 0


async def start(dut, profiles=None):
    bench = await start_bench(dut, init_inputs)
    for p, profile in (profiles or {}).items():
        await load_profile(bench, p, *profile)
    await bench.write(CTRL, ENC_EN)
    return bench


def message_beats(profile_index, data, last_at=None):
    """Beats of one message; tlast on byte last_at (1-based), default the last byte."""
    last_at = len(data) if last_at is None else last_at
    return [(byte, profile_index, int(i + 1 == last_at)) for i, byte in enumerate(data)]


class Traffic:
    """Drives s_axis_enc and takes m_axis_enc, one decision per cycle at the falling edge."""

    def __init__(self, dut, rng, in_prob=1.0, out_prob=1.0):
        self.dut = dut
        self.rng = rng
        self.in_prob = in_prob
        self.out_prob = out_prob
        self.cycle = 0
        self.in_cycles = []
        self.out_cycles = []
        self.out = []
        self.trace = []

    async def run(self, beats, expect_bytes, idle_limit=2000):
        dut = self.dut
        index = 0
        pending = None
        idle = 0
        while True:
            await FallingEdge(dut.clk)
            if pending is None and index < len(beats) and self.rng.random() < self.in_prob:
                pending = beats[index]
            dut.s_axis_enc_tvalid.value = int(pending is not None)
            if pending is not None:
                dut.s_axis_enc_tdata.value = pending[0]
                dut.s_axis_enc_tuser.value = pending[1]
                dut.s_axis_enc_tlast.value = pending[2]
            dut.m_axis_enc_tready.value = int(self.rng.random() < self.out_prob)
            await ReadOnly()
            self.cycle += 1
            in_ready = int(dut.s_axis_enc_tready.value)
            out_valid = int(dut.m_axis_enc_tvalid.value)
            out_ready = int(dut.m_axis_enc_tready.value)
            self.trace.append((self.cycle, int(pending is not None), in_ready, out_valid,
                               int(dut.prof_state_flat.value)))
            if pending is not None and in_ready:
                self.in_cycles.append(self.cycle)
                index += 1
                pending = None
            if out_valid and out_ready:
                self.out.append((int(dut.m_axis_enc_tdata.value), int(dut.m_axis_enc_tlast.value)))
                self.out_cycles.append(self.cycle)
                idle = 0
            else:
                idle += 1
            if index == len(beats) and len(self.out) >= expect_bytes and pending is None:
                break
            assert idle < idle_limit, f"no output for {idle_limit} cycles, {len(self.out)} of {expect_bytes} bytes"
        await FallingEdge(dut.clk)
        dut.s_axis_enc_tvalid.value = 0
        dut.s_axis_enc_tlast.value = 0

    def codewords(self):
        words, current = [], []
        for byte, last in self.out:
            current.append(byte)
            if last:
                words.append(current)
                current = []
        assert not current, f"{len(current)} bytes after the last tlast"
        return words


def check_words(got, want):
    assert len(got) == len(want), f"{len(got)} codewords, want {len(want)}"
    for index, (word, expected) in enumerate(zip(got, want)):
        assert word == expected, (f"codeword {index}: first difference at byte "
                                  f"{next(i for i, (a, b) in enumerate(zip(word + [None], expected)) if a != b)}"
                                  f" of {len(expected)}")


def random_messages(rng, profiles, count):
    messages = []
    for _ in range(count):
        p = rng.choice(sorted(profiles))
        k = profiles[p][3]
        kind = rng.random()
        if kind < 0.1:
            data = [0] * k
        elif kind < 0.2:
            data = [0xFF] * k
        else:
            data = [rng.getrandbits(8) for _ in range(k)]
        messages.append((p, data))
    return messages


async def encode_and_check(dut, rng, profiles, messages, in_prob, out_prob):
    beats, want = [], []
    for p, data in messages:
        beats += message_beats(p, data)
        want.append(reference_codeword(profiles[p], data))
    traffic = Traffic(dut, rng, in_prob, out_prob)
    await traffic.run(beats, sum(len(w) for w in want))
    check_words(traffic.codewords(), want)
    return traffic


# Codewords

@cocotb.test()
async def test_codewords_all_profiles(dut):
    profiles = dict(enumerate(PROFILE_SET))
    await start(dut, profiles)
    rng = random.Random(21)
    messages = [(p, [rng.getrandbits(8) for _ in range(profiles[p][3])]) for p in profiles]
    # 16 random messages after the one of each profile in CI, 40 in make regress
    messages += random_messages(rng, profiles, scaled(40, 16))
    traffic = await encode_and_check(dut, rng, profiles, messages, 1.0, 1.0)
    dut._log.info("%d codewords, %d bytes, all 16 profiles", len(messages), len(traffic.out))


@cocotb.test()
async def test_gapless_output(dut):
    """Without backpressure the output never pauses, also across codeword and profile changes."""
    profiles = dict(enumerate(PROFILE_SET))
    await start(dut, profiles)
    rng = random.Random(8)
    messages = random_messages(rng, profiles, 30)
    traffic = await encode_and_check(dut, rng, profiles, messages, 1.0, 1.0)
    first, last = traffic.out_cycles[0], traffic.out_cycles[-1]
    assert last - first + 1 == len(traffic.out_cycles), \
        f"{last - first + 1 - len(traffic.out_cycles)} idle output cycles between codewords"
    latency = first - traffic.in_cycles[0]
    dut._log.info("latency %d cycles from the first input byte to the first output byte", latency)
    dut._log.info("throughput %d bytes in %d cycles", len(traffic.out_cycles), last - first + 1)
    assert latency == 2, f"latency {latency} cycles"
    # Input is taken only while message bytes are due
    for cycle, valid, ready, _, _ in traffic.trace:
        if valid and ready:
            out_at = cycle + latency
            assert out_at in set(traffic.out_cycles)


@cocotb.test()
async def test_random_backpressure(dut):
    profiles = dict(enumerate(PROFILE_SET))
    await start(dut, profiles)
    rng = random.Random(99)
    for in_prob, out_prob in ((0.5, 1.0), (1.0, 0.5), (0.3, 0.3), (0.9, 0.7), (0.6, 0.95)):
        messages = random_messages(rng, profiles, 12)
        await encode_and_check(dut, rng, profiles, messages, in_prob, out_prob)


@cocotb.test()
async def test_no_input_during_parity(dut):
    """Under output backpressure the next message waits until its parity is nearly out."""
    profiles = {0: PROFILE_SET[0], 3: PROFILE_SET[3], 5: PROFILE_SET[5]}
    await start(dut, profiles)
    rng = random.Random(4)
    messages = random_messages(rng, profiles, 12)
    traffic = await encode_and_check(dut, rng, profiles, messages, 1.0, 0.6)
    accepted = iter(traffic.in_cycles)
    firsts = []
    for _, data in messages:
        taken = [next(accepted) for _ in data]
        firsts.append(taken[0])
    # Output bytes of codeword i - 1 already sent when the first byte of message i is taken;
    # only the two output register entries may still hold parity
    out_index = 0
    n_previous = 0
    for index, (p, _) in enumerate(messages):
        n = profiles[p][2]
        if index:
            sent = sum(1 for cycle in traffic.out_cycles[out_index - n_previous:out_index]
                       if cycle < firsts[index])
            assert sent >= n_previous - 2, (f"message {index} started with {n_previous - sent} "
                                            f"bytes of the previous codeword unsent")
        out_index += n
        n_previous = n
    dut._log.info("%d codewords checked", len(messages))


# Length rules

@cocotb.test()
async def test_early_tlast(dut):
    profiles = {1: PROFILE_SET[1], 4: PROFILE_SET[4], 10: PROFILE_SET[10]}
    bench = await start(dut, profiles)
    rng = random.Random(12)
    beats, want = [], []
    for p, short in ((1, 100), (10, 1), (1, 238), (10, 4), (1, 1)):
        k = profiles[p][3]
        data = [rng.getrandbits(8) for _ in range(short)]
        beats += message_beats(p, data)
        want.append(reference_codeword(profiles[p], data + [0] * (k - short)))
    # A correct message after them
    data = [rng.getrandbits(8) for _ in range(1)]
    beats += message_beats(4, data)
    want.append(reference_codeword(profiles[4], data))
    traffic = Traffic(dut, rng, 0.8, 0.8)
    await traffic.run(beats, sum(len(w) for w in want))
    check_words(traffic.codewords(), want)
    assert await bench.read(ENC_LENGTH_ERRORS) == 5
    assert await bench.read(ENC_INVALID) == 0


@cocotb.test()
async def test_late_tlast(dut):
    profiles = {2: PROFILE_SET[2], 3: PROFILE_SET[3], 14: PROFILE_SET[14]}
    bench = await start(dut, profiles)
    rng = random.Random(13)
    beats, want = [], []
    for p, extra in ((2, 1), (3, 5), (14, 40), (2, 300)):
        k = profiles[p][3]
        data = [rng.getrandbits(8) for _ in range(k + extra)]
        beats += message_beats(p, data)
        want.append(reference_codeword(profiles[p], data[:k]))
    data = [rng.getrandbits(8) for _ in range(profiles[14][3])]
    beats += message_beats(14, data)
    want.append(reference_codeword(profiles[14], data))
    for in_prob, out_prob in ((1.0, 1.0), (0.5, 0.5)):
        traffic = Traffic(dut, rng, in_prob, out_prob)
        await traffic.run(beats, sum(len(w) for w in want))
        check_words(traffic.codewords(), want)
    assert await bench.read(ENC_LENGTH_ERRORS) == 8


# Profile states

@cocotb.test()
async def test_invalid_profile_dropped(dut):
    profiles = {0: PROFILE_SET[0]}
    bench = await start(dut, profiles)
    # Profile 6 rejected (n - k odd), profile 9 never committed
    await bench.write(pcode_addr(6), pcode_value(0x1D, 0, 255, 222))
    await bench.write(COMMIT, 6)
    await wait_compile(bench)
    assert (await bench.read(0x408 + 0x20 * 6)) & 0x3 == PROF_INVALID
    await bench.write(IRQ_STATUS, 0x7F)
    rng = random.Random(30)
    beats, want = [], []
    beats += message_beats(9, [rng.getrandbits(8) for _ in range(50)])
    data = [rng.getrandbits(8) for _ in range(223)]
    beats += message_beats(0, data)
    want.append(reference_codeword(PROFILE_SET[0], data))
    beats += message_beats(6, [7])
    beats += message_beats(6, [rng.getrandbits(8) for _ in range(300)])
    data = [rng.getrandbits(8) for _ in range(223)]
    beats += message_beats(0, data)
    want.append(reference_codeword(PROFILE_SET[0], data))
    traffic = Traffic(dut, rng, 0.7, 0.7)
    await traffic.run(beats, sum(len(w) for w in want))
    check_words(traffic.codewords(), want)
    assert len(traffic.in_cycles) == len(beats), "a dropped message was not taken"
    assert await bench.read(ENC_INVALID) == 3
    assert await bench.read(ENC_LENGTH_ERRORS) == 0
    assert (await bench.read(IRQ_STATUS)) >> IRQ_BITS["DROP"] & 1


@cocotb.test()
async def test_compiling_profile_waits(dut):
    old, new = (0x1D, 0, 255, 223), (0x2B, 5, 60, 44)
    bench = await start(dut, {7: old})
    rng = random.Random(40)
    await bench.write(pcode_addr(7), pcode_value(*new))
    await bench.write(COMMIT, 7)
    assert state_entry(int(dut.prof_state_flat.value), 7) == PROF_COMPILING
    data = [rng.getrandbits(8) for _ in range(44)]
    traffic = Traffic(dut, rng, 1.0, 1.0)
    await traffic.run(message_beats(7, data), 60)
    check_words(traffic.codewords(), [reference_codeword(new, data)])
    held = 0
    for cycle, valid, ready, _, states in traffic.trace:
        compiling = state_entry(states, 7) == PROF_COMPILING
        if compiling and valid:
            assert not ready, f"first byte taken while compiling in cycle {cycle}"
            held += 1
    assert held > 100, f"first byte was held only {held} cycles"
    assert traffic.in_cycles[0] > held

    # A held message whose compile is rejected is dropped once the compile ends
    await bench.write(pcode_addr(7), pcode_value(0x1B, 5, 60, 44))
    await bench.write(COMMIT, 7)
    traffic = Traffic(dut, rng, 1.0, 1.0)
    await traffic.run(message_beats(7, data), 0)
    assert traffic.out == []
    assert state_entry(int(dut.prof_state_flat.value), 7) == PROF_INVALID
    compiling = [state_entry(states, 7) == PROF_COMPILING for *_, states in traffic.trace]
    assert compiling[traffic.in_cycles[0] - 2], "the rejected message was not held"
    await ClockCycles(dut.clk, 4)
    assert await bench.read(ENC_INVALID) == 1


@cocotb.test()
async def test_recommit_during_message(dut):
    old, new = (0x63, 17, 255, 231), (0x87, 120, 100, 68)
    bench = await start(dut, {5: old})
    rng = random.Random(50)
    first = [rng.getrandbits(8) for _ in range(231)]
    second = [rng.getrandbits(8) for _ in range(68)]
    beats = message_beats(5, first) + message_beats(5, second)

    async def recommit():
        # Commit the new fields after 60 bytes of the first message are in
        while len(traffic.in_cycles) < 60:
            await RisingEdge(dut.clk)
        await bench.write(pcode_addr(5), pcode_value(*new))
        await bench.write(COMMIT, 5)

    traffic = Traffic(dut, rng, 0.9, 0.9)
    task = cocotb.start_soon(recommit())
    await traffic.run(beats, 255 + 100)
    await task
    check_words(traffic.codewords(), [reference_codeword(old, first), reference_codeword(new, second)])
    # The second message waited for the compile
    start_second = traffic.in_cycles[231]
    assert state_entry(traffic.trace[start_second - 1][4], 5) == PROF_VALID
    assert any(state_entry(states, 5) == PROF_COMPILING for *_, states in traffic.trace[:start_second])


@cocotb.test()
async def test_enable(dut):
    profiles = {12: PROFILE_SET[12]}
    bench = await start(dut, profiles)
    await bench.write(CTRL, 0)
    rng = random.Random(60)
    data = [rng.getrandbits(8) for _ in range(247)]

    async def toggle():
        await ClockCycles(dut.clk, 50)
        await bench.write(CTRL, ENC_EN)
        while len(traffic.in_cycles) < 100:
            await RisingEdge(dut.clk)
        await bench.write(CTRL, 0)
        await ClockCycles(dut.clk, 40)
        await bench.write(CTRL, ENC_EN)

    traffic = Traffic(dut, rng, 1.0, 1.0)
    task = cocotb.start_soon(toggle())
    await traffic.run(message_beats(12, data), 255)
    await task
    check_words(traffic.codewords(), [reference_codeword(PROFILE_SET[12], data)])
    for cycle, valid, ready, _, _ in traffic.trace[:50]:
        assert not ready, f"ready in cycle {cycle} with ENC_EN clear"
    gaps = [b - a for a, b in zip(traffic.in_cycles, traffic.in_cycles[1:])]
    assert max(gaps) >= 40, "clearing ENC_EN did not pause the message"


@cocotb.test()
async def test_reset_mid_codeword(dut):
    profiles = {0: PROFILE_SET[0], 8: PROFILE_SET[8]}
    bench = await start(dut, profiles)
    rng = random.Random(70)
    data = [rng.getrandbits(8) for _ in range(223)]
    dut.m_axis_enc_tready.value = 1
    # Half a message in, output running
    for byte in data[:120]:
        await FallingEdge(dut.clk)
        dut.s_axis_enc_tvalid.value = 1
        dut.s_axis_enc_tdata.value = byte
        dut.s_axis_enc_tuser.value = 0
        dut.s_axis_enc_tlast.value = 0
    await FallingEdge(dut.clk)
    dut.s_axis_enc_tvalid.value = 0
    dut.m_axis_enc_tready.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.m_axis_enc_tvalid.value) == 0 and int(dut.s_axis_enc_tready.value) == 0
    assert int(dut.pready.value) == 0 and int(dut.irq.value) == 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.prof_state_flat.value) == 0, "profiles survived the reset"
    # APB write in the first cycle after release
    dut.rst_n.value = 1
    _, error, waits = await apb_manual(dut, CTRL, write=True, data=ENC_EN)
    assert not error
    dut._log.info("first access after reset: %d wait states", waits)
    await FallingEdge(dut.clk)
    assert int(dut.enc_en.value) == 1
    for p, profile in profiles.items():
        await load_profile(bench, p, *profile)
    messages = [(8, [rng.getrandbits(8) for _ in range(225)]), (0, data)]
    await encode_and_check(dut, rng, profiles, messages, 0.8, 0.8)


@cocotb.test()
async def test_reset_release_with_stream_waiting(dut):
    """A valid message waiting through reset is taken only after ENC_EN is set."""
    profiles = {15: PROFILE_SET[15]}
    await start(dut, profiles)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await reset(dut)
    rng = random.Random(80)
    bench_apb_done = []

    async def enable():
        await ClockCycles(dut.clk, 20)
        _, error, _ = await apb_manual(dut, CTRL, write=True, data=ENC_EN)
        bench_apb_done.append(error)

    data = [rng.getrandbits(8) for _ in range(251)]
    task = cocotb.start_soon(enable())
    # Profile 15 is invalid after the reset, so the message is dropped
    traffic = Traffic(dut, rng, 1.0, 1.0)
    await traffic.run(message_beats(15, data), 0)
    await task
    assert bench_apb_done == [0]
    assert traffic.in_cycles[0] > 20
    assert traffic.out == []
