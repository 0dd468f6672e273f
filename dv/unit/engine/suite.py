# The abort and parity tests of test_engine run beside these in engine_faults
# (dv/split_suites.py)
TOPLEVEL = "tb_engine"
SOURCES = [
    "rtl/cbt_soft_units.f",
    "rtl/sva/cbt_rel_frontend_sva.sv",
    "rtl/sva/cbt_rel_sort_sva.sv",
    "rtl/sva/cbt_mult_assign_sva.sv",
    "rtl/sva/cbt_mult_limit_sva.sv",
    "rtl/sva/cbt_reencode_sva.sv",
    "rtl/sva/cbt_interp_sva.sv",
    "rtl/sva/cbt_kes_sva.sv",
    "rtl/sva/cbt_fifo_sva.sv",
    "rtl/sva/cbt_ram_sva.sv",
    "rtl/sva/cbt_factor_sva.sv",
    "rtl/sva/cbt_select_sva.sv",
    "rtl/sva/cbt_rebuild_sva.sv",
    "rtl/sva/cbt_soft_table_sva.sv",
    "rtl/sva/cbt_soft_rows_sva.sv",
    "rtl/sva/cbt_soft_feed_sva.sv",
    "rtl/sva/cbt_soft_chunks_sva.sv",
    "rtl/sva/cbt_soft_release_sva.sv",
    "rtl/sva/cbt_extrinsic_sva.sv",
    "rtl/sva/cbt_soft_engine_sva.sv",
    "dv/unit/engine/tb_engine.sv",
]
MODULES = ["test_engine_home"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 3000
