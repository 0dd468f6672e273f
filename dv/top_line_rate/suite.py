# Line rate with copies per tag and on short codes, on the shared cbt_top build
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_copies_rate", "test_short_codes_rate", "test_response_delay_rate"]
TIMEOUT_S = 6000

# The output DMA falls behind RS(3,1), and RS(4,2) with late responses (README, known issues). The delays
# are in cycles after the immediate response, and at seed 1 these fail at both sizes.
late_delays = {
    (3, 1, 1): [0, 1, 3, 6, *range(8, 21)],
    (3, 1, 8): [0, 3, 4, 6, *range(8, 21)],
    (4, 2, 1): [20],
}
KNOWN_FAIL = ["test_short_rs3_1_depth1", "test_short_rs3_1_depth8"] + [
    f"test_response_rs{n}_{k}_depth{depth}_delay{delay:02d}"
    for (n, k, depth), delays in late_delays.items() for delay in delays
]
