# The flush tests of dv/top, split from top so that they run beside it
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_flush"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
