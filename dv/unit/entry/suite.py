TOPLEVEL = "tb_entry"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_fifo.sv",
    "rtl/cbt_word_entry.sv",
    "rtl/sva/cbt_fifo_sva.sv",
    "rtl/sva/cbt_word_entry_sva.sv",
    "dv/unit/entry/tb_entry.sv",
]
MODULES = ["test_entry"]
SIMS = ["poppy", "verilator"]
