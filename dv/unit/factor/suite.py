TOPLEVEL = "tb_factor"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_factor_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_gf_inv.sv",
    "rtl/cbt_kes_pe.sv",
    "rtl/cbt_kes.sv",
    "rtl/cbt_ram_sp.sv",
    "rtl/cbt_ram_1r1w.sv",
    "rtl/cbt_fifo.sv",
    "rtl/cbt_factor_roots.sv",
    "rtl/cbt_factor.sv",
    "rtl/cbt_rebuild.sv",
    "rtl/cbt_select.sv",
    "rtl/cbt_extrinsic.sv",
    "rtl/cbt_soft_release.sv",
    "rtl/sva/cbt_kes_sva.sv",
    "rtl/sva/cbt_fifo_sva.sv",
    "rtl/sva/cbt_ram_sva.sv",
    "rtl/sva/cbt_factor_sva.sv",
    "rtl/sva/cbt_select_sva.sv",
    "rtl/sva/cbt_rebuild_sva.sv",
    "rtl/sva/cbt_soft_release_sva.sv",
    "rtl/sva/cbt_extrinsic_sva.sv",
    "dv/unit/factor/tb_factor.sv",
]
MODULES = ["test_factor", "test_select"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 1800
