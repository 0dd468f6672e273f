TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_erase", "test_erase_faults", "test_erase_line_rate"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
