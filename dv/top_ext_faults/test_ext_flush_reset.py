"""Flush and reset with extrinsic writes in flight, each followed by clean traffic."""

import cocotb
from cocotb.triggers import RisingEdge

from ext_faults_bench import EXT_BASE_HI, EXT_BASE_LO, ExtTrace, in_flight, pext
from flush_bench import FlushDriver
from model.profiles import ProfileFields
from model.top_model import STATISTICS
from tb import ID, IRQ_STATUS, PROD_IDX, STATUS, STATUS_INPUT_IDLE, standard_setup, start_bench
from test_top_flush import check_flush_outcomes, outcome_summary
from traffic import random_frame

HARD = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4, ext_en=1, beta=20)
SOFT = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=4, budget=256, max_list=1, stop_rule=0, overload=0,
                     ext_en=1, beta=64)
ODD = ProfileFields(poly=0x2B, fcr=1, n=47, k=35, depth=2, ext_en=1, beta=127)
PLAIN = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4)
PROFILES = {3: HARD, 5: SOFT, 6: ODD, 1: PLAIN}
# frames by profile index; every SOFT frame carries up to n - k errors a word, so about half escalate
STREAM = [3, 5, 6, 1, 5, 3, 6, 5]
CLEAN = [3, 5, 6, 1]


def send_stream(bench, indices, tag):
    for number, index in enumerate(indices):
        fields = PROFILES[index]
        errors = fields.n - fields.k if index == 5 else None
        bench.send_beats(random_frame(bench, index, fields, tag=tag + number, max_errors=errors))


def frame_beats_of(indices):
    return [PROFILES[index].n * PROFILES[index].depth for index in indices]


@cocotb.test()
async def test_ext_flush_under_traffic(dut):
    bench = await start_bench(dut, stall=0.05)
    trace = ExtTrace(bench)
    await standard_setup(bench, PROFILES)
    driver = FlushDriver(bench)
    send_stream(bench, STREAM, tag=0x100)

    # the flush lands in the middle of the sixth frame
    lengths = frame_beats_of(STREAM)
    target = sum(lengths[:5]) + lengths[5] // 2
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= target, "the sixth frame", bound=20000)
    before = trace.bursts
    dut._log.info("EXT_FLUSH at cycle %d: %d words, %d records, %d extrinsic bursts so far, %d bursts unanswered",
                  bench.cycle, len(bench.model.words), len(bench.records), before, in_flight(bench))
    bench.check(before > 0, "no extrinsic write before the flush")
    bench.check(bench.model.open is not None, "no frame partly received at the flush")
    start = await driver.write()
    end = await driver.wait_end(bound=20000)
    dut._log.info("EXT_FLUSH end seen %s cycles after the write", None if end is None else end - start)

    send_stream(bench, CLEAN, tag=0x200)
    await bench.drain(bound=20000)
    check_flush_outcomes(bench)
    dut._log.info("EXT_FLUSH outcomes by class %s", outcome_summary(bench))
    trace.finish()
    await driver.check_counters()


@cocotb.test()
async def test_ext_reset_under_traffic(dut):
    bench = await start_bench(dut, stall=0.05)
    trace = ExtTrace(bench)
    await standard_setup(bench, PROFILES)
    send_stream(bench, STREAM, tag=0x300)
    await bench.wait_for(lambda: trace.bursts >= 12 and len(bench.records) >= 4, "extrinsic writes under way",
                         bound=20000)
    for _ in range(bench.rng.randrange(20, 200)):
        await RisingEdge(dut.clk)
    dut._log.info("EXT_RESET at cycle %d: %d words, %d records, %d extrinsic bursts, %d bursts unanswered",
                  bench.cycle, len(bench.model.words), len(bench.records), trace.bursts, in_flight(bench))
    bench.consumer.kill()

    # a frame offered from the first cycle after the release and an APB access set up in it
    def offer():
        bench.send_beats(random_frame(bench, 3, HARD, tag=0x399))
    await bench.reset(mid_cycle=True, before_release=offer)
    rdata, error, waits = await bench.apb(ID, setup_now=True)
    bench.check(rdata == 0x43520100 and not error, f"ID read in the first cycle gave {rdata:#x}, {waits} wait states")
    for _ in range(20):
        await RisingEdge(dut.clk)
        bench.check(not int(dut.s_axis_soft_tready.value), "the soft input is ready before its enable")
    bench.check(not bench.monitor.soft_cycles or bench.monitor.soft_cycles[-1] < bench.release_cycle,
                "beats taken before the enable")
    bench.check(not bench.monitor.bursts, "a write issued after the reset before any input")
    registers = [(EXT_BASE_LO, 0), (EXT_BASE_HI, 0), (PROD_IDX, 0), (STATUS, STATUS_INPUT_IDLE), (IRQ_STATUS, 0),
                 (STATISTICS["WORDS_ENTERED"], 0)] + [(pext(index), 0) for index in PROFILES]
    for address, expected in registers:
        value = await bench.read(address)
        bench.check(value == expected, f"register {address:#05x} reads {value:#x} after the reset, "
                    f"expected {expected:#x}")

    await standard_setup(bench, PROFILES)
    send_stream(bench, CLEAN, tag=0x400)
    await bench.drain(bound=20000)
    bench.check([r.seq for r in bench.records] == list(range(len(bench.model.words))), "records out of order")
    bench.check(len(bench.model.words) == 4 + sum(PROFILES[i].depth for i in CLEAN),
                f"{len(bench.model.words)} words after the reset")
    trace.finish()
    await bench.finish()
