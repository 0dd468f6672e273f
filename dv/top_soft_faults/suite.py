# One long soft-path test, split from top_soft (dv/split_suites.py)
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_soft_faults"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
