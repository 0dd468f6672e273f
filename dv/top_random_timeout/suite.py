# One long random top-level test, split from top_random (dv/split_suites.py)
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_random_timeout"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
