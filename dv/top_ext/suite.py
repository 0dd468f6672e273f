TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = ["test_ext_hard", "test_ext_soft", "test_ext_stream"]
TIMEOUT_S = 3000
# The block stops with an escalated word's engine release outstanding while
# the consumer trails 40 records behind on a ring of 64
KNOWN_FAIL = ["test_ext_ring_wrap_lagging_consumer"]
