# One long soft-path test, split from top_soft (dv/split_suites.py), and the
# erasure cases of the same requirement
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_soft_wrong_word", "test_erase_wrong_word"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
