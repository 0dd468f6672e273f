// Correction stream of the hard path. Each word is read from the hard word
// buffer one symbol per cycle, corrected from the error list, sent to the
// output DMA up to byte k-1 and folded into a re-check of its nk syndromes,
// and the decision stage then completes it or escalates it. A parity error in
// the buffer restarts the word from the retention store; the restarted pass
// sends only the bytes that were not sent yet.
module cbt_correct
  import cbt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           chien_correct_valid,
    output logic                           chien_correct_ready,
    input  err_list_t                      chien_correct_errors,
    input  syndromes_t                     chien_correct_syndromes,
    input  word_ctx_t                      chien_correct_ctx,
    input  logic                           entry_hbuf_wr_en,
    input  logic         [HARD_SLOT_W-1:0] entry_hbuf_wr_slot,
    input  logic         [      POS_W-1:0] entry_hbuf_wr_addr,
    input  hard_sym_t                      entry_hbuf_wr_data,
    output logic                           correct_ret_rd_en,
    output logic         [ RET_SLOT_W-1:0] correct_ret_rd_slot,
    output logic         [      POS_W-1:0] correct_ret_rd_addr,
    input  logic                           ret_correct_rd_valid,
    input  sym_llr_t                       ret_correct_rd_data,
    input  logic                           ret_correct_rd_parity_error,
    input  logic         [      REL_W-1:0] screen_thr,
    input  logic                           esc_enable,
    output logic                           correct_dma_valid,
    input  logic                           correct_dma_ready,
    output logic         [      SYM_W-1:0] correct_dma_byte,
    output logic                           correct_dma_last,
    output logic         [      SEQ_W-1:0] correct_dma_seq,
    output logic         [  ROB_IDX_W-1:0] correct_dma_rob_idx,
    output logic                           correct_rob_valid,
    output word_result_t                   correct_rob_result,
    output logic                           correct_esc_valid,
    input  logic                           correct_esc_ready,
    output esc_req_t                       correct_esc_req,
    output logic                           correct_entry_credit_valid,
    output logic         [HARD_SLOT_W-1:0] correct_entry_credit_slot,
    output logic                           parity_error,
    output logic                           word_escalated,
    output logic                           word_screened
);

  localparam int unsigned ITEM_DEPTH = 3;
  localparam int unsigned WORD_DEPTH = 2;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int unsigned WORD_COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(T_MAX);

  // One symbol on its way from the memories to the correction stage
  typedef struct packed {
    logic [POS_W-1:0] index;
    logic             first;
    logic             last;
    hard_sym_t        symbol;
    logic             retry;
    logic             poison;
  } item_t;

  typedef struct packed {
    err_list_t  errors;
    syndromes_t syndromes;
    word_ctx_t  ctx;
  } word_rec_t;

  typedef struct packed {
    logic [SYM_W-1:0]     data;
    logic                 last;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
  } dma_beat_t;

  // Hard symbol and reliability from the eight bit LLRs
  function automatic hard_sym_t hard_from_llrs(input sym_llr_t llrs);
    hard_sym_t             result;
    logic      [REL_W-1:0] magnitude;
    result.hard = '0;
    result.rel  = '1;
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      result.hard[b] = llrs[b][LLR_W-1];
      magnitude      = llrs[b][LLR_W-1] ? -llrs[b] : llrs[b];
      if (magnitude < result.rel) begin
        result.rel = magnitude;
      end
    end
    return result;
  endfunction

  // Read stage
  logic                            r_busy_q;
  logic                            r_retry_q;
  logic         [       POS_W-1:0] r_index_q;
  logic         [       POS_W-1:0] r_n_q;
  logic         [ HARD_SLOT_W-1:0] r_hard_slot_q;
  logic         [  RET_SLOT_W-1:0] r_ret_slot_q;
  logic                            item_space;
  logic                            revert;
  logic                            r_start_ok;
  logic                            r_start;
  logic                            r_issue;
  logic         [       POS_W-1:0] issue_index;
  logic         [       POS_W-1:0] issue_n;
  logic         [ HARD_SLOT_W-1:0] issue_hard_slot;
  logic         [  RET_SLOT_W-1:0] issue_ret_slot;
  logic                            issue_retry;
  logic                            issue_last;

  // Memory stage
  logic                            m_valid_q;
  logic                            m_retry_q;
  logic                            m_first_q;
  logic                            m_last_q;
  logic         [       POS_W-1:0] m_index_q;
  hard_sym_t                       hbuf_data;
  logic                            hbuf_parity_error;
  logic                            m_parity_error;
  item_t                           m_item;

  // Queues
  logic                            item_push;
  logic                            item_valid;
  item_t                           item;
  logic         [ITEM_COUNT_W-1:0] item_count;
  logic                            word_push_ready;
  logic                            word_valid;
  word_rec_t                       word_in;
  word_rec_t                       word;
  // Queue status, read by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            item_push_ready;
  logic         [WORD_COUNT_W-1:0] word_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Correction stage
  logic                            fix_enable;
  logic         [         T_W-1:0] error_ptr;
  logic                            error_hit;
  gf_t                             fix_value;
  gf_t                             out_symbol;
  logic                            fixed;
  logic                            d_send;
  logic                            d_go;
  logic         [       POS_W-1:0] sent_q;
  logic         [         T_W-1:0] error_ptr_q;
  logic         [       SYM_W-1:0] corrected_q;
  logic                            any_fix_q;
  logic                            all_high_q;
  logic                            retried_q;
  logic                            poison_q;
  syndromes_t                      recheck_q;
  syndromes_t                      recheck_d;
  logic                            dma_push_ready;
  dma_beat_t                       dma_beat;
  dma_beat_t                       dma_out;

  // Decision stage
  logic                            fin_free;
  logic                            fin_valid_q;
  logic                            fin_accepted_q;
  esc_req_t                        esc_req_q;
  logic                            esc_valid_q;
  logic                            fin_incomplete;
  logic                            fin_poisoned;
  logic                            fin_length_error;
  logic         [      COPY_W-1:0] fin_copies;
  logic         [        NK_W-1:0] fin_nk;
  logic         [      LIST_W-1:0] fin_max_list;
  logic                            recheck_zero;
  logic                            screen;
  logic                            poisoned;
  logic                            final_ok;
  logic                            escalate;
  rec_flags_t                      fin_flags;
  esc_reason_e                     fin_reason;
  word_result_t                    result_q;
  logic                            result_valid_q;
  logic                            credit_valid_q;
  logic         [ HARD_SLOT_W-1:0] credit_slot_q;
  logic                            parity_error_q;
  logic                            escalated_q;
  logic                            screened_q;

  // Read issue. A new word is taken from the Chien stage on the cycle its
  // first read goes out, so a parity error on the last symbol of the previous
  // word can still send the read stage back to that word.
  assign item_space          = (item_count + ITEM_COUNT_W'(m_valid_q)) < ITEM_COUNT_W'(ITEM_DEPTH);
  assign revert              = m_valid_q && m_parity_error && !m_retry_q;
  assign r_start_ok          = !r_busy_q && item_space && !revert;
  assign r_start             = r_start_ok && chien_correct_valid && word_push_ready;
  assign r_issue             = r_start || (r_busy_q && item_space && !revert);

  assign chien_correct_ready = r_start_ok && word_push_ready;

  assign issue_index         = r_start ? '0 : r_index_q;
  assign issue_n             = r_start ? chien_correct_ctx.hdr.prof.user.n : r_n_q;
  assign issue_hard_slot     = r_start ? chien_correct_ctx.hard_slot : r_hard_slot_q;
  assign issue_ret_slot      = r_start ? chien_correct_ctx.ret_slot : r_ret_slot_q;
  assign issue_retry         = r_start ? 1'b0 : r_retry_q;
  assign issue_last          = (issue_index == issue_n - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_busy_q  <= 1'b0;
      r_retry_q <= 1'b0;
      r_index_q <= '0;
    end else if (revert) begin
      r_busy_q  <= 1'b1;
      r_retry_q <= 1'b1;
      r_index_q <= '0;
    end else if (r_issue) begin
      r_busy_q  <= !issue_last;
      r_retry_q <= issue_retry;
      r_index_q <= issue_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (r_start) begin
      r_n_q         <= chien_correct_ctx.hdr.prof.user.n;
      r_hard_slot_q <= chien_correct_ctx.hard_slot;
      r_ret_slot_q  <= chien_correct_ctx.ret_slot;
    end
  end

  assign correct_ret_rd_en   = r_issue && issue_retry;
  assign correct_ret_rd_slot = issue_ret_slot;
  assign correct_ret_rd_addr = issue_index;

  cbt_hard_buf u_hard_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (entry_hbuf_wr_en),
      .write_slot   (entry_hbuf_wr_slot),
      .write_address(entry_hbuf_wr_addr),
      .write_data   (entry_hbuf_wr_data),
      .read_enable  (r_issue && !issue_retry),
      .read_slot    (issue_hard_slot),
      .read_address (issue_index),
      .read_data    (hbuf_data),
      .parity_error (hbuf_parity_error)
  );

  // Memory stage. The item that meets a parity error in the buffer is
  // dropped, and the read stage starts the word again from the retention
  // store. An error in the retention store poisons the word, which streams on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= r_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (r_issue) begin
      m_retry_q <= issue_retry;
      m_first_q <= (issue_index == '0);
      m_last_q  <= issue_last;
      m_index_q <= issue_index;
    end
  end

  assign m_parity_error = m_retry_q ? (ret_correct_rd_valid && ret_correct_rd_parity_error)
      : hbuf_parity_error;

  assign m_item.index = m_index_q;
  assign m_item.first = m_first_q;
  assign m_item.last = m_last_q;
  assign m_item.symbol = m_retry_q ? hard_from_llrs(ret_correct_rd_data) : hbuf_data;
  assign m_item.retry = m_retry_q;
  assign m_item.poison = m_retry_q && m_parity_error;

  assign item_push = m_valid_q && !revert;

  cbt_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_push),
      .in_ready (item_push_ready),
      .in_data  (m_item),
      .out_valid(item_valid),
      .out_ready(d_go),
      .out_data (item),
      .count    (item_count),
      .clear    (1'b0)
  );

  // Words between their first read and their decision
  assign word_in.errors    = chien_correct_errors;
  assign word_in.syndromes = chien_correct_syndromes;
  assign word_in.ctx       = chien_correct_ctx;

  cbt_fifo #(
      .WIDTH($bits(word_rec_t)),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chien_correct_valid && r_start_ok),
      .in_ready (word_push_ready),
      .in_data  (word_in),
      .out_valid(word_valid),
      .out_ready(d_go && item.last),
      .out_data (word),
      .count    (word_count),
      .clear    (1'b0)
  );

  // Correction. The error list is ascending, so one comparison per symbol
  // against the next unused entry finds every correction.
  assign fix_enable = word.errors.accepted && !word.ctx.hdr.incomplete;
  assign error_ptr = item.first ? '0 : error_ptr_q;
  assign error_hit  = fix_enable && (error_ptr < word.errors.count)
      && (word.errors.index[SLOT_W'(error_ptr)] == item.index);
  assign fix_value = error_hit ? word.errors.value[SLOT_W'(error_ptr)] : '0;
  assign fixed = (fix_value != '0);
  assign out_symbol = item.symbol.hard ^ fix_value;

  assign d_send = (item.index < word.ctx.hdr.prof.user.k) && (item.index == sent_q);
  assign d_go = item_valid && word_valid && (!d_send || dma_push_ready) && (!item.last || fin_free);

  // Syndromes of the output, highest position first
  for (genvar i = 0; i < NK_MAX; i++) begin : g_recheck
    gf_t product;

    cbt_gf_mul u_gf_mul (
        .a_in       (item.first ? '0 : recheck_q[i]),
        .b_in       (word.ctx.hdr.prof.roots[i]),
        .red_in     (word.ctx.hdr.prof.red),
        .product_out(product)
    );

    assign recheck_d[i] = product ^ out_symbol;
  end

  always_ff @(posedge clk) begin
    if (d_go) begin
      recheck_q   <= recheck_d;
      error_ptr_q <= error_ptr + T_W'(error_hit);
      corrected_q <= (item.first ? '0 : corrected_q) + SYM_W'(fixed);
      any_fix_q   <= (item.first ? 1'b0 : any_fix_q) || fixed;
      all_high_q  <= (item.first ? 1'b1 : all_high_q) && (!fixed || item.symbol.rel >= screen_thr);
      retried_q   <= (item.first ? 1'b0 : retried_q) || item.retry;
      poison_q    <= (item.first ? 1'b0 : poison_q) || item.poison;
    end
  end

  // Bytes sent of the current word, kept across a restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (d_go && item.last) begin
      sent_q <= '0;
    end else if (d_go && d_send) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  assign dma_beat.data    = out_symbol;
  assign dma_beat.last    = (item.index == word.ctx.hdr.prof.user.k - 1'b1);
  assign dma_beat.seq     = word.ctx.seq;
  assign dma_beat.rob_idx = word.ctx.rob_idx;

  cbt_reg_slice #(
      .WIDTH($bits(dma_beat_t))
  ) u_dma_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid && d_send),
      .in_ready (dma_push_ready),
      .in_data  (dma_beat),
      .out_valid(correct_dma_valid),
      .out_ready(correct_dma_ready),
      .out_data (dma_out)
  );

  assign correct_dma_byte    = dma_out.data;
  assign correct_dma_last    = dma_out.last;
  assign correct_dma_seq     = dma_out.seq;
  assign correct_dma_rob_idx = dma_out.rob_idx;

  // Credit of the hard slot once the word's last symbol is through
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid_q <= 1'b0;
    end else begin
      credit_valid_q <= d_go && item.last;
    end
  end

  always_ff @(posedge clk) begin
    if (d_go && item.last) begin
      credit_slot_q <= word.ctx.hard_slot;
    end
  end

  assign correct_entry_credit_valid = credit_valid_q;
  assign correct_entry_credit_slot = credit_slot_q;

  // Decision. The word's record moves into the escalation request register
  // with its last symbol, and the outcome is taken in the following cycle
  // from the final state of the correction stage.
  // Only flops decide whether the decision register is free, so the
  // escalation handshake does not reach back into the read stage.
  assign fin_free = !fin_valid_q && !esc_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
      esc_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= d_go && item.last;
      if (fin_valid_q) begin
        esc_valid_q <= escalate;
      end else if (correct_esc_ready) begin
        esc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d_go && item.last) begin
      esc_req_q.ctx       <= word.ctx;
      esc_req_q.syndromes <= word.syndromes;
      fin_accepted_q      <= word.errors.accepted;
    end
    if (fin_valid_q) begin
      esc_req_q.reason    <= fin_reason;
      esc_req_q.flags     <= fin_flags;
      esc_req_q.corrected <= corrected_q;
    end
  end

  always_comb begin
    recheck_zero = 1'b1;
    for (int unsigned i = 0; i < NK_MAX; i++) begin
      if (i < int'(fin_nk) && recheck_q[i] != '0) begin
        recheck_zero = 1'b0;
      end
    end
  end

  assign fin_incomplete = esc_req_q.ctx.hdr.incomplete;
  assign fin_poisoned = esc_req_q.ctx.hdr.poisoned;
  assign fin_length_error = esc_req_q.ctx.hdr.length_error;
  assign fin_copies = esc_req_q.ctx.hdr.copies;
  assign fin_nk = esc_req_q.ctx.hdr.prof.nk;
  assign fin_max_list = esc_req_q.ctx.hdr.prof.user.max_list;
  assign screen = any_fix_q && all_high_q;
  assign poisoned = fin_poisoned || poison_q;
  assign final_ok = fin_accepted_q && recheck_zero && !screen;
  assign escalate = !fin_incomplete && !poisoned && !final_ok && esc_enable && (fin_max_list != '0);

  always_comb begin
    if (!fin_accepted_q) begin
      fin_reason = ESC_LOCATOR;
    end else if (!recheck_zero) begin
      fin_reason = ESC_RECHECK;
    end else begin
      fin_reason = ESC_SCREEN;
    end
  end

  always_comb begin
    fin_flags              = '0;
    fin_flags.combined     = (fin_copies != '0);
    fin_flags.length_error = fin_length_error || fin_incomplete;
    fin_flags.retried      = retried_q;
    fin_flags.poisoned     = poisoned;
    fin_flags.screened     = screen && !fin_incomplete && !poisoned;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      parity_error_q <= 1'b0;
      escalated_q    <= 1'b0;
      screened_q     <= 1'b0;
    end else begin
      result_valid_q <= fin_valid_q && !escalate;
      parity_error_q <= m_valid_q && m_parity_error;
      escalated_q    <= fin_valid_q && escalate;
      screened_q     <= fin_valid_q && fin_flags.screened;
    end
  end

  always_ff @(posedge clk) begin
    if (fin_valid_q) begin
      result_q          <= '0;
      result_q.rob_idx  <= esc_req_q.ctx.rob_idx;
      result_q.ret_slot <= esc_req_q.ctx.ret_slot;
      result_q.flags    <= fin_flags;
      if (fin_incomplete) begin
        result_q.status <= STATUS_FAILED;
        result_q.path   <= PATH_NONE;
      end else if (!poisoned && final_ok) begin
        result_q.status    <= STATUS_OK;
        result_q.path      <= PATH_HARD;
        result_q.corrected <= corrected_q;
      end else begin
        result_q.status <= STATUS_FAILED;
        result_q.path   <= PATH_HARD;
      end
    end
  end

  assign correct_rob_valid  = result_valid_q;
  assign correct_rob_result = result_q;
  assign correct_esc_valid  = esc_valid_q;
  assign correct_esc_req    = esc_req_q;
  assign parity_error       = parity_error_q;
  assign word_escalated     = escalated_q;
  assign word_screened      = screened_q;

endmodule
