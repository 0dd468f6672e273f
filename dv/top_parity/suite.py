# The parity tests of dv/top, split from top so that they run beside it
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_parity", "test_parity_rows"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
