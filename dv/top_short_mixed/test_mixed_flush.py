"""Flush in the middle of short and long words back to back, then traffic again."""

import cocotb

from mixed_stimulus import PROFILES
from mixed_bench import mixed_bench, run_traffic
from model.hard import STATUS_ABORTED
from sizes import scaled

# dv/top is on the path once mixed_stimulus is imported
from flush_bench import FlushDriver  # noqa: E402

SHORT_RUNS = scaled(16, 4)
RUN_LENGTH = 6
BEYOND_SHARE = 0.2
# one flush in the short frame that follows each of the first long frames
FLUSHES = scaled(3, 1)
FLUSH_BOUND = 20000


# the frame cut by a flush is long enough to stay open over the APB write
CUT_FRAME_BEATS = 16


def cut_points(frames):
    """Frame and beat count of each flush: a quarter into the first short frame of 16 beats or more after a
    long frame."""
    points = []
    taken = 0
    after_long = False
    for number, frame in enumerate(frames):
        beats = len(frame.beats)
        if frame.fields.n > 8:
            after_long = True
        elif after_long and beats >= CUT_FRAME_BEATS:
            points.append((number, taken + beats // 4))
            after_long = False
        taken += beats
    return points[:FLUSHES]


@cocotb.test()
async def test_mixed_flush(dut):
    bench = await mixed_bench(dut, PROFILES, stall=0.1, b_latency=2)
    driver = FlushDriver(bench)
    flushed = []

    async def flush(frames):
        points = cut_points(frames)
        bench.check(len(points) == FLUSHES, f"stimulus: {len(points)} places to flush, {FLUSHES} planned")
        for number, point in points:
            await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= point, f"frame {number} under way",
                                 bound=FLUSH_BOUND)
            open_frame = bench.model.open is not None
            words, issued = len(bench.model.words), len(bench.records)
            start = await driver.write()
            fields = frames[number].fields
            dut._log.info("MIXED flush in frame %d (tag %d, RS(%d,%d) depth %d): %d words released, %d records",
                          number, frames[number].tag, fields.n, fields.k, fields.depth, words, issued)
            bench.check(open_frame and words > issued, f"stimulus: at the flush the frame is "
                        f"{'open' if open_frame else 'closed'}, {words} words released and {issued} records issued")
            end = await driver.wait_end(bound=FLUSH_BOUND)
            flushed.append((start, end))
            dut._log.info("MIXED flush end seen %s cycles after the write",
                          None if end is None else end - start)

    def outcomes(bench, traffic):
        aborted = [word for word in bench.model.words if word.seen.status == STATUS_ABORTED]
        short = sum(1 for word in aborted if word.profile.n <= 8)
        dut._log.info("MIXED flush: %d records ABORTED (%d of short words) in %d flushes", len(aborted), short,
                      len(flushed))
        bench.check(short and len(aborted) > short, f"stimulus: {short} short and {len(aborted) - short} long words "
                    f"aborted")

    await run_traffic(bench, "MIXED flush", PROFILES, 4401, SHORT_RUNS, RUN_LENGTH, BEYOND_SHARE, during=flush,
                      extra_checks=outcomes, finish=driver.check_counters)
