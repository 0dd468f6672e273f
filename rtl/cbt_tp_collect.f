rtl/cbt_pkg.sv
rtl/cbt_tp_pkg.sv
rtl/cbt_tp_collect.sv
