# The random top-level tests, in suites of their own so that they run beside
# the directed ones. dv/split_suites.py says which suite runs each test.
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_random"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
