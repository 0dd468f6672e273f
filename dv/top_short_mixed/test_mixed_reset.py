"""Reset in the middle of short-word traffic, an APB access in the first cycle after it, and new traffic."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from mixed_bench import mixed_bench, run_traffic, setup_block
from mixed_stimulus import PROFILES, SHORT, MixedTraffic, SofLog, wait_cycles
from model.top_model import STATISTICS
from sizes import scaled
from tb import ID, IRQ_STATUS, PROD_IDX, STATUS, STATUS_INPUT_IDLE, pstate

# short frames queued ahead of the reset, the share of their beats taken at the reset, and the traffic after it
SHORT_FRAMES = 20
TAKEN_AT_RESET = 0.6
SHORT_RUNS = scaled(12, 3)
RUN_LENGTH = 6
# RS(255,223) runs in the other tests, so the long frames here are RS(40,32) and RS(16,8)
LONGS = (1, 2)
BEYOND_SHARE = 0.2
ID_VALUE = 0x43520100
FIRST_CYCLE_WAITS = 2
QUIET_CYCLES = 32


async def reset_mid_traffic(bench, seed):
    """Reset while short words are in decoding and short frames are still arriving."""
    dut = bench.dut
    rng = np.random.default_rng(seed)
    traffic = MixedTraffic(bench, PROFILES, seed)
    traffic.send([int(v) for v in rng.choice(sorted(SHORT), SHORT_FRAMES)], BEYOND_SHARE)
    beats = sum(len(frame.beats) for frame in traffic.frames)
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= TAKEN_AT_RESET * beats, "short frames under way")
    await wait_cycles(bench, int(rng.integers(0, 8)))
    in_flight = len(bench.model.words) - len(bench.records)
    dut._log.info("MIXED reset at cycle %d: %d records, %d words entered in the model, %d beats taken of %d",
                  bench.cycle, len(bench.records), len(bench.model.words), len(bench.monitor.soft_cycles), beats)
    source = "empty" if bench.soft.empty() else "busy"
    bench.check(in_flight >= 2 and source == "busy",
                f"stimulus: {in_flight} words without a record and the source {source} at the reset")
    bench.consumer.kill()

    # a frame is offered from the first cycle after the release, and taken once the input is enabled
    after = MixedTraffic(bench, PROFILES, seed + 7, first_tag=0x8000)
    offered = after.frame(int(rng.choice(sorted(SHORT))), BEYOND_SHARE)
    await bench.reset(mid_cycle=True, before_release=lambda: bench.send_beats(offered.beats))
    rdata, error, waits = await bench.apb(ID, setup_now=True)
    dut._log.info("MIXED reset: ID read set up in the first cycle after the release, %d wait states", waits)
    bench.check(rdata == ID_VALUE and not error and waits == FIRST_CYCLE_WAITS,
                f"ID read set up in the first cycle after reset: {rdata:#x}, pslverr {int(error)}, {waits} wait "
                f"states, expected {FIRST_CYCLE_WAITS}")
    return after


async def check_quiet(bench):
    """No input taken and no write issued until software sets the block up again."""
    dut = bench.dut
    for _ in range(QUIET_CYCLES):
        await RisingEdge(dut.clk)
        bench.check(not int(dut.s_axis_soft_tready.value), "the soft input is ready before IN_EN")
        bench.check(not int(dut.m_axi_awvalid.value) and not int(dut.m_axi_wvalid.value),
                    "a write is issued after the reset for a word from before it")
    for address, expected in ((PROD_IDX, 0), (STATUS, STATUS_INPUT_IDLE), (IRQ_STATUS, 0),
                              (STATISTICS["WORDS_ENTERED"], 0), (STATISTICS["FRAMES_ACCEPTED"], 0)):
        value = await bench.read(address)
        bench.check(value == expected, f"register {address:#05x} reads {value:#x} after the reset, expected "
                    f"{expected:#x}")
    for index in sorted(PROFILES):
        value = await bench.read(pstate(index))
        bench.check(value == 0, f"PSTATE {index} reads {value:#x} after the reset, expected 0")
    bench.check(not bench.monitor.soft_cycles or bench.monitor.soft_cycles[-1] < bench.release_cycle,
                "beats taken after the reset before the input was enabled")
    bench.check(not bench.monitor.bursts and not bench.monitor.w_pending, "a write was taken after the reset")


@cocotb.test()
async def test_mixed_reset_short_traffic(dut):
    bench = await mixed_bench(dut, PROFILES, stall=0.1, b_latency=2)
    after = await reset_mid_traffic(bench, 4301)
    await check_quiet(bench)
    log = SofLog(bench)
    await setup_block(bench, PROFILES)
    await run_traffic(bench, "MIXED after reset", PROFILES, 4302, SHORT_RUNS, RUN_LENGTH, BEYOND_SHARE,
                      longs=LONGS, traffic=after, log=log)
