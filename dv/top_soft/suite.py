TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_top_soft"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
# The suite runs once the soft engines are wired into cbt_top
SIMS = []
