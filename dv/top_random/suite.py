# The random top-level tests, in a suite of their own so that they run beside
# the directed ones
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_random"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
