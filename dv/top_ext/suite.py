TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_ext_hard", "test_ext_soft", "test_ext_stream"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
