rtl/cbt_pkg.sv
rtl/cbt_soft_pkg.sv
rtl/cbt_ram_sp.sv
rtl/cbt_ram_1r1w.sv
rtl/cbt_rel_frontend.sv
rtl/cbt_rel_sort.sv
rtl/cbt_mult_limit.sv
rtl/cbt_mult_queue.sv
rtl/cbt_mult_assign.sv
