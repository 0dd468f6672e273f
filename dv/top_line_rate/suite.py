# Line rate with copies per tag and on short codes, on the shared cbt_top build
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_copies_rate", "test_short_codes_rate", "test_response_delay_rate"]
TIMEOUT_S = 6000

KNOWN_FAIL = []
