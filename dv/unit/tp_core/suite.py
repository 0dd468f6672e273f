TOPLEVEL = "tb_tp_core"
SOURCES = [
    "rtl/cbt_tp_load.f",
    "rtl/cbt_tp_delta.f",
    "rtl/cbt_tp_patterns.f",
    "rtl/cbt_tp_collect.f",
    "rtl/sva/cbt_tp_load_sva.sv",
    "rtl/sva/cbt_tp_delta_sva.sv",
    "rtl/sva/cbt_tp_patterns_sva.sv",
    "rtl/sva/cbt_tp_collect_sva.sv",
    "dv/unit/tp_core/tb_tp_core.sv",
]
MODULES = ["test_tp_core"]
SIMS = ["poppy", "verilator"]
KNOWN_FAIL = []
