# The random extrinsic tests, split from top_ext so that they run beside its
# other tests
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_ext_random"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
