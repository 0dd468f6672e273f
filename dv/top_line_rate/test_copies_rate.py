"""Line rate and tag latency with two to four copies per tag at RS(255,223), depth 8."""

import cocotb

from rate_stimulus import ACCEPT_TARGET, LATENCY_TARGET, CopyPlan, input_figures, tag_latency
from model.profiles import ProfileFields
from sizes import scaled
from tb import standard_setup, start_bench
from tp_bench import SlotCheck, counters, log_counters

COPIES = ProfileFields(poly=0x1D, fcr=1, n=255, k=223, depth=8, budget=256, max_list=1, stop_rule=0, overload=0,
                       ext_en=1, beta=32, tp_eta=4)

# Two copies a tag passed 600 cycles at the seventh tag before the frame banks filled
TAGS = {2: scaled(48, 10), 3: scaled(32, 6), 4: scaled(24, 4)}
VARIANT_TAGS = scaled(24, 8)


async def run_copies(dut, fields, copies, tags, label, seed):
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {0: fields})
    checker = SlotCheck(bench, lambda word: fields.tp_eta) if fields.ext_en and fields.tp_eta else None
    plan = CopyPlan(bench, fields, copies, tags, seed)
    plan.send()
    await bench.drain(bound=20000)

    escalated = plan.check_outcomes()
    frame = fields.n * fields.depth
    fraction, beats, span, stalled = input_figures(bench, frame)
    latency = tag_latency(bench, fields, copies, tags)
    dut._log.info("%s %d copies, %d tags, %d escalations", label, copies, tags, escalated)
    dut._log.info("%s accept fraction %.4f (%d beats in %d cycles, target >= %.2f)", label, fraction, beats, span,
                  ACCEPT_TARGET)
    dut._log.info("%s cycles without a beat after the first frame: %d (target 0)", label, stalled)
    dut._log.info("%s tag latency cycles %s (worst %d, target <= %d)", label, latency, max(latency, default=-1),
                  LATENCY_TARGET)
    over = [tag for tag, cycles in enumerate(latency) if cycles > LATENCY_TARGET]
    if over:
        dut._log.info("%s first tag over the target: %d", label, over[0])
    values = await counters(bench)
    log_counters(dut, f"{label} counters:", values)
    if checker is not None:
        dut._log.info("%s %d fallback extrinsic slots checked against tp_decode", label, len(checker.checked))

    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    bench.check(stalled == 0, f"tready low for {stalled} cycles after the first frame")
    bench.check(len(latency) == tags and not over,
                f"tag latency over {LATENCY_TARGET} at tags {over[:8]}: {[latency[tag] for tag in over[:8]]}")
    await bench.finish()


@cocotb.test()
async def test_copies_two_per_tag(dut):
    await run_copies(dut, COPIES, 2, TAGS[2], "COPY_RATE two", seed=3101)


@cocotb.test()
async def test_copies_three_per_tag(dut):
    await run_copies(dut, COPIES, 3, TAGS[3], "COPY_RATE three", seed=3102)


@cocotb.test()
async def test_copies_four_per_tag(dut):
    await run_copies(dut, COPIES, 4, TAGS[4], "COPY_RATE four", seed=3103)


@cocotb.test()
async def test_copies_two_per_tag_no_extrinsic(dut):
    await run_copies(dut, COPIES.with_(ext_en=0, beta=0), 2, VARIANT_TAGS, "COPY_RATE two EXT_EN 0", seed=3104)


@cocotb.test()
async def test_copies_two_per_tag_list_size_zero(dut):
    """The escalations go to the fallback on its list-size-0 route."""
    await run_copies(dut, COPIES.with_(max_list=0), 2, VARIANT_TAGS, "COPY_RATE two MAX_LIST 0", seed=3105)


@cocotb.test()
async def test_copies_two_per_tag_no_fallback(dut):
    await run_copies(dut, COPIES.with_(tp_eta=0), 2, VARIANT_TAGS, "COPY_RATE two TP_ETA 0", seed=3106)
