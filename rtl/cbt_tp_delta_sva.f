rtl/sva/cbt_tp_delta_sva.sv
