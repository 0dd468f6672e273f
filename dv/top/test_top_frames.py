"""Frame rules at the soft input."""

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from model import channel
from model.hard import PATH_NONE, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_LENGTH_ERROR
from model.top_model import frame_beats, soft_tuser

from codes import encode
from tb import CTRL, CTRL_IN_EN, PROFILE_COMMIT, pcode, random_message, start_bench, standard_setup
from traffic import random_frame

SMALL = ProfileFields(poly=0x1D, fcr=0, n=32, k=24, depth=3)


def with_last(beats):
    beats = list(beats)
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    return beats


def without_last(beats):
    return [(data, user, False) for data, user, _ in beats]


@cocotb.test()
async def test_missing_tlast(dut):
    bench = await start_bench(dut, soft_pause=0.1)
    await standard_setup(bench, {2: SMALL})
    first = without_last(random_frame(bench, 2, SMALL, tag=1))
    second = random_frame(bench, 2, SMALL, tag=2)
    bench.send_beats(first + second)
    await bench.drain()
    bench.check(bench.model.stats["FRAMES_LONG"] == 1, "model: the first frame is not long")
    await bench.finish()


@cocotb.test()
async def test_early_sof(dut):
    bench = await start_bench(dut, soft_pause=0.1)
    await standard_setup(bench, {2: SMALL})
    for cut in (95, 94, 50, 1):
        bench.send_beats(without_last(random_frame(bench, 2, SMALL, tag=cut)[:cut]) + random_frame(bench, 2, SMALL, tag=cut + 1000))
    await bench.drain()
    flags = [(w.record.status, w.record.path, w.record.flags) for w in bench.model.words[:3]]
    bench.check(flags[2] == (STATUS_FAILED, PATH_NONE, FLAG_LENGTH_ERROR), f"model: cut at 95 gives {flags}")
    await bench.finish()


@cocotb.test()
async def test_long_frame(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {2: SMALL})
    frame = without_last(random_frame(bench, 2, SMALL, tag=7))
    extra = [(0x123456789, soft_tuser(profile=2, sof=False), False)] * 5 + [(0, 0, True)]
    stray = [(0, 0, False), (0, 0, True)]
    bench.send_beats(frame + extra + stray + random_frame(bench, 2, SMALL, tag=8))
    await bench.drain()
    bench.check(bench.model.stats["BEATS_DROPPED"] == 8, f"model: {bench.model.stats['BEATS_DROPPED']} dropped")
    await bench.finish()


@cocotb.test()
async def test_truncated_frame_not_ok(dut):
    fields = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8)
    bench = await start_bench(dut)
    await standard_setup(bench, {0: fields})
    bench.send_beats(with_last(random_frame(bench, 0, fields, tag=0x44)[:4]))
    await bench.drain()
    for word in bench.model.words:
        bench.check(word.record.status == STATUS_FAILED and word.record.path == PATH_NONE
                    and word.record.flags == FLAG_LENGTH_ERROR, f"model: word {word.seq} is {word.record}")
    await bench.finish()
    for record in bench.records:
        bench.check(record.status != STATUS_OK, f"record {record} released made-up data as OK")


@cocotb.test()
async def test_invalid_profile_dropped(dut):
    bench = await start_bench(dut, soft_pause=0.1)
    await standard_setup(bench, {2: SMALL})
    await bench.program_profile(5, SMALL.with_(depth=0))
    stray = [(1, 0, False), (2, 0, False), (3, 0, True)]
    bench.send_beats(stray + random_frame(bench, 9, SMALL, tag=1) + random_frame(bench, 5, SMALL, tag=2)
                     + random_frame(bench, 2, SMALL, tag=3))
    invalid_cut = without_last(random_frame(bench, 11, SMALL, tag=4)[:10])
    bench.send_beats(invalid_cut + random_frame(bench, 2, SMALL, tag=5))
    await bench.drain()
    bench.check(bench.model.stats["FRAMES_INVALID"] == 3, "model: not three invalid frames")
    bench.check([w.tag for w in bench.model.words] == [3] * 3 + [5] * 3, "model: wrong words")
    await bench.finish()


@cocotb.test()
async def test_compiling_profile_waits(dut):
    bench = await start_bench(dut, soft_pause=0.05)
    await standard_setup(bench, {2: SMALL})
    for tag in range(6):
        bench.send_beats(random_frame(bench, 2, SMALL, tag=tag))
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) > 150, "traffic under way")

    # recommit with a new FCR: frames from here on are encoded for it
    changed = SMALL.with_(fcr=9)
    await bench.write(pcode(2), changed.pcode)
    bench.model.table.write(2, changed)
    await bench.write(PROFILE_COMMIT, 2)
    commit_beats = len(bench.monitor.soft_cycles)
    bench.model.commit(2)
    later = [random_frame(bench, 2, changed, tag=100 + tag) for tag in range(3)]
    await bench.wait_compile(2)
    for beats in later:
        bench.send_beats(beats)
    await bench.drain()
    dut._log.info("commit after %d beats", commit_beats)
    new_words = [w for w in bench.model.words if w.tag >= 100]
    bench.check(all(w.record.status == STATUS_OK for w in new_words), "model: frames after the commit fail")
    await bench.finish()


@cocotb.test()
async def test_input_enable_pause(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {2: SMALL})
    cover_points.sample_stall("soft_pause")
    for tag in range(3):
        bench.send_beats(random_frame(bench, 2, SMALL, tag=tag))
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) > 40, "the first frame under way")
    await bench.write(CTRL, 0)
    for _ in range(3):
        await RisingEdge(dut.clk)
    taken = len(bench.monitor.soft_cycles)
    for _ in range(300):
        await RisingEdge(dut.clk)
        bench.check(int(dut.s_axis_soft_tready.value) == 0, "tready high with IN_EN clear")
    bench.check(len(bench.monitor.soft_cycles) == taken, "beats taken with IN_EN clear")
    await bench.write(CTRL, CTRL_IN_EN)
    await bench.drain()
    bench.check(bench.model.stats["FRAMES_SHORT"] == 0, "model: the paused frame closed short")
    await bench.finish()
