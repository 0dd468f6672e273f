"""Hard decoding through the whole block."""

import cocotb
import numpy as np

from model import channel
from model.hard import STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_SCREENED
from model.top_model import frame_beats

from codes import encode
from tb import start_bench, standard_setup, random_message

SHAPES = {
    0: ProfileFields(poly=0x1D, fcr=0, n=24, k=22, depth=1),
    1: ProfileFields(poly=0x2B, fcr=1, n=40, k=32, depth=4),
    2: ProfileFields(poly=0x4D, fcr=112, n=64, k=48, depth=2),
    3: ProfileFields(poly=0x5F, fcr=7, n=33, k=1, depth=1),
    4: ProfileFields(poly=0x63, fcr=200, n=3, k=1, depth=8),
    5: ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=1),
    6: ProfileFields(poly=0x87, fcr=11, n=60, k=28, depth=3),
    7: ProfileFields(poly=0x71, fcr=254, n=30, k=20, depth=5),
    8: ProfileFields(poly=0xE7, fcr=3, n=50, k=38, depth=6),
    9: ProfileFields(poly=0xF5, fcr=50, n=26, k=10, depth=7),
    10: ProfileFields(poly=0xA9, fcr=1, n=45, k=41, depth=8),
    11: ProfileFields(poly=0x2D, fcr=120, n=255, k=239, depth=1),
    12: ProfileFields(poly=0xCF, fcr=2, n=100, k=94, depth=2),
    13: ProfileFields(poly=0x8D, fcr=60, n=90, k=76, depth=1),
    14: ProfileFields(poly=0x69, fcr=9, n=120, k=100, depth=1),
    15: ProfileFields(poly=0x65, fcr=33, n=150, k=124, depth=1),
}


def planted_frame(fields, rng, index, tag, errors_for, strong=20, error_magnitude=2):
    generator = np.random.default_rng(rng.randrange(1 << 30))
    sent, llrs = [], []
    t = (fields.n - fields.k) // 2
    for cw in range(fields.depth):
        message = random_message(rng, fields.k)
        codeword = encode(fields, message)
        errors = min(errors_for(cw, t), fields.n)
        positions = generator.choice(fields.n, errors, replace=False) if errors else []
        word = channel.plant_errors(channel.clean_llrs(codeword, strong), codeword, positions, generator,
                                    magnitude=error_magnitude)
        sent.append((message, errors))
        llrs.append(word)
    return sent, frame_beats(llrs, tag=tag, profile=index)


@cocotb.test()
async def test_hard_profile_shapes(dut):
    bench = await start_bench(dut, soft_pause=0.2, sink_pause=0.0, stall=0.1)
    await standard_setup(bench, SHAPES)
    rng = bench.rng
    sent = []
    for index, fields in SHAPES.items():
        def errors_for(cw, t, index=index):
            if index in (5, 11) or cw % 4 != 3:
                return rng.randrange(t + 1)
            return rng.randrange(t + 1, 2 * t + 1)
        words, beats = planted_frame(fields, rng, index, 0x100 + index, errors_for)
        sent += words
        bench.send_beats(beats)
    await bench.drain()

    # correctable words give back the message sent
    for word, (message, errors) in zip(bench.model.words, sent):
        if errors <= word.profile.t:
            bench.check(word.record.status == STATUS_OK and word.slot == message and word.record.corrected == errors,
                        f"model: word {word.seq} with {errors} errors is not corrected")
    failed = sum(1 for w in bench.model.words if w.record.status == STATUS_FAILED)
    dut._log.info("%d words, %d FAILED in the model", len(bench.model.words), failed)
    await bench.finish()


@cocotb.test()
async def test_already_codeword_weak_positions_not_screened(dut):
    bench = await start_bench(dut)
    fields = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2)
    await standard_setup(bench, {3: fields}, screen=0)
    rng = bench.rng
    llrs = []
    for _ in range(2):
        codeword = encode(fields, random_message(rng, fields.k))
        word = channel.clean_llrs(codeword, 31)
        for position in rng.sample(range(fields.n), 6):
            bit = rng.randrange(8)
            word[position][bit] = -1 if word[position][bit] < 0 else rng.choice((0, 1))
        llrs.append(word)
    bench.send_beats(frame_beats(llrs, tag=0x55, profile=3))
    await bench.drain()
    for word in bench.model.words:
        bench.check(word.record.status == STATUS_OK and not word.record.flags & FLAG_SCREENED,
                    f"model: clean word {word.seq} is {word.record}")
    await bench.finish()


@cocotb.test()
async def test_screen_fires(dut):
    bench = await start_bench(dut)
    fields = ProfileFields(poly=0x2B, fcr=1, n=48, k=32, depth=4)
    threshold = 0x18
    await standard_setup(bench, {6: fields}, screen=threshold)
    rng = bench.rng

    # codeword 0 and 2 have errors only on strong positions, 1 has one weak correction, 3 is clean
    generator = np.random.default_rng(rng.randrange(1 << 30))
    llrs = []
    for cw in range(4):
        codeword = encode(fields, random_message(rng, fields.k))
        word = channel.clean_llrs(codeword, 31)
        if cw in (0, 2):
            word = channel.plant_errors(word, codeword, generator.choice(fields.n, 3 + cw, replace=False),
                                        generator, magnitude=threshold)
        if cw == 1:
            word = channel.plant_errors(word, codeword, [5, 9], generator, magnitude=31)
            word[9][0] = threshold - 1 if word[9][0] > 0 else -(threshold - 1)
        llrs.append(word)
    bench.send_beats(frame_beats(llrs, tag=0xABC, profile=6))
    await bench.drain()
    outcome = [(w.record.status, bool(w.record.flags & FLAG_SCREENED)) for w in bench.model.words]
    bench.check(outcome == [(STATUS_FAILED, True), (STATUS_OK, False), (STATUS_FAILED, True), (STATUS_OK, False)],
                f"model outcomes {outcome}")
    await bench.finish()
