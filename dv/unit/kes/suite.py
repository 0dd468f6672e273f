TOPLEVEL = "tb_kes"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_kes_pe.sv",
    "rtl/cbt_kes.sv",
    "rtl/sva/cbt_kes_sva.sv",
    "dv/unit/kes/tb_kes.sv",
]
MODULES = ["test_kes"]
SIMS = ["poppy", "verilator"]
