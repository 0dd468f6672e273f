// Proof harness for the decision stage of cbt_correct with free Chien inputs
module cbt_correct_formal
  import cbt_pkg::*;
(
    input logic                           clk,
    input logic                           chien_correct_valid,
    input logic         [ROOT_BANK_W-1:0] chien_correct_bank,
    input logic                           chien_correct_accepted,
    input logic         [       NK_W-1:0] chien_correct_count,
    input logic         [ERASE_CNT_W-1:0] chien_correct_erasures,
    input syndromes_t                     chien_correct_syndromes,
    input word_ctx_t                      chien_correct_ctx,
    input logic                           chien_correct_clear,
    input logic                           chien_correct_root_valid,
    input logic         [ROOT_BANK_W-1:0] chien_correct_root_bank,
    input logic  [$clog2(NK_MAX)-1:0]     chien_correct_root_slot,
    input logic         [      POS_W-1:0] chien_correct_root_index,
    input logic                           chien_correct_value_valid,
    input logic         [ROOT_BANK_W-1:0] chien_correct_value_bank,
    input logic  [$clog2(NK_MAX)-1:0]     chien_correct_value_slot,
    input gf_t                            chien_correct_value,
    input logic                           entry_hbuf_wr_en,
    input logic                           entry_hbuf_wr_ring,
    input logic         [HARD_SLOT_W-1:0] entry_hbuf_wr_slot,
    input logic         [      POS_W-1:0] entry_hbuf_wr_addr,
    input hard_sym_t                      entry_hbuf_wr_data,
    input logic                           ret_correct_rd_valid,
    input sym_llr_t                       ret_correct_rd_data,
    input logic                           ret_correct_rd_parity_error,
    input logic         [      REL_W-1:0] screen_thr,
    input logic                           correct_dma_ready,
    input logic                           correct_ext_ready,
    input logic                           correct_esc_ready
);

  localparam int unsigned BOUND_W = NK_W + ERASE_CNT_W + 1;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under proof
  logic                    chien_correct_ready;
  logic                    correct_chien_release_valid;
  logic [ROOT_BANK_W-1:0]  correct_chien_release_bank;
  logic                    correct_ret_rd_en;
  logic [ RET_SLOT_W-1:0]  correct_ret_rd_slot;
  logic [      POS_W-1:0]  correct_ret_rd_addr;
  logic                    correct_dma_valid;
  logic [      SYM_W-1:0]  correct_dma_byte;
  logic                    correct_dma_last;
  logic [      SEQ_W-1:0]  correct_dma_seq;
  logic [  ROB_IDX_W-1:0]  correct_dma_rob_idx;
  logic                    correct_ext_valid;
  ext_sym_t                correct_ext_data;
  logic                    correct_ext_last;
  logic [      SEQ_W-1:0]  correct_ext_seq;
  logic [  ROB_IDX_W-1:0]  correct_ext_rob_idx;
  logic                    correct_rob_valid;
  word_result_t            correct_rob_result;
  logic                    correct_esc_valid;
  esc_req_t                correct_esc_req;
  logic                    correct_entry_credit_valid;
  logic [HARD_SLOT_W-1:0]  correct_entry_credit_slot;
  logic                    correct_entry_ring_valid;
  logic [      POS_W-1:0]  correct_entry_ring_count;
  logic                    parity_error;
  logic                    word_escalated;
  logic                    word_screened;

  cbt_correct u_correct (.*);

  // Bound of a word: 2L - f within n - k, and f within ERASE_MAX when the
  // profile has erasures
  function automatic logic within_bound(input logic [NK_W-1:0] count,
                                        input logic [ERASE_CNT_W-1:0] erasures,
                                        input word_ctx_t ctx);
    return (BOUND_W'(count) << 1) <= BOUND_W'(ctx.hdr.prof.nk) + BOUND_W'(erasures);
  endfunction

  function automatic logic within_limit(input logic [ERASE_CNT_W-1:0] erasures,
                                        input word_ctx_t ctx);
    return !ctx.hdr.prof.user.erase_en
        || (erasures <= ERASE_CNT_W'(ctx.hdr.prof.user.erase_max));
  endfunction

  // Chien acceptance, asserted on cbt_chien by its checker
  a_accepted_bound :
  assume property (@(posedge clk) !chien_correct_valid || !chien_correct_accepted
                   || (within_bound(chien_correct_count, chien_correct_erasures, chien_correct_ctx)
                       && within_limit(chien_correct_erasures, chien_correct_ctx)));

  // Errata count of the word at the decision stage
  logic            decide;
  logic [NK_W-1:0] decided_count_q;

  assign decide = u_correct.d_go && u_correct.item.last;

  always_ff @(posedge clk) begin
    if (decide) begin
      decided_count_q <= u_correct.word.count;
    end
  end

  // Properties
  p_esc_erase_limit :
  assert property (@(posedge clk) !rst_n || !correct_esc_valid
                   || within_limit(correct_esc_req.erasures, correct_esc_req.ctx));

  p_ok_bound :
  assert property (@(posedge clk) !rst_n || !correct_rob_valid
                   || (correct_rob_result.status != STATUS_OK)
                   || (within_bound(decided_count_q, correct_rob_result.erasures,
                                    correct_esc_req.ctx)
                       && within_limit(correct_rob_result.erasures, correct_esc_req.ctx)));

`ifndef CBT_FORMAL_NO_HELPERS
  // Helpers for the induction. Every word held in the word queue keeps the
  // bound, and so does the word in the decision registers once one has
  // passed.
  localparam int unsigned WORD_DEPTH = 2;

  // Layout of the word queue's entries in cbt_correct
  typedef struct packed {
    logic [ROOT_BANK_W-1:0] bank;
    logic                   accepted;
    logic [NK_W-1:0]        count;
    logic [ERASE_CNT_W-1:0] erasures;
    syndromes_t             syndromes;
    word_ctx_t              ctx;
  } word_rec_t;

  h_word_pointers :
  assert property (@(posedge clk) !rst_n
                   || ((u_correct.u_word_fifo.count_q <= 2'd2)
                       && (u_correct.u_word_fifo.write_ptr_q
                           == 1'(u_correct.u_word_fifo.read_ptr_q + u_correct.u_word_fifo.count_q))));

  for (genvar i = 0; i < WORD_DEPTH; i++) begin : g_word
    logic      held;
    word_rec_t entry;

    assign entry = u_correct.u_word_fifo.entry_q[i];

    assign held = (u_correct.u_word_fifo.count_q == 2'd2)
        || ((u_correct.u_word_fifo.count_q == 2'd1) && (u_correct.u_word_fifo.read_ptr_q == 1'(i)));

    h_word_bound :
    assert property (@(posedge clk) !rst_n || !held || !entry.accepted
                     || (within_bound(entry.count, entry.erasures, entry.ctx)
                         && within_limit(entry.erasures, entry.ctx)));
  end

  logic decided_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
    end else if (decide) begin
      decided_q <= 1'b1;
    end
  end

  // Registers of the decision stage
  logic                   fin_valid;
  logic                   hold;
  logic                   hold_escalate;
  logic                   esc_valid;
  logic                   fin_accepted;
  logic [ERASE_CNT_W-1:0] fin_erasures;
  logic                   fin_erase_limit;

  assign fin_valid       = u_correct.u_decide.fin_valid_q;
  assign hold            = u_correct.u_decide.hold_q;
  assign hold_escalate   = u_correct.u_decide.hold_escalate_q;
  assign esc_valid       = u_correct.u_decide.esc_valid_q;
  assign fin_accepted    = u_correct.u_decide.fin_accepted_q;
  assign fin_erasures    = u_correct.u_decide.fin_erasures_q;
  assign fin_erase_limit = u_correct.u_decide.fin_erase_limit;

  h_decided :
  assert property (@(posedge clk) !rst_n || decided_q
                   || !(fin_valid || hold || correct_rob_valid || correct_esc_valid));

  h_fin_bound :
  assert property (@(posedge clk) !rst_n || !decided_q || !fin_accepted
                   || (within_bound(decided_count_q, fin_erasures, correct_esc_req.ctx)
                       && within_limit(fin_erasures, correct_esc_req.ctx)));

  h_decision_state :
  assert property (@(posedge clk) !rst_n
                   || !((esc_valid && (hold || fin_valid))
                        || (hold && fin_valid)
                        || (correct_rob_valid && fin_valid)));

  h_esc_record :
  assert property (@(posedge clk) !rst_n || !(esc_valid || hold)
                   || (correct_esc_req.erasures == fin_erasures));

  h_esc_limit :
  assert property (@(posedge clk) !rst_n
                   || !(esc_valid || (hold && hold_escalate))
                   || !fin_erase_limit);

  h_result_record :
  assert property (@(posedge clk) !rst_n || !decided_q || fin_valid
                   || ((correct_rob_result.erasures == fin_erasures)
                       && ((correct_rob_result.status != STATUS_OK) || fin_accepted)));

`endif

  // Covers
  c_ok_with_erasures :
  cover property (@(posedge clk) rst_n && correct_rob_valid
                  && (correct_rob_result.status == STATUS_OK) && (correct_rob_result.erasures != '0));

  c_escalated_with_erasures :
  cover property (@(posedge clk) rst_n && correct_esc_valid && correct_esc_req.ctx.hdr.prof.user.erase_en
                  && (correct_esc_req.erasures == ERASE_CNT_W'(correct_esc_req.ctx.hdr.prof.user.erase_max)));

endmodule
