TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_tp_faults"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
