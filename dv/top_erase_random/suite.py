# Random traffic with erasure-enabled profiles and random lock losses
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_erase_random"]
TIMEOUT_S = 3000
KNOWN_FAIL = []
