"""Encoder port against reedsolo and the model."""

import cocotb
from cocotb.triggers import RisingEdge

from model import channel
from model.hard import STATUS_OK
from model.profiles import ProfileFields
from model.top_model import IRQ_DROP, frame_beats

from codes import ENCODER_SHAPES, encode
from tb import CTRL, CTRL_ENC_EN, CTRL_IN_EN, IRQ_STATUS, PROFILE_COMMIT, pcode, psoft, random_message, start_bench, standard_setup

STATS_ENC_LENGTH = 0x0CC
STATS_ENC_INVALID = 0x0D0


def split_codewords(beats):
    words, current = [], []
    for data, last, _ in beats:
        current.append(data)
        if last:
            words.append(current)
            current = []
    return words, current


async def encoder_bench(dut, profiles, **options):
    bench = await start_bench(dut, **options)
    await bench.setup_output()
    for index, fields in profiles.items():
        await bench.program_profile(index, fields)
    await bench.write(CTRL, CTRL_ENC_EN)
    return bench


async def collect(bench, count, bound=3000):
    await bench.wait_for(lambda: sum(1 for b in bench.monitor.enc_out if b[1]) >= count, f"{count} codewords", bound)
    for _ in range(20):
        await RisingEdge(bench.dut.clk)
    words, rest = split_codewords(bench.monitor.enc_out)
    bench.check(not rest, f"{len(rest)} output bytes after the last tlast")
    return words


def shape_fields(shape):
    poly, fcr, n, k = shape
    return ProfileFields(poly=poly, fcr=fcr, n=n, k=k, depth=1)


@cocotb.test()
async def test_encoder_all_profiles(dut):
    profiles = {index: shape_fields(shape) for index, shape in enumerate(ENCODER_SHAPES)}
    bench = await encoder_bench(dut, profiles)
    rng = bench.rng
    expected = []
    for index, fields in profiles.items():
        for _ in range(2 if fields.n < 128 else 1):
            message = random_message(rng, fields.k)
            bench.send_message(index, message)
            reference = encode(fields, message)
            model = bench.model.encoder_message(index, message)
            bench.check(model == reference, f"model and reedsolo differ on profile {index}")
            expected.append(reference)
    got = await collect(bench, len(expected))
    bench.check(len(got) == len(expected), f"{len(got)} codewords for {len(expected)} messages")
    for number, (word, reference) in enumerate(zip(got, expected)):
        bench.check(word == reference, f"codeword {number}: {bytes(word).hex()} expected {bytes(reference).hex()}")
    await bench.finish()


@cocotb.test()
async def test_encoder_backpressure(dut):
    fields = ProfileFields(poly=0x2B, fcr=3, n=40, k=24, depth=1)
    bench = await encoder_bench(dut, {2: fields})
    rng = bench.rng

    # both sides free: one byte per cycle, no gap between codewords
    expected = []
    for _ in range(4):
        message = random_message(rng, fields.k)
        bench.send_message(2, message)
        expected.append(encode(fields, message))
    got = await collect(bench, 4)
    bench.check(got == expected, "codewords differ without backpressure")
    cycles = [cycle for _, _, cycle in bench.monitor.enc_out]
    gaps = [b - a for a, b in zip(cycles, cycles[1:]) if b - a != 1]
    bench.check(not gaps, f"output gaps {gaps} with both sides free")

    # Input not ready while parity leaves. The window is moved back by the pipeline
    # latency, because a gapless output needs the next message's first byte that early.
    latency = cycles[0] - bench.monitor.enc_in[0][3]
    dut._log.info("encoder latency from first input byte to first output byte: %d cycles", latency)
    for word in range(4):
        parity = cycles[word * fields.n + fields.k:(word + 1) * fields.n]
        taken = [c for _, _, _, c in bench.monitor.enc_in if parity[0] - latency <= c < parity[-1] - latency]
        bench.check(not taken, f"input taken at cycles {taken} while parity of codeword {word} was sent "
                               f"(parity out {parity[0]} to {parity[-1]}, latency {latency})")

    # random pauses on both sides
    bench.monitor.enc_out.clear()
    bench.enc.set_pause_generator(bench._pauses(0.3))
    bench.enc_sink.set_pause_generator(bench._pauses(0.5))
    expected = []
    for _ in range(8):
        message = random_message(rng, fields.k)
        bench.send_message(2, message)
        expected.append(encode(fields, message))
    got = await collect(bench, 8)
    bench.check(got == expected, "codewords differ under backpressure")
    await bench.finish()


@cocotb.test()
async def test_encoder_wrong_length(dut):
    fields = ProfileFields(poly=0x4D, fcr=9, n=30, k=20, depth=1)
    bench = await encoder_bench(dut, {6: fields})
    rng = bench.rng
    expected = []
    for length in (20, 5, 1, 19, 21, 45, 20):
        message = random_message(rng, length)
        bench.send_message(6, message)
        expected.append(bench.model.encoder_message(6, message))
        padded = (message + [0] * 20)[:20]
        bench.check(expected[-1] == encode(fields, padded), "model and reedsolo differ")
    got = await collect(bench, len(expected))
    bench.check(got == expected, f"codewords {got} expected {expected}")
    await bench.finish()


