TOPLEVEL = "tb_syndrome"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_syndrome.sv",
    "rtl/sva/cbt_syndrome_sva.sv",
    "dv/unit/syndrome/tb_syndrome.sv",
]
MODULES = ["test_syndrome"]
SIMS = ["poppy", "verilator"]
