# Line rate with copies per tag and on short codes, on the shared cbt_top build
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_copies_rate", "test_short_codes_rate"]
TIMEOUT_S = 6000
KNOWN_FAIL = [
    # Combined copies at line rate: the frame latency of each tag grows by 5 cycles for every copy after the
    # first and passes the 600 cycles of use case 3 from the seventh tag with two copies
    "test_copies_two_per_tag",
    "test_copies_three_per_tag",
    "test_copies_four_per_tag",
    "test_copies_two_per_tag_no_extrinsic",
    "test_copies_two_per_tag_list_size_zero",
    "test_copies_two_per_tag_no_fallback",
    # Short codes: the soft input takes a beat in fewer than 98% of cycles, under the one symbol per cycle
    # required for every code a profile accepts
    "test_short_rs16_8_depth8",
    "test_short_rs16_8_depth1",
    "test_short_rs16_14_depth8",
    "test_short_rs32_16_depth1",
    "test_short_rs32_30_depth8",
    "test_short_rs33_1_depth4",
    "test_short_rs40_8_depth8",
    "test_short_rs48_16_depth8",
    "test_short_rs3_1_depth1",
    "test_short_rs3_1_depth8",
    "test_short_rs4_2_depth1",
    "test_short_rs8_4_depth2",
]
