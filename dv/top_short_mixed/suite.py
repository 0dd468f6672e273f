# Short codes mixed with long ones back to back, on the shared cbt_top build
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_mixed", "test_mixed_erase", "test_mixed_reset", "test_mixed_flush"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
