TOPLEVEL = "tb_encoder"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_profile_compile.sv",
    "rtl/cbt_stats.sv",
    "rtl/cbt_irq.sv",
    "rtl/cbt_regs.sv",
    "rtl/cbt_reg_slice.sv",
    "rtl/cbt_encoder.sv",
    "rtl/sva/cbt_regs_sva.sv",
    "rtl/sva/cbt_reg_slice_sva.sv",
    "rtl/sva/cbt_encoder_sva.sv",
    "dv/unit/encoder/tb_encoder.sv",
]
MODULES = ["test_encoder"]
SIMS = ["poppy", "verilator"]
