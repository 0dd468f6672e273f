rtl/sva/cbt_chien_sva.sv
rtl/sva/cbt_combine_sva.sv
rtl/sva/cbt_combine_write_sva.sv
rtl/sva/cbt_correct_sva.sv
rtl/sva/cbt_correct_decide_sva.sv
rtl/sva/cbt_deinterleave_sva.sv
rtl/sva/cbt_dma_pack_sva.sv
rtl/sva/cbt_encoder_sva.sv
rtl/sva/cbt_ext_pack_sva.sv
rtl/sva/cbt_esc_sched_sva.sv
rtl/sva/cbt_factor_sva.sv
rtl/sva/cbt_fifo_sva.sv
rtl/sva/cbt_flush_sva.sv
rtl/sva/cbt_ingest_sva.sv
rtl/sva/cbt_interp_sva.sv
rtl/sva/cbt_irq_sva.sv
rtl/sva/cbt_kes_sva.sv
rtl/sva/cbt_mult_assign_sva.sv
rtl/sva/cbt_mult_limit_sva.sv
rtl/sva/cbt_out_dma_sva.sv
rtl/sva/cbt_ram_sva.sv
rtl/sva/cbt_reencode_sva.sv
rtl/sva/cbt_rebuild_sva.sv
rtl/sva/cbt_reg_slice_sva.sv
rtl/sva/cbt_regs_sva.sv
rtl/sva/cbt_rel_frontend_sva.sv
rtl/sva/cbt_rel_sort_sva.sv
rtl/sva/cbt_retention_sva.sv
rtl/sva/cbt_rob_formal_sva.sv
rtl/sva/cbt_rob_sva.sv
rtl/sva/cbt_select_sva.sv
rtl/sva/cbt_seq_window_sva.sv
rtl/sva/cbt_soft_table_sva.sv
rtl/sva/cbt_soft_rows_sva.sv
rtl/sva/cbt_soft_feed_sva.sv
rtl/sva/cbt_soft_chunks_sva.sv
rtl/sva/cbt_soft_release_sva.sv
rtl/sva/cbt_soft_engine_sva.sv
rtl/sva/cbt_syndrome_sva.sv
rtl/sva/cbt_word_entry_sva.sv
rtl/sva/cbt_extrinsic_sva.sv
rtl/sva/cbt_tp_load_sva.sv
rtl/sva/cbt_tp_delta_sva.sv
rtl/sva/cbt_tp_patterns_sva.sv
rtl/sva/cbt_tp_collect_sva.sv
rtl/sva/cbt_tp_release_sva.sv
rtl/sva/cbt_tp_sva.sv
