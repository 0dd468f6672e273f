TOPLEVEL = "tb_sched"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_tp_pkg.sv",
    "rtl/cbt_esc_sched.sv",
    "rtl/sva/cbt_esc_sched_sva.sv",
    "dv/unit/sched/tb_sched.sv",
]
MODULES = ["test_sched"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 900
KNOWN_FAIL = []
