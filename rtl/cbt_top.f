rtl/cbt_pkg.sv
rtl/cbt_gf_pkg.sv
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
rtl/cbt_combine.sv
rtl/cbt_word_entry.sv
rtl/cbt_retention.sv
rtl/cbt_syndrome.sv
rtl/cbt_kes_pe.sv
rtl/cbt_kes.sv
rtl/cbt_chien.sv
rtl/cbt_hard_buf.sv
rtl/cbt_correct.sv
rtl/cbt_dma_pack.sv
rtl/cbt_rob.sv
rtl/cbt_out_dma.sv
rtl/cbt_top.sv
