"""One symbol per cycle on short and small codes: single copies back to back on the hard path."""

import math

import cocotb

from rate_stimulus import WARMUP_FRAMES, run_short_code
from model.profiles import ProfileFields
from sizes import scaled

INPUT_CYCLES = scaled(8000, 2000)
# RS(40,8) at depth 8 held 100% for 14 frames and then fell, so the CI size runs past that
MEASURED_FRAMES = scaled(48, 24)

# (n, k, depth)
CODES = [
    (16, 8, 8), (16, 8, 1), (16, 14, 8), (32, 16, 1), (32, 30, 8), (33, 1, 4), (40, 8, 8), (48, 16, 8),
    (64, 32, 8), (128, 96, 8), (3, 1, 1), (3, 1, 8), (4, 2, 1), (8, 4, 2), (255, 223, 1),
    # n = 9 to 16, which take hard slots
    (9, 1, 1), (9, 1, 8), (9, 3, 1), (9, 3, 8), (10, 2, 1), (10, 2, 8), (11, 1, 1), (11, 1, 8),
    (12, 4, 1), (12, 4, 8), (13, 1, 1), (13, 1, 8), (15, 1, 1), (15, 1, 8), (16, 2, 1), (16, 2, 8),
]


async def run_code(dut, n, k, depth):
    fields = ProfileFields(poly=0x1D, fcr=1, n=n, k=k, depth=depth, budget=256)
    frames = WARMUP_FRAMES + max(MEASURED_FRAMES, math.ceil(INPUT_CYCLES / (n * depth)))
    # every write response as early as the bus allows
    await run_short_code(dut, fields, frames, 0, f"SHORT_RATE RS({n},{k}) depth {depth}")


def code_test(n, k, depth):
    async def run(dut):
        await run_code(dut, n, k, depth)
    run.__name__ = f"test_short_rs{n}_{k}_depth{depth}"
    run.__qualname__ = run.__name__
    return cocotb.test()(run)


for _code in CODES:
    globals()[f"test_short_rs{_code[0]}_{_code[1]}_depth{_code[2]}"] = code_test(*_code)
del _code
