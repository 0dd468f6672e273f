TOPLEVEL = "tb_tp_smoke"
SOURCES = [
    "rtl/cbt_tp.f",
    "rtl/cbt_tp_sva.f",
    "dv/unit/tp_smoke/tb_tp_smoke.sv",
]
MODULES = ["test_tp_smoke"]
SIMS = ["poppy", "verilator"]
KNOWN_FAIL = []
