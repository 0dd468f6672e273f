TOPLEVEL = "tb_ingest"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_fifo.sv",
    "rtl/cbt_ram_sp.sv",
    "rtl/cbt_ram_1r1w.sv",
    "rtl/cbt_ingest.sv",
    "rtl/cbt_deinterleave.sv",
    "rtl/cbt_reg_slice.sv",
    "rtl/cbt_combine_read.sv",
    "rtl/cbt_combine_write.sv",
    "rtl/cbt_combine.sv",
    "rtl/sva/cbt_fifo_sva.sv",
    "rtl/sva/cbt_ram_sva.sv",
    "rtl/sva/cbt_ingest_sva.sv",
    "rtl/sva/cbt_deinterleave_sva.sv",
    "rtl/sva/cbt_reg_slice_sva.sv",
    "rtl/sva/cbt_combine_sva.sv",
    "rtl/sva/cbt_combine_write_sva.sv",
    "dv/unit/ingest/tb_ingest.sv",
]
MODULES = ["test_ingest"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 1200
