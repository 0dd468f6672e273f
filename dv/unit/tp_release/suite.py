TOPLEVEL = "tb_tp_release"
SOURCES = [
    "rtl/cbt_tp_release.f",
    "rtl/cbt_tp_release_sva.f",
    "dv/unit/tp_release/tb_tp_release.sv",
]
MODULES = ["test_tp_release"]
SIMS = ["poppy", "verilator"]
KNOWN_FAIL = []
