TOPLEVEL = "tb_fifo"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_fifo.sv",
    "rtl/cbt_reg_slice.sv",
    "rtl/cbt_reset_sync.sv",
    "rtl/sva/cbt_fifo_sva.sv",
    "rtl/sva/cbt_reg_slice_sva.sv",
    "dv/unit/fifo/tb_fifo.sv",
]
MODULES = ["test_fifo"]
PARAMETERS = {"WIDTH": 16, "DEPTH": 5, "SMALL_DEPTH": 2}
SIMS = ["poppy", "verilator"]
