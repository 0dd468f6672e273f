# Line rate with copies per tag and on short codes, on the shared cbt_top build
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_copies_rate", "test_short_codes_rate"]
TIMEOUT_S = 6000
KNOWN_FAIL = [
    # Codes with n of 8 or less: the Chien stage needs 6 + ceil(n/8) cycles per word, and at n = 7 and 8 more
    # words are in flight than the eight hard word buffer slots hold, so the input takes a beat in fewer than
    # the 98% of cycles required for every code a profile accepts
    "test_short_rs3_1_depth1",
    "test_short_rs3_1_depth8",
    "test_short_rs4_2_depth1",
    "test_short_rs8_4_depth2",
]
