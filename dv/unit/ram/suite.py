TOPLEVEL = "tb_ram"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_ram_sp.sv",
    "rtl/cbt_ram_1r1w.sv",
    "rtl/sva/cbt_ram_sva.sv",
    "dv/unit/ram/tb_ram.sv",
]
MODULES = ["test_ram"]
PARAMETERS = {"WIDTH": 13, "DEPTH": 40}
SIMS = ["poppy", "verilator"]
