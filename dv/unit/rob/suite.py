# The extrinsic and flush tests of test_rob run beside these in rob_ext and
# rob_flush (dv/split_suites.py)
TOPLEVEL = "tb_rob"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_fifo.sv",
    "rtl/cbt_reg_slice.sv",
    "rtl/cbt_ram_sp.sv",
    "rtl/cbt_ram_1r1w.sv",
    "rtl/cbt_dma_pack.sv",
    "rtl/cbt_ext_pack.sv",
    "rtl/cbt_ext_queue.sv",
    "rtl/cbt_seq_window.sv",
    "rtl/cbt_out_dma.sv",
    "rtl/cbt_rob.sv",
    "rtl/sva/cbt_fifo_sva.sv",
    "rtl/sva/cbt_reg_slice_sva.sv",
    "rtl/sva/cbt_ram_sva.sv",
    "rtl/sva/cbt_dma_pack_sva.sv",
    "rtl/sva/cbt_ext_pack_sva.sv",
    "rtl/sva/cbt_out_dma_sva.sv",
    "rtl/sva/cbt_seq_window_sva.sv",
    "rtl/sva/cbt_rob_sva.sv",
    "rtl/sva/cbt_rob_formal_sva.sv",
    "dv/unit/rob/tb_rob.sv",
]
MODULES = ["test_rob_home", "test_rob_rate", "test_rob_issue"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 1200
KNOWN_FAIL = [
]
