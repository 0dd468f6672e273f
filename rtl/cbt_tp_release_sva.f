rtl/sva/cbt_fifo_sva.sv
rtl/sva/cbt_extrinsic_sva.sv
rtl/sva/cbt_tp_release_sva.sv
