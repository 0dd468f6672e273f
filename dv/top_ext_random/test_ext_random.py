"""Random traffic with the extrinsic output on some profiles, from fixed seeds."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_ext"))

import ext_stimulus  # noqa: E402,F401  (puts dv/top on the path)
from model.hard import STATUS_OK  # noqa: E402

from random_traffic import copy_sequence, random_frame, random_profile  # noqa: E402
from sizes import scaled  # noqa: E402
from tb import start_bench, standard_setup  # noqa: E402

KINDS = ("short", "short", "short", "short", "k_one", "short", "full")
# frames a seed: 40 in make regress, 10 in CI and 6 for seed 11, whose words are the longest
FRAMES = scaled(40, 10)
FRAMES_SEED_11 = scaled(40, 6)


def ext_profiles(rng):
    """Seven profiles, n mostly 24 to 64 and one full length, about two in three with EXT_EN."""
    profiles = {}
    for index, kind in enumerate(KINDS):
        fields = random_profile(rng, kind)
        if kind == "full":
            # one soft pass at most, so that a full-length escalation stays short
            fields = fields.with_(depth=1, max_list=min(fields.max_list, 1))
        ext_en = int(rng.random() < 0.67 or index == 0)
        profiles[2 * index + 1] = fields.with_(ext_en=ext_en, beta=rng.choice((0, 1, 64, 127, rng.randrange(128))))
    return profiles


async def run_random(dut, seed, frames):
    rng = random.Random(seed)
    bench = await start_bench(dut, seed=seed, soft_pause=0.1, stall=0.05)
    # a full escalation queue bypasses words of a profile with OVERLOAD 1, which depends on timing
    bench.bypass_by_policy = True
    profiles = ext_profiles(rng)
    await standard_setup(bench, profiles)
    for index, fields in profiles.items():
        dut._log.info("profile %d: %s", index, fields)
    indices = list(profiles)
    weights = [1 if profiles[i].n == 255 else 6 for i in indices]
    for frame in range(frames):
        index = rng.choices(indices, weights)[0]
        fields = profiles[index]
        tag = (seed * 0x100 + frame) & 0xFFFF
        if fields.n < 255 and rng.random() < 0.2:
            bench.send_beats(copy_sequence(rng, index, fields, tag))
        else:
            bench.send_beats(random_frame(rng, index, fields, tag))
    await bench.drain(bound=40000)

    ext_ok = [w for w in bench.model.words if w.profile.ext_en and w.record.status == STATUS_OK]
    soft_ok = [w for w in ext_ok if w.outcome == "soft"]
    dut._log.info("%d words, %d OK with EXT_EN (%d soft), %d slots checked", len(bench.model.words),
                  len(ext_ok), len(soft_ok), bench.ext_checked)
    bench.check(len(ext_ok) >= 20, f"stimulus: {len(ext_ok)} OK extrinsic words")
    await bench.finish()


@cocotb.test()
async def test_ext_random_seed_11(dut):
    await run_random(dut, 11, FRAMES_SEED_11)


@cocotb.test()
async def test_ext_random_seed_23(dut):
    await run_random(dut, 23, FRAMES)


@cocotb.test()
async def test_ext_random_seed_37(dut):
    await run_random(dut, 37, FRAMES)
