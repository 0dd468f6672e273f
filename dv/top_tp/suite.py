TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_tp_rate", "test_tp_overload", "test_tp_ext"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
