"""Top-level cases for cover bins that the other tests leave open."""

import cocotb
from cocotb.triggers import RisingEdge

from model.hard import STATUS_ABORTED, STATUS_OK
from model.profiles import ProfileFields
from model.top_model import frame_beats

import cover_points
from codes import encode
from flush_bench import FlushDriver
from tb import random_message, standard_setup, start_bench
from test_top_flush import check_flush_outcomes, noisy_words
from test_top_hard import planted_frame

# a shortened code for every even n - k, one per profile index
EVERY_NK = {index: ProfileFields(poly=0x1D, fcr=index, n=nk + 10, k=10, depth=1 + index % 3)
            for index, nk in enumerate(range(2, 33, 2))}
# n between 64 and 255, the "long" class of the cover points
LONG = ProfileFields(poly=0x2B, fcr=1, n=100, k=80, depth=2)


async def count_sink_stalls(bench, counter):
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        if dut.m_axis_enc_tvalid.value == 1 and dut.m_axis_enc_tready.value == 0:
            counter[0] += 1


@cocotb.test()
async def test_nk24_words_and_paused_encoder_sink(dut):
    # n - k of 24 is the one even value that no other profile in the suites uses
    fields = ProfileFields(poly=0x1D, fcr=0, n=48, k=24, depth=2)
    bench = await start_bench(dut, soft_pause=0.1, sink_pause=0.5)
    await standard_setup(bench, {4: fields}, enc=True)
    rng = bench.rng
    stalls = [0]
    watcher = cocotb.start_soon(count_sink_stalls(bench, stalls))

    # decoding: every error count up to t, then one word beyond it
    sent = []
    for tag in range(7):
        words, beats = planted_frame(fields, rng, 4, 0x240 + tag,
                                     lambda cw, t, tag=tag: t + 3 if (tag, cw) == (6, 1) else (2 * tag + cw) % (t + 1))
        sent += words
        bench.send_beats(beats)

    # encoding beside it, with the output paused half of the cycles
    expected = []
    for _ in range(4):
        message = random_message(rng, fields.k)
        bench.send_message(4, message)
        reference = encode(fields, message)
        bench.check(bench.model.encoder_message(4, message) == reference, "model and reedsolo differ on profile 4")
        expected.append(reference)
    await bench.wait_for(lambda: sum(1 for beat in bench.monitor.enc_out if beat[1]) >= len(expected),
                         f"{len(expected)} codewords", 20000)
    await bench.drain()
    watcher.cancel()

    got, current = [], []
    for data, last, _ in bench.monitor.enc_out:
        current.append(data)
        if last:
            got.append(current)
            current = []
    bench.check(not current and got == expected, f"encoder output {got} {current}, expected {expected}")
    for word, (message, errors) in zip(bench.model.words, sent):
        if errors <= word.profile.t:
            bench.check(word.record.status == STATUS_OK and word.slot == message and word.record.corrected == errors,
                        f"model: word {word.seq} with {errors} errors is not corrected")
    bench.check(stalls[0] > 0, "the encoder output never waited on the sink")
    if stalls[0]:
        cover_points.sample_stall("sink_pause")
    dut._log.info("encoder output held by the sink in %d cycles", stalls[0])
    await bench.finish()


@cocotb.test()
async def test_every_even_nk(dut):
    bench = await start_bench(dut, soft_pause=0.1)
    await standard_setup(bench, EVERY_NK)
    rng = bench.rng
    sent = []
    for index, fields in EVERY_NK.items():
        words, beats = planted_frame(fields, rng, index, 0x300 + index, lambda cw, t: rng.randrange(t + 1))
        sent += words
        bench.send_beats(beats)
    await bench.drain()
    for word, (message, errors) in zip(bench.model.words, sent):
        bench.check(word.record.status == STATUS_OK and word.slot == message and word.record.corrected == errors,
                    f"model: word {word.seq} with {errors} errors is not corrected")
    seen = sorted({word.profile.nk for word in bench.model.words})
    bench.check(seen == list(range(2, 33, 2)), f"n - k of the words entered: {seen}")
    await bench.finish()


@cocotb.test()
async def test_flush_long_profile(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {2: LONG})
    driver = FlushDriver(bench)
    rng = bench.rng
    llrs = noisy_words(LONG, rng, [False] * 8)
    for frame in range(4):
        bench.send_beats(frame_beats(llrs[2 * frame:2 * frame + 2], tag=0x600 + frame, profile=2))

    # the flush lands in the middle of the third frame
    beats = LONG.n * LONG.depth
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= 2 * beats + 60, "the third frame", bound=20000)
    await driver.write()
    await driver.wait_end(bound=20000)
    await bench.drain(bound=20000)
    check_flush_outcomes(bench)
    aborted = [word.seq for word in bench.model.words if word.record.status == STATUS_ABORTED]
    bench.check(len(aborted) >= 2, f"ABORTED words {aborted}, expected at least the open frame's two")
    await driver.check_counters()
