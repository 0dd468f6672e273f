rtl/sva/cbt_fifo_sva.sv
rtl/sva/cbt_kes_sva.sv
rtl/sva/cbt_chien_sva.sv
rtl/sva/cbt_extrinsic_sva.sv
rtl/sva/cbt_tp_load_sva.sv
rtl/sva/cbt_tp_delta_sva.sv
rtl/sva/cbt_tp_patterns_sva.sv
rtl/sva/cbt_tp_collect_sva.sv
rtl/sva/cbt_tp_release_sva.sv
rtl/sva/cbt_tp_sva.sv
