rtl/sva/cbt_tp_collect_sva.sv
