"""Extrinsic output of hard-final words: BETA values, odd and short codes, profiles mixed, copies."""

import cocotb
import numpy as np

import ext_stimulus as stim
from model.hard import STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields

from tb import start_bench, standard_setup

HARD_SHAPES = {
    0: ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=4, ext_en=1, beta=0),
    1: ProfileFields(poly=0x2B, fcr=1, n=41, k=33, depth=3, ext_en=1, beta=1),
    2: ProfileFields(poly=0x4D, fcr=112, n=64, k=48, depth=2, ext_en=1, beta=64),
    3: ProfileFields(poly=0x63, fcr=200, n=7, k=3, depth=8, ext_en=1, beta=127),
    4: ProfileFields(poly=0x87, fcr=5, n=40, k=32, depth=2, ext_en=0, beta=90),
    5: ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=1, ext_en=1, beta=37),
    6: ProfileFields(poly=0xE7, fcr=3, n=33, k=25, depth=1, ext_en=1, beta=127),
    7: ProfileFields(poly=0x71, fcr=254, n=24, k=22, depth=5, ext_en=0, beta=0),
}


def ext_words(bench):
    return [w for w in bench.model.words if w.profile.ext_en]


def summary(bench):
    ok = [w for w in ext_words(bench) if w.record.status == STATUS_OK]
    failed = [w for w in ext_words(bench) if w.record.status == STATUS_FAILED]
    return ok, failed


@cocotb.test()
async def test_ext_hard_beta_and_shapes(dut):
    """Hard-final words at BETA 0, 1, 37, 64 and 127, n from 7 to 255 (odd and even), words past t,
    and two profiles without EXT_EN in the same stream."""
    bench = await start_bench(dut, soft_pause=0.1, stall=0.05)
    await standard_setup(bench, HARD_SHAPES)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    tag = 0x200
    for round_ in range(2):
        for index, fields in HARD_SHAPES.items():
            if fields.n == 255 and round_:
                continue
            t = (fields.n - fields.k) // 2
            words = []
            for cw in range(fields.depth):
                errors = int(rng.integers(0, t + 1)) if cw % 3 != 2 else int(rng.integers(t + 1, 2 * t + 2))
                words.append(stim.planted(fields, rng, min(errors, fields.n)))
            tag = stim.send_words(bench, index, fields, words, tag)
    await bench.drain(bound=20000)

    ok, failed = summary(bench)
    dut._log.info("extrinsic words: %d OK, %d FAILED, %d slots checked", len(ok), len(failed), bench.ext_checked)
    bench.check(len(ok) >= 20 and failed, f"stimulus: {len(ok)} OK and {len(failed)} FAILED extrinsic words")
    betas = {w.profile.beta for w in ok}
    bench.check({0, 1, 64, 127} <= betas, f"stimulus: OK extrinsic words only at BETA {sorted(betas)}")
    bench.check(any(w.profile.n % 2 for w in ok) and any(w.profile.n == 255 for w in ok),
                "stimulus: no OK word of an odd n or of n 255")
    await bench.finish()


@cocotb.test()
async def test_ext_hard_copies_extreme_lambda(dut):
    """Frames sent as 2 and 4 copies: sums of -128 and +124 on hard-final words, where the value is
    s BETA and lambda is not subtracted."""
    fields = ProfileFields(poly=0x2B, fcr=9, n=25, k=17, depth=2, ext_en=1, beta=100)
    other = fields.with_(beta=5)
    bench = await start_bench(dut, soft_pause=0.05)
    await standard_setup(bench, {9: fields, 10: other})
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    tag = 0x300
    for copies in (4, 2, 4, 1):
        index, shape = (9, fields) if copies != 2 else (10, other)
        words = []
        for cw in range(shape.depth):
            sent = stim.codeword(shape, rng)
            llrs = stim.signed(sent, np.full((shape.n, 8), 32))
            # codeword 0 has weak errors within t, codeword 1 reliable ones that the screen stops
            magnitude = 2 if cw == 0 else 32
            for position in rng.choice(shape.n, int(rng.integers(1, 4)), replace=False):
                llrs[position] = stim.signed([int(sent[position]) ^ 0xA5], np.full((1, 8), magnitude))[0]
            words.append(llrs)
        tag = stim.send_words(bench, index, shape, words, tag, copies=copies)
    await bench.drain(bound=20000)

    extremes = [w for w in ext_words(bench) if w.record.status == STATUS_OK and w.record.copies == 4
                and (w.llrs == -128).any() and (w.llrs == 124).any()]
    bench.check(len(extremes) >= 2, f"stimulus: {len(extremes)} OK words with sums -128 and +124")
    await bench.finish()
