TOPLEVEL = "tb_reenc"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_soft_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_reencode_pkg.sv",
    "rtl/cbt_ram_sp.sv",
    "rtl/cbt_ram_1r1w.sv",
    "rtl/cbt_gf_inv.sv",
    "rtl/cbt_reencode_chain.sv",
    "rtl/cbt_reencode.sv",
    "rtl/sva/cbt_reencode_sva.sv",
    "dv/unit/reenc/tb_reenc.sv",
]
MODULES = ["test_reenc"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 1800
