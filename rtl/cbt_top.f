rtl/cbt_pkg.sv
rtl/cbt_gf_pkg.sv
rtl/cbt_soft_pkg.sv
rtl/cbt_reencode_pkg.sv
rtl/cbt_interp_pkg.sv
rtl/cbt_factor_pkg.sv
rtl/cbt_soft_engine_pkg.sv
rtl/cbt_tp_pkg.sv
rtl/cbt_gf_mul.sv
rtl/cbt_gf_inv.sv
rtl/cbt_ram_sp.sv
rtl/cbt_ram_1r1w.sv
rtl/cbt_fifo.sv
rtl/cbt_reg_slice.sv
rtl/cbt_reset_sync.sv
rtl/cbt_profile_compile.sv
rtl/cbt_irq.sv
rtl/cbt_stats.sv
rtl/cbt_regs.sv
rtl/cbt_encoder.sv
rtl/cbt_ingest.sv
rtl/cbt_deinterleave.sv
rtl/cbt_combine_read.sv
rtl/cbt_combine_write.sv
rtl/cbt_combine.sv
rtl/cbt_word_entry.sv
rtl/cbt_retention.sv
rtl/cbt_syndrome.sv
rtl/cbt_kes_pe.sv
rtl/cbt_kes.sv
rtl/cbt_chien.sv
rtl/cbt_hard_buf.sv
rtl/cbt_correct_decide.sv
rtl/cbt_correct.sv
rtl/cbt_rel_frontend.sv
rtl/cbt_rel_sort.sv
rtl/cbt_mult_limit.sv
rtl/cbt_mult_queue.sv
rtl/cbt_mult_assign.sv
rtl/cbt_reencode_chain.sv
rtl/cbt_reencode.sv
rtl/cbt_interp_weight.sv
rtl/cbt_interp.sv
rtl/cbt_factor_roots.sv
rtl/cbt_factor.sv
rtl/cbt_rebuild.sv
rtl/cbt_select.sv
rtl/cbt_soft_table.sv
rtl/cbt_soft_rows.sv
rtl/cbt_soft_feed.sv
rtl/cbt_soft_chunks.sv
rtl/cbt_soft_release.sv
rtl/cbt_soft_engine.sv
rtl/cbt_esc_sched.sv
rtl/cbt_tp_load.sv
rtl/cbt_tp_delta.sv
rtl/cbt_tp_patterns.sv
rtl/cbt_tp_collect.sv
rtl/cbt_tp_release.sv
rtl/cbt_tp.sv
rtl/cbt_dma_pack.sv
rtl/cbt_ext_pack.sv
rtl/cbt_ext_queue.sv
rtl/cbt_seq_window.sv
rtl/cbt_rob.sv
rtl/cbt_out_dma.sv
rtl/cbt_flush.sv
rtl/cbt_top.sv
rtl/cbt_extrinsic.sv
