TOPLEVEL = "tb_ext"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_extrinsic.sv",
    "rtl/sva/cbt_extrinsic_sva.sv",
    "dv/unit/ext/tb_ext.sv",
]
MODULES = ["test_ext"]
PARAMETERS = {"TAG_BITS": 16}
SIMS = ["poppy", "verilator"]
