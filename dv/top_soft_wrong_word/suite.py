# One long soft-path test, split from top_soft (dv/split_suites.py), and the
# erasure cases of the same requirement
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_soft_wrong_word", "test_erase_wrong_word"]
TIMEOUT_S = 3000
# Two unflagged wrong symbols beside ERASE_MAX erasures: the model itself releases
# a wrong word for a few percent of them (doc/interface.rst, Erasure limit)
KNOWN_FAIL = ["test_erase_wrong_word_two_unflagged"]
