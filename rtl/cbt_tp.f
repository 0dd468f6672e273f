rtl/cbt_pkg.sv
rtl/cbt_gf_pkg.sv
rtl/cbt_tp_pkg.sv
rtl/cbt_gf_mul.sv
rtl/cbt_gf_inv.sv
rtl/cbt_ram_sp.sv
rtl/cbt_ram_1r1w.sv
rtl/cbt_fifo.sv
rtl/cbt_kes_pe.sv
rtl/cbt_kes.sv
rtl/cbt_chien.sv
rtl/cbt_extrinsic.sv
rtl/cbt_tp_load.sv
rtl/cbt_tp_delta.sv
rtl/cbt_tp_patterns.sv
rtl/cbt_tp_collect.sv
rtl/cbt_tp_release.sv
rtl/cbt_tp.sv
