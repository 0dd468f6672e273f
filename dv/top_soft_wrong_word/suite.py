# One long soft-path test, split from top_soft (dv/split_suites.py), and the
# erasure cases of the same requirement
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_soft_wrong_word", "test_erase_wrong_word"]
TIMEOUT_S = 3000
# The block does not yet follow the erasure guard of doc/interface.rst: at
# f = n - k - 2 it still corrects a symbol outside the erasures (and so
# releases words one weak symbol from another codeword), and its engines and
# fallback keep codewords beyond n - k - 2 - f
KNOWN_FAIL = ["test_erase_wrong_word_within_limit", "test_erase_wrong_word_two_unflagged",
              "test_erase_guard_reported_word", "test_erase_guard_engine_beyond_g",
              "test_erase_guard_fallback_beyond_g"]
