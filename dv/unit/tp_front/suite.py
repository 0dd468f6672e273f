TOPLEVEL = "tb_tp_front"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_tp_pkg.sv",
    "rtl/cbt_tp_load.sv",
    "rtl/cbt_tp_delta.sv",
    "rtl/sva/cbt_tp_load_sva.sv",
    "rtl/sva/cbt_tp_delta_sva.sv",
    "dv/unit/tp_front/tb_tp_front.sv",
]
MODULES = ["test_tp_front"]
SIMS = ["poppy", "verilator"]
KNOWN_FAIL = []
