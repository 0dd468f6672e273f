rtl/cbt_pkg.sv
rtl/cbt_gf_pkg.sv
rtl/cbt_tp_pkg.sv
rtl/cbt_gf_mul.sv
rtl/cbt_gf_inv.sv
rtl/cbt_ram_1r1w.sv
rtl/cbt_fifo.sv
rtl/cbt_kes_pe.sv
rtl/cbt_kes.sv
rtl/cbt_chien.sv
rtl/cbt_tp_patterns.sv
