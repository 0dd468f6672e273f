"""The dv/top bench for the soft-path tests.

The bench lives in dv/top/tb.py and is imported, not copied. It models the
block with soft engines: two data writes per escalated word, the admissible
write sequences of each outcome, outcomes that depend on timing (bypass,
timeout) and final checks that compare WORDS_ESCALATED and WORDS_SCREENED.
This module keeps the soft-path tests' names for it and their helpers.
"""

import sys
from functools import lru_cache
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

import tb  # noqa: E402
from model.hard import PATH_SOFT  # noqa: E402
from model.records import FLAG_TIMEOUT  # noqa: E402
from tb import Bench, burst_message  # noqa: E402,F401

WATCHDOG = tb.WATCHDOG

# galois runs in pure Python here. Compiling its kernels takes longer in every
# process than the few hundred words a test encodes or checks, and the results
# are the same.
GALOIS_COMPILE = "python-calculate"


class SoftBench(Bench):
    """The dv/top bench, which has the soft engines in its model."""


async def start_soft_bench(dut, **options):
    bench = SoftBench(dut, **options)
    await bench.start()
    return bench


@lru_cache(maxsize=None)
def reference_code(poly, fcr, n, k):
    """galois codec of the mother code of RS(n, k), for checks that do not use the model."""
    import galois

    gf = galois.GF(2**8, irreducible_poly=0x100 | poly, compile=GALOIS_COMPILE)
    return galois.ReedSolomon(255, 255 - (n - k), c=fcr, field=gf, alpha=gf(2)), gf


def escalated(bench):
    return [w for w in bench.model.words if w.escalated]


def soft_path(word):
    return word.record.path == PATH_SOFT


def timed_out(word):
    return bool(word.record.flags & FLAG_TIMEOUT)


async def wait_cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)


def start_consumer(bench, period=16, lag=0):
    bench.consumer = cocotb.start_soon(bench.run_consumer(period, lag))
    return bench.consumer
