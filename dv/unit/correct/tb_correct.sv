// Testbench top: cbt_chien feeding cbt_correct, with the structs on plain ports
module tb_correct
  import cbt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Solver side and word context
    input  logic                          kes_valid,
    output logic                          kes_ready,
    input  logic [  (NK_MAX+1)*SYM_W-1:0] kes_locator,
    input  logic [      NK_MAX*SYM_W-1:0] kes_evaluator,
    input  logic [              NK_W-1:0] kes_length,
    input  logic [       ERASE_CNT_W-1:0] kes_erasures,
    input  logic [      NK_MAX*SYM_W-1:0] kes_syndromes,
    input  logic [             SYM_W-1:0] prof_poly,
    input  logic [             SYM_W-1:0] prof_fcr,
    input  logic [             POS_W-1:0] prof_n,
    input  logic [             POS_W-1:0] prof_k,
    input  logic [            LIST_W-1:0] prof_max_list,
    input  logic [          TP_ETA_W-1:0] prof_tp_eta,
    input  logic                          prof_ext_en,
    input  logic [            BETA_W-1:0] prof_beta,
    input  logic                          prof_erase_en,
    input  logic [       ERASE_MAX_W-1:0] prof_erase_max,
    input  logic [             SYM_W-1:0] prof_alpha_top,
    input  logic [  RED_CONSTS*SYM_W-1:0] prof_red,
    input  logic [             SYM_W-1:0] prof_alpha_fcr,
    input  logic [             SYM_W-1:0] prof_alpha_1mfcr,
    input  logic [              NK_W-1:0] prof_nk,
    input  logic [               T_W-1:0] prof_t,
    input  logic [      NK_MAX*SYM_W-1:0] prof_roots,
    input  logic [             TAG_W-1:0] word_tag,
    input  logic [            COPY_W-1:0] word_copies,
    input  logic                          word_length_error,
    input  logic                          word_incomplete,
    input  logic                          word_poisoned,
    input  logic [             SEQ_W-1:0] word_seq,
    input  logic [         ROB_IDX_W-1:0] word_rob_idx,
    input  logic [        RET_SLOT_W-1:0] word_ret_slot,
    input  logic [       HARD_SLOT_W-1:0] word_hard_slot,
    // Word entry into the hard word buffer
    input  logic                          hbuf_wr_en,
    input  logic                          hbuf_wr_ring,
    input  logic [       HARD_SLOT_W-1:0] hbuf_wr_slot,
    input  logic [             POS_W-1:0] hbuf_wr_addr,
    input  logic [             SYM_W-1:0] hbuf_wr_hard,
    input  logic [             REL_W-1:0] hbuf_wr_rel,
    input  logic                          hbuf_wr_erased,
    // Retention store
    output logic                          ret_rd_en,
    output logic [        RET_SLOT_W-1:0] ret_rd_slot,
    output logic [             POS_W-1:0] ret_rd_addr,
    input  logic                          ret_rd_valid,
    input  logic [BITS_PER_SYM*LLR_W-1:0] ret_rd_data,
    input  logic                          ret_rd_parity_error,
    // Settings
    input  logic [             REL_W-1:0] screen_thr,
    // Output DMA
    output logic                          dma_valid,
    input  logic                          dma_ready,
    output logic [             SYM_W-1:0] dma_byte,
    output logic                          dma_last,
    output logic [             SEQ_W-1:0] dma_seq,
    output logic [         ROB_IDX_W-1:0] dma_rob_idx,
    // Extrinsic output
    output logic                          ext_valid,
    input  logic                          ext_ready,
    output logic [         EXT_SYM_W-1:0] ext_data,
    output logic                          ext_last,
    output logic [             SEQ_W-1:0] ext_seq,
    output logic [         ROB_IDX_W-1:0] ext_rob_idx,
    // Reorder buffer
    output logic                          rob_valid,
    output logic [         ROB_IDX_W-1:0] rob_rob_idx,
    output logic [        RET_SLOT_W-1:0] rob_ret_slot,
    output logic [                   1:0] rob_status,
    output logic [                   1:0] rob_path,
    output logic [$bits(rec_flags_t)-1:0] rob_flags,
    output logic [             SYM_W-1:0] rob_corrected,
    output logic [            LIST_W-1:0] rob_list_size,
    output logic [            PASS_W-1:0] rob_passes,
    output logic [       ERASE_CNT_W-1:0] rob_erasures,
    output logic                          rob_erase_limit,
    // Escalation
    output logic                          esc_valid,
    input  logic                          esc_ready,
    output logic [             SEQ_W-1:0] esc_seq,
    output logic [        RET_SLOT_W-1:0] esc_ret_slot,
    output logic [                   1:0] esc_reason,
    output logic [$bits(rec_flags_t)-1:0] esc_flags,
    output logic [             SYM_W-1:0] esc_corrected,
    output logic [      NK_MAX*SYM_W-1:0] esc_syndromes,
    output logic [       ERASE_CNT_W-1:0] esc_erasures,
    output logic [            LIST_W-1:0] esc_max_list,
    output logic [          TP_ETA_W-1:0] esc_tp_eta,
    // Credits and statistics
    output logic                          credit_valid,
    output logic [       HARD_SLOT_W-1:0] credit_slot,
    output logic                          ring_valid,
    output logic [             POS_W-1:0] ring_count,
    output logic                          stat_parity_error,
    output logic                          stat_header_parity_error,
    output logic                          stat_word_escalated,
    output logic                          stat_word_screened,
    // Chien output, for latency measurements
    output logic                          chien_valid,
    output logic                          chien_ready,
    output logic                          chien_accepted,
    output logic [              NK_W-1:0] chien_count
);

  word_ctx_t    ctx;
  logic [ROOT_BANK_W-1:0] chien_bank;
  logic       [ERASE_CNT_W-1:0] chien_erasures;
  logic                       chien_clear;
  logic                       root_valid;
  logic [ROOT_BANK_W-1:0] root_bank;
  logic [$clog2(NK_MAX)-1:0]  root_slot;
  logic       [POS_W-1:0]     root_index;
  logic                       value_valid;
  logic [ROOT_BANK_W-1:0] value_bank;
  logic [$clog2(NK_MAX)-1:0]  value_slot;
  gf_t                        value;
  logic                       release_valid;
  logic [ROOT_BANK_W-1:0] release_bank;
  syndromes_t   chien_syndromes;
  word_ctx_t    chien_ctx;
  hard_sym_t    hbuf_wr_data;
  word_result_t result;
  esc_req_t     esc_req;

  always_comb begin
    ctx                        = '0;
    ctx.hdr.prof.user.poly     = prof_poly;
    ctx.hdr.prof.user.fcr      = prof_fcr;
    ctx.hdr.prof.user.n        = prof_n;
    ctx.hdr.prof.user.k        = prof_k;
    ctx.hdr.prof.user.depth    = DEPTH_W'(1);
    ctx.hdr.prof.user.max_list = prof_max_list;
    ctx.hdr.prof.user.tp_eta   = prof_tp_eta;
    ctx.hdr.prof.user.ext_en   = prof_ext_en;
    ctx.hdr.prof.user.beta     = prof_beta;
    ctx.hdr.prof.user.erase_en = prof_erase_en;
    ctx.hdr.prof.user.erase_max = prof_erase_max;
    ctx.hdr.prof.alpha_top     = prof_alpha_top;
    ctx.hdr.prof.red           = prof_red;
    ctx.hdr.prof.alpha_fcr     = prof_alpha_fcr;
    ctx.hdr.prof.alpha_1mfcr   = prof_alpha_1mfcr;
    ctx.hdr.prof.nk            = prof_nk;
    ctx.hdr.prof.t             = prof_t;
    ctx.hdr.prof.roots         = prof_roots;
    ctx.hdr.tag                = word_tag;
    ctx.hdr.copies             = word_copies;
    ctx.hdr.length_error       = word_length_error;
    ctx.hdr.incomplete         = word_incomplete;
    ctx.hdr.poisoned           = word_poisoned;
    ctx.seq                    = word_seq;
    ctx.rob_idx                = word_rob_idx;
    ctx.ret_slot               = word_ret_slot;
    ctx.hard_slot              = word_hard_slot;
  end

  assign hbuf_wr_data.hard = hbuf_wr_hard;
  assign hbuf_wr_data.rel  = hbuf_wr_rel;
  assign hbuf_wr_data.erased = hbuf_wr_erased;

  cbt_chien #(
      .BANKS  (ROOT_BANKS),
      .HEADERS(CHIEN_HEADERS),
      .GUARD  (1'b1)
  ) u_chien (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .kes_chien_valid        (kes_valid),
      .kes_chien_ready        (kes_ready),
      .kes_chien_locator      (kes_locator),
      .kes_chien_evaluator    (kes_evaluator),
      .kes_chien_length       (kes_length),
      .kes_chien_erasures     (kes_erasures),
      .kes_chien_syndromes    (kes_syndromes),
      .kes_chien_ctx          (ctx),
      .chien_correct_valid    (chien_valid),
      .chien_correct_ready    (chien_ready),
      .chien_correct_bank     (chien_bank),
      .chien_correct_accepted (chien_accepted),
      .chien_correct_count    (chien_count),
      .chien_correct_erasures (chien_erasures),
      .chien_correct_syndromes(chien_syndromes),
      .chien_correct_ctx      (chien_ctx),
      .chien_correct_clear    (chien_clear),
      .chien_correct_root_valid(root_valid),
      .chien_correct_root_bank(root_bank),
      .chien_correct_root_slot(root_slot),
      .chien_correct_root_index(root_index),
      .chien_correct_value_valid(value_valid),
      .chien_correct_value_bank(value_bank),
      .chien_correct_value_slot(value_slot),
      .chien_correct_value    (value),
      .correct_chien_release_valid(release_valid),
      .correct_chien_release_bank(release_bank),
      .parity_error              (stat_header_parity_error)
  );

  cbt_correct u_correct (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .chien_correct_valid        (chien_valid),
      .chien_correct_ready        (chien_ready),
      .chien_correct_bank         (chien_bank),
      .chien_correct_accepted     (chien_accepted),
      .chien_correct_count        (chien_count),
      .chien_correct_erasures     (chien_erasures),
      .chien_correct_syndromes    (chien_syndromes),
      .chien_correct_ctx          (chien_ctx),
      .chien_correct_clear        (chien_clear),
      .chien_correct_root_valid   (root_valid),
      .chien_correct_root_bank    (root_bank),
      .chien_correct_root_slot    (root_slot),
      .chien_correct_root_index   (root_index),
      .chien_correct_value_valid  (value_valid),
      .chien_correct_value_bank   (value_bank),
      .chien_correct_value_slot   (value_slot),
      .chien_correct_value        (value),
      .correct_chien_release_valid(release_valid),
      .correct_chien_release_bank (release_bank),
      .entry_hbuf_wr_en           (hbuf_wr_en),
      .entry_hbuf_wr_ring         (hbuf_wr_ring),
      .entry_hbuf_wr_slot         (hbuf_wr_slot),
      .entry_hbuf_wr_addr         (hbuf_wr_addr),
      .entry_hbuf_wr_data         (hbuf_wr_data),
      .correct_ret_rd_en          (ret_rd_en),
      .correct_ret_rd_slot        (ret_rd_slot),
      .correct_ret_rd_addr        (ret_rd_addr),
      .ret_correct_rd_valid       (ret_rd_valid),
      .ret_correct_rd_data        (ret_rd_data),
      .ret_correct_rd_parity_error(ret_rd_parity_error),
      .screen_thr                 (screen_thr),
      .correct_dma_valid          (dma_valid),
      .correct_dma_ready          (dma_ready),
      .correct_dma_byte           (dma_byte),
      .correct_dma_last           (dma_last),
      .correct_dma_seq            (dma_seq),
      .correct_dma_rob_idx        (dma_rob_idx),
      .correct_ext_valid          (ext_valid),
      .correct_ext_ready          (ext_ready),
      .correct_ext_data           (ext_data),
      .correct_ext_last           (ext_last),
      .correct_ext_seq            (ext_seq),
      .correct_ext_rob_idx        (ext_rob_idx),
      .correct_rob_valid          (rob_valid),
      .correct_rob_result         (result),
      .correct_esc_valid          (esc_valid),
      .correct_esc_ready          (esc_ready),
      .correct_esc_req            (esc_req),
      .correct_entry_credit_valid (credit_valid),
      .correct_entry_credit_slot  (credit_slot),
      .correct_entry_ring_valid   (ring_valid),
      .correct_entry_ring_count   (ring_count),
      .parity_error               (stat_parity_error),
      .word_escalated             (stat_word_escalated),
      .word_screened              (stat_word_screened)
  );

  assign rob_rob_idx    = result.rob_idx;
  assign rob_ret_slot   = result.ret_slot;
  assign rob_status     = result.status;
  assign rob_path       = result.path;
  assign rob_flags      = result.flags;
  assign rob_corrected  = result.corrected;
  assign rob_list_size  = result.list_size;
  assign rob_passes     = result.passes;
  assign rob_erasures   = result.erasures;
  assign rob_erase_limit = result.erase_limit;

  assign esc_seq        = esc_req.ctx.seq;
  assign esc_ret_slot   = esc_req.ctx.ret_slot;
  assign esc_reason     = esc_req.reason;
  assign esc_flags      = esc_req.flags;
  assign esc_corrected  = esc_req.corrected;
  assign esc_syndromes  = esc_req.syndromes;
  assign esc_erasures   = esc_req.erasures;
  assign esc_max_list   = esc_req.ctx.hdr.prof.user.max_list;
  assign esc_tp_eta     = esc_req.ctx.hdr.prof.user.tp_eta;

endmodule
