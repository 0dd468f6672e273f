TOPLEVEL = "tb_tp"
SOURCES = [
    "rtl/cbt_tp.f",
    "rtl/cbt_tp_sva.f",
    "dv/unit/tp/tb_tp.sv",
]
MODULES = ["test_tp"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 2400
KNOWN_FAIL = []
