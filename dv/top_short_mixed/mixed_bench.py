"""Bench set-up and the run of one queue of mixed frames, shared by the tests of this suite."""

import cocotb
import numpy as np

from mixed_stimulus import SHORT, MixedTraffic, SofLog, check_order, check_sent_messages, mixed_order
from model.hard import PATH_HARD, STATUS_FAILED
from tb import standard_setup, start_bench

RING_LOG2 = 7
CONSUMER_PERIOD = 8


async def mixed_bench(dut, profiles, stall=0.0, b_latency=2):
    bench = await start_bench(dut, stall=stall, b_latency=b_latency)
    # An engine that gives up may find the fallback queue full and then completes the word itself, which
    # the record shows. Every profile has the stall policy, so this is the only load-dependent outcome.
    bench.bypass_by_policy = True
    await setup_block(bench, profiles)
    return bench


async def setup_block(bench, profiles):
    await standard_setup(bench, profiles, ring_log2=RING_LOG2, consumer=False)
    bench.consumer = cocotb.start_soon(bench.run_consumer(period=CONSUMER_PERIOD))


def outcome_summary(bench):
    """Words by code size, outcome in the model and STATUS, for the log."""
    kinds = {}
    for word in bench.model.words:
        record = word.seen if getattr(word, "seen", None) is not None else word.record
        key = f"{'short' if word.profile.n <= 8 else 'long'}/{word.outcome or 'none'}/{record.status}"
        kinds[key] = kinds.get(key, 0) + 1
    return dict(sorted(kinds.items()))


def short_word_kinds(bench):
    """Short words that escalated, and short words that failed on the hard path without escalating."""
    words = [word for word in bench.model.words if word.profile.index in SHORT]
    escalated = [word for word in words if word.escalated]
    failed = [word for word in words if not word.escalated and word.record.status == STATUS_FAILED
              and word.record.path == PATH_HARD]
    return escalated, failed


async def run_traffic(bench, label, profiles, seed, short_runs, run_length, beyond_share, erase=False,
                      longs=(0, 1, 2), traffic=None, log=None, during=None, report=None, extra_checks=None,
                      finish=None):
    """Queue the frames, drain, and check order, records, slots and counters.

    ``traffic`` and ``log`` may come from the caller when frames were queued
    before, and every frame of ``traffic`` must then be taken too. ``during``
    runs once the frames are queued, and ``finish`` replaces the bench's final
    checks.
    """
    dut = bench.dut
    log = log or SofLog(bench)
    traffic = traffic or MixedTraffic(bench, profiles, seed, erase=erase)
    order = mixed_order(np.random.default_rng(seed + 1), short_runs, run_length, longs)
    start = bench.cycle
    frames = traffic.send(order, beyond_share)
    if during is not None:
        await during(frames)
    await bench.drain(bound=20000)

    bench.check([(tag, index) for tag, index, _ in log.frames] == [(frame.tag, frame.index)
                                                                     for frame in traffic.frames],
                "the frames taken are not the frames sent")
    words = check_order(bench, log, profiles)
    checked = check_sent_messages(bench, traffic.planned())
    escalated, failed = short_word_kinds(bench)
    bench.check(escalated and failed, f"stimulus: {len(escalated)} short words escalated, {len(failed)} failed "
                f"on the hard path")
    dut._log.info("%s: %d frames, %d words, %d planned past the hard path's reach, %d slots compared with the "
                  "message sent", label, len(traffic.frames), words, traffic.beyond, checked)
    dut._log.info("%s outcomes %s", label, outcome_summary(bench))
    if extra_checks is not None:
        extra_checks(bench, traffic)
    if report is not None:
        report(bench, frames, start)
    await (finish or bench.finish)()
