TOPLEVEL = "tb_gf"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_gf_inv.sv",
    "dv/unit/gf/tb_gf.sv",
]
MODULES = ["test_gf"]
PARAMETERS = {"TAG_W": 12}
SIMS = ["poppy", "verilator"]
