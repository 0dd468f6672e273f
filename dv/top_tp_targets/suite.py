TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_targets_rate", "test_targets_soft_pass", "test_targets_setup"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
