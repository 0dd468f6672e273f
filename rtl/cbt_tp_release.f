rtl/cbt_pkg.sv
rtl/cbt_gf_pkg.sv
rtl/cbt_tp_pkg.sv
rtl/cbt_gf_mul.sv
rtl/cbt_fifo.sv
rtl/cbt_extrinsic.sv
rtl/cbt_tp_release.sv
