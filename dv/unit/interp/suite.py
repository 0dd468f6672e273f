TOPLEVEL = "tb_interp"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_soft_pkg.sv",
    "rtl/cbt_interp_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_gf_inv.sv",
    "rtl/cbt_interp_weight.sv",
    "rtl/cbt_interp.sv",
    "rtl/sva/cbt_interp_sva.sv",
    "dv/unit/interp/tb_interp.sv",
]
MODULES = ["test_interp"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 1800
