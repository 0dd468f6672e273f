TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_erase", "test_erase_faults", "test_erase_line_rate"]
TIMEOUT_S = 3000
# The block does not follow the erasure guard of doc/interface.rst yet, and
# these tests send words that it decides: one correction outside the erasures
# at f = n - k - 2 (screen, extrinsic), and engine winners beyond
# n - k - 2 - f (soft rules, line rate)
KNOWN_FAIL = ["test_erase_screen", "test_erase_soft_rules", "test_erase_extrinsic",
              "test_erase_line_rate_255_223_depth8", "test_erase_line_rate_255_223_depth8_extrinsic"]
