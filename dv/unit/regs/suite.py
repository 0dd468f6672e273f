TOPLEVEL = "tb_regs"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_profile_compile.sv",
    "rtl/cbt_stats.sv",
    "rtl/cbt_irq.sv",
    "rtl/cbt_regs.sv",
    "rtl/sva/cbt_regs_sva.sv",
    "rtl/sva/cbt_irq_sva.sv",
    "dv/unit/regs/tb_regs.sv",
]
MODULES = ["test_regs"]
SIMS = ["poppy", "verilator"]
