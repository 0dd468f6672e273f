// Assertions for cbt_correct
module cbt_correct_sva
  import cbt_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       chien_correct_valid,
    input logic                       chien_correct_ready,
    input logic                       entry_hbuf_wr_en,
    input logic     [HARD_SLOT_W-1:0] entry_hbuf_wr_slot,
    input logic                       hbuf_read_enable,
    input logic     [HARD_SLOT_W-1:0] hbuf_read_slot,
    input logic                       correct_ret_rd_en,
    input logic                       ret_correct_rd_valid,
    input logic                       correct_dma_valid,
    input logic                       correct_dma_ready,
    input logic     [      SYM_W-1:0] correct_dma_byte,
    input logic                       correct_dma_last,
    input logic     [      SEQ_W-1:0] correct_dma_seq,
    input logic     [  ROB_IDX_W-1:0] correct_dma_rob_idx,
    input logic                       correct_rob_valid,
    input status_e                    correct_rob_status,
    input path_e                      correct_rob_path,
    input logic                       correct_rob_poisoned,
    input logic                       correct_rob_screened,
    input logic     [      SYM_W-1:0] correct_rob_corrected,
    input logic                       correct_esc_valid,
    input logic                       correct_esc_ready,
    input esc_req_t                   correct_esc_req,
    input logic                       correct_entry_credit_valid,
    input logic                       word_escalated,
    input logic                       item_push,
    input logic                       item_push_ready,
    input logic                       item_pop,
    input logic                       word_valid
);

  localparam int unsigned OPEN_W = 4;

  // Words taken from the Chien stage and not yet given back as a credit
  logic [OPEN_W-1:0] open_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_words_q <= '0;
    end else begin
      open_words_q <= open_words_q + OPEN_W'(chien_correct_valid && chien_correct_ready)
          - OPEN_W'(correct_entry_credit_valid);
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  a_dma_stable :
  assert property (correct_dma_valid && !correct_dma_ready |=> correct_dma_valid && $stable(
      correct_dma_byte
  ) && $stable(
      correct_dma_last
  ) && $stable(
      correct_dma_seq
  ) && $stable(
      correct_dma_rob_idx
  ));

  a_esc_stable :
  assert property (correct_esc_valid && !correct_esc_ready |=> correct_esc_valid && $stable(
      correct_esc_req
  ));

  // Retention reads are answered in the next cycle
  a_retention_answer :
  assert property (correct_ret_rd_en |=> ret_correct_rd_valid);

  a_retention_unasked :
  assert property (!correct_ret_rd_en |=> !ret_correct_rd_valid);

  // Buffer banks and queues
  a_bank_free :
  assert property (entry_hbuf_wr_en && hbuf_read_enable |-> entry_hbuf_wr_slot != hbuf_read_slot);

  a_item_room :
  assert property (item_push |-> item_push_ready);

  a_item_has_word :
  assert property (item_pop |-> word_valid);

  // Outcomes and credits
  a_one_outcome :
  assert property (correct_rob_valid |-> !word_escalated);

  a_esc_not_ok_path :
  assert property (correct_esc_valid
      |-> !correct_esc_req.ctx.hdr.incomplete && !correct_esc_req.flags.poisoned);

  a_corrected_only_ok :
  assert property (correct_rob_valid
      && correct_rob_status != STATUS_OK |-> correct_rob_corrected == '0);

  a_ok_is_hard_and_clean :
  assert property (correct_rob_valid
      && correct_rob_status == STATUS_OK
      |-> correct_rob_path == PATH_HARD && !correct_rob_poisoned
      && !correct_rob_screened);

  a_credit_once :
  assert property (correct_entry_credit_valid |-> open_words_q != '0);

endmodule

bind cbt_correct cbt_correct_sva u_cbt_correct_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .chien_correct_valid       (chien_correct_valid),
    .chien_correct_ready       (chien_correct_ready),
    .entry_hbuf_wr_en          (entry_hbuf_wr_en),
    .entry_hbuf_wr_slot        (entry_hbuf_wr_slot),
    .hbuf_read_enable          (r_issue && !issue_retry),
    .hbuf_read_slot            (issue_hard_slot),
    .correct_ret_rd_en         (correct_ret_rd_en),
    .ret_correct_rd_valid      (ret_correct_rd_valid),
    .correct_dma_valid         (correct_dma_valid),
    .correct_dma_ready         (correct_dma_ready),
    .correct_dma_byte          (correct_dma_byte),
    .correct_dma_last          (correct_dma_last),
    .correct_dma_seq           (correct_dma_seq),
    .correct_dma_rob_idx       (correct_dma_rob_idx),
    .correct_rob_valid         (correct_rob_valid),
    .correct_rob_status        (correct_rob_result.status),
    .correct_rob_path          (correct_rob_result.path),
    .correct_rob_poisoned      (correct_rob_result.flags.poisoned),
    .correct_rob_screened      (correct_rob_result.flags.screened),
    .correct_rob_corrected     (correct_rob_result.corrected),
    .correct_esc_valid         (correct_esc_valid),
    .correct_esc_ready         (correct_esc_ready),
    .correct_esc_req           (correct_esc_req),
    .correct_entry_credit_valid(correct_entry_credit_valid),
    .word_escalated            (word_escalated),
    .item_push                 (item_push),
    .item_push_ready           (item_push_ready),
    .item_pop                  (d_go),
    .word_valid                (word_valid)
);
