"""Random traffic with random lock losses on profiles with and without ERASE_EN, from fixed seeds."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_erase"))

import erase_stimulus  # noqa: E402,F401  (puts dv/top on the path)
from erase_stimulus import FramePlan, reach  # noqa: E402
from model.hard import STATUS_OK  # noqa: E402
from model.top_model import flag_beats  # noqa: E402

from random_traffic import copy_sequence, random_profile  # noqa: E402
from sizes import scaled  # noqa: E402
from tb import start_bench, standard_setup  # noqa: E402

KINDS = ("short", "short", "short", "short", "k_one", "short", "any")
# frames a seed: 16 in CI, 60 in make regress
FRAMES = scaled(60, 16)
# a volume of OK words with erasures, 4 in CI and 10 in make regress
ERASED_OK_LEAST = scaled(10, 4)


def erase_profiles(rng):
    """Seven profiles, n mostly 24 to 64, about three in four with ERASE_EN at a random ERASE_MAX."""
    profiles = {}
    for index, kind in enumerate(KINDS):
        fields = random_profile(rng, kind)
        if kind == "any":
            # a longer word escalates at list size 1 at most, so that the run stays short
            fields = fields.with_(depth=1, max_list=min(fields.max_list, 1))
        nk = fields.n - fields.k
        erase_en = int(rng.random() < 0.75 or index == 0)
        erase_max = rng.choice((0, nk - 2, rng.randint(0, nk - 2)))
        if erase_en and rng.random() < 0.3:
            fields = fields.with_(ext_en=1, beta=rng.randrange(128))
        profiles[2 * index] = fields.with_(erase_en=erase_en, erase_max=erase_max)
    return profiles


def random_erase_frame(rng, generator, fields):
    """A frame with zero to two lock losses and, per word, errors from none to past the reach."""
    plan = FramePlan(fields, generator)
    beats = fields.n * fields.depth
    for _ in range(rng.choice((0, 1, 1, 2))):
        length = rng.randint(1, fields.depth * (fields.erase_max + 2))
        plan.erase_burst(rng.randrange(beats), length, noise=rng.random() < 0.8)
    for cw in range(fields.depth):
        f = len(plan.erased_symbols(cw))
        room = fields.n - f
        errors = min(room, rng.choice((0, rng.randint(0, reach(fields, f)), reach(fields, f), reach(fields, f) + 1,
                                       reach(fields, f) + 2)))
        plan.plant(cw, errors, magnitude=rng.choice((1, 2, 4, 31)))
    return plan


async def run_random(dut, seed, frames):
    rng = random.Random(seed)
    generator = np.random.default_rng(seed)
    bench = await start_bench(dut, seed=seed, soft_pause=0.1, stall=0.05)
    bench.bypass_by_policy = True
    profiles = erase_profiles(rng)
    await standard_setup(bench, profiles)
    for index, fields in profiles.items():
        dut._log.info("profile %d: %s", index, fields)
    indices = list(profiles)
    for frame in range(frames):
        index = rng.choice(indices)
        fields = profiles[index]
        tag = (seed * 0x100 + frame) & 0xFFFF
        if rng.random() < 0.15:
            # copies with flags of their own: a symbol is erased where every copy was flagged
            beats = copy_sequence(rng, index, fields, tag)
            start = rng.randrange(len(beats))
            flagged = set(range(start, start + rng.randint(1, 3 * fields.depth)))
            bench.send_beats(flag_beats(beats, flagged))
        else:
            random_erase_frame(rng, generator, fields).send(bench, tag=tag, index=index)
    await bench.drain(bound=40000)

    words = bench.model.words
    erased = [w for w in words if w.record.erased]
    limited = [w for w in words if w.record.erase_limit]
    erased_ok = [w for w in erased if w.record.status == STATUS_OK]
    dut._log.info("ERASE_RANDOM seed %d: %d words, %d with erasures (%d OK), %d over ERASE_MAX, %d escalated",
                  seed, len(words), len(erased), len(erased_ok), len(limited), sum(1 for w in words if w.escalated))
    bench.check(len(erased_ok) >= ERASED_OK_LEAST and limited, f"stimulus: {len(erased_ok)} OK words with erasures, "
                f"{len(limited)} over the limit")
    await bench.finish()


@cocotb.test()
async def test_erase_random_seed_5(dut):
    await run_random(dut, 5, FRAMES)


@cocotb.test()
async def test_erase_random_seed_17(dut):
    await run_random(dut, 17, FRAMES)


@cocotb.test()
async def test_erase_random_seed_29(dut):
    await run_random(dut, 29, FRAMES)
