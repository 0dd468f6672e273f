# The combining tests of dv/top, in a suite of their own because the
# RS(255,223) copies run long
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_combine"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
