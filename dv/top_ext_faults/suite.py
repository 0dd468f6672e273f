TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = [
    "test_ext_parity",
    "test_ext_flush_reset",
    "test_ext_bus",
    "test_ext_line_rate",
]
TIMEOUT_S = 3000
KNOWN_FAIL = []