@cocotb.test()
async def test_encoder_invalid_and_compiling_profile(dut):
    fields = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=1)
    bench = await encoder_bench(dut, {1: fields})
    rng = bench.rng
    bench.send_message(7, random_message(rng, 16))
    bench.model.encoder_message(7, [0] * 16)
    message = random_message(rng, 16)
    bench.send_message(1, message)
    expected = [encode(fields, message)]
    got = await collect(bench, 1)
    bench.check(got == expected, "a message after an invalid one is wrong")
    bench.check((await bench.read(IRQ_STATUS)) & IRQ_DROP, "DROP not set by an invalid encoder message")
    bench.check(await bench.read(STATS_ENC_INVALID) == 1, "ENC_INVALID is not 1")

    # a message offered while its profile compiles takes the new profile
    changed = fields.with_(fcr=17, poly=0x2B)
    await bench.write(pcode(1), changed.pcode)
    await bench.write(psoft(1), changed.psoft)
    bench.model.table.write(1, changed)
    await bench.write(PROFILE_COMMIT, 1)
    message = random_message(rng, 16)
    bench.send_message(1, message)
    await bench.wait_compile(1)
    expected.append(encode(changed, message))
    got = await collect(bench, 2)
    bench.check(got == expected, "a message held for a compile did not take the new profile")
    await bench.finish()


@cocotb.test()
async def test_encoder_recommit_during_message(dut):
    fields = ProfileFields(poly=0x1D, fcr=0, n=64, k=48, depth=1)
    bench = await encoder_bench(dut, {4: fields})
    rng = bench.rng
    bench.enc.set_pause_generator(bench._pauses(0.8))
    first = random_message(rng, 48)
    second = random_message(rng, 48)
    bench.send_message(4, first)
    bench.send_message(4, second)
    await bench.wait_for(lambda: len(bench.monitor.enc_in) >= 10, "the message to start")

    # same profile, new FCR, committed while the first message is in progress
    changed = fields.with_(fcr=5)
    await bench.write(pcode(4), changed.pcode)
    bench.model.table.write(4, changed)
    await bench.write(PROFILE_COMMIT, 4)
    bench.check(len(bench.monitor.enc_in) < 48, "the first message ended before the commit")
    await bench.wait_compile(4)
    got = await collect(bench, 2, bound=6000)
    bench.check(got[:1] == [encode(fields, first)], "the recommit changed a codeword already started")
    bench.check(got[1:] == [encode(changed, second)], "the message after the recommit kept the old FCR")
    await bench.finish()


@cocotb.test()
async def test_encoder_reset_mid_codeword(dut):
    fields = ProfileFields(poly=0x87, fcr=1, n=48, k=32, depth=1)
    bench = await encoder_bench(dut, {0: fields})
    rng = bench.rng
    for _ in range(3):
        bench.send_message(0, random_message(rng, 32))
    await bench.wait_for(lambda: len(bench.monitor.enc_out) >= 40, "output under way")
    await bench.reset(mid_cycle=True)
    for _ in range(3):
        await RisingEdge(dut.clk)
    bench.monitor.enc_out.clear()
    bench.monitor.enc_in.clear()
    bench.check(int(dut.m_axis_enc_tvalid.value) == 0, "m_axis_enc_tvalid after reset")

    await bench.setup_output()
    await bench.program_profile(0, fields)
    await bench.write(CTRL, CTRL_ENC_EN)
    expected = []
    for _ in range(3):
        message = random_message(rng, 32)
        bench.send_message(0, message)
        expected.append(encode(fields, message))
    got = await collect(bench, 3)
    bench.check(got == expected, "codewords after the reset are wrong")
    await bench.finish()


@cocotb.test()
async def test_encoded_words_decode_clean(dut):
    fields = ProfileFields(poly=0x65, fcr=2, n=56, k=40, depth=3)
    bench = await start_bench(dut)
    await standard_setup(bench, {8: fields}, enc=True)
    rng = bench.rng
    messages = [random_message(rng, 40) for _ in range(6)]
    for message in messages:
        bench.send_message(8, message)
    got = await collect(bench, 6)
    bench.check(got == [encode(fields, m) for m in messages], "encoder output wrong")
    for start in (0, 3):
        bench.send_beats(frame_beats([channel.clean_llrs(word, 25) for word in got[start:start + 3]],
                                     profile=8, tag=start))
    await bench.drain()
    for word, message in zip(bench.model.words, messages):
        bench.check(word.record.status == STATUS_OK and word.record.corrected == 0 and word.slot == message,
                    f"model: word {word.seq} is {word.record}")
    await bench.finish()
