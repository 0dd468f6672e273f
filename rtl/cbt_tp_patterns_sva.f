rtl/sva/cbt_tp_patterns_sva.sv
