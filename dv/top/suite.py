# The parity and flush tests of dv/top run beside these in top_parity and top_flush
TOPLEVEL = "cbt_top"
SOURCES = ["rtl/cbt_top.f", "rtl/sva.f"]
MODULES = [
    "test_top_regs",
    "test_top_encoder",
    "test_top_hard",
    "test_top_line_rate",
    "test_top_stalls",
    "test_top_bus_errors",
    "test_top_frames",
    "test_top_reset",
    "test_top_flush_smoke",
    "test_top_irq",
    "test_top_cover",
    "test_top_soft_ready",
]
TIMEOUT_S = 3000
KNOWN_FAIL = []
