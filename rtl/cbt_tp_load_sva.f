rtl/sva/cbt_tp_load_sva.sv
