"""Short codes with erasure flags at their largest ERASE_MAX, mixed with long codes that ignore the flag."""

import cocotb

from mixed_bench import mixed_bench, run_traffic
from mixed_stimulus import ERASE_PROFILES, SHORT, check_erase_limits
from model.hard import STATUS_OK
from sizes import scaled

SHORT_RUNS = scaled(16, 4)
RUN_LENGTH = 6
BEYOND_SHARE = 0.15


def erasure_checks(bench, traffic):
    check_erase_limits(bench, traffic.planned())
    words = [word for word in bench.model.words if word.profile.index in SHORT]
    corrected = [word for word in words if word.erased and word.record.status == STATUS_OK]
    limited = [word for word in words if word.record.erase_limit]
    bench.dut._log.info("MIXED erasures: %d short words with erasures, %d of them OK, %d over ERASE_MAX",
                        sum(1 for word in words if word.erased), len(corrected), len(limited))
    bench.check(corrected and limited, f"stimulus: {len(corrected)} short words OK with erasures, {len(limited)} "
                f"over ERASE_MAX")


@cocotb.test()
async def test_mixed_erasures(dut):
    bench = await mixed_bench(dut, ERASE_PROFILES, stall=0.1, b_latency=2)
    await run_traffic(bench, "MIXED erasures", ERASE_PROFILES, 4201, SHORT_RUNS, RUN_LENGTH, BEYOND_SHARE,
                      erase=True, extra_checks=erasure_checks)
