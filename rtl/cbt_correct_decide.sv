// Decision stage of the correction stream. The word's record moves into the
// escalation request register with its last symbol, and in the next cycle we
// take the outcome from the final state of the correction stage. The outcome
// goes out then, or is held until the word's last byte and last extrinsic
// symbol have been taken by the DMA.
module cbt_correct_decide
  import cbt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         stream_decide_valid,
    input  logic                         stream_decide_accepted,
    input  logic       [ERASE_CNT_W-1:0] stream_decide_erasures,
    input  syndromes_t                   stream_decide_syndromes,
    input  word_ctx_t                    stream_decide_ctx,
    input  syndromes_t                   stream_decide_recheck,
    input  logic       [      SYM_W-1:0] stream_decide_corrected,
    input  logic                         stream_decide_any_fix,
    input  logic                         stream_decide_all_high,
    input  logic                         stream_decide_retried,
    input  logic                         stream_decide_poison,
    input  logic                         stream_decide_takes_done,
    output logic                         decide_stream_free,
    output logic                         decide_rob_valid,
    output word_result_t                 decide_rob_result,
    output logic                         decide_esc_valid,
    input  logic                         decide_esc_ready,
    output esc_req_t                     decide_esc_req,
    output logic                         word_escalated,
    output logic                         word_screened
);

  logic                        fin_valid_q;
  logic                        hold_q;
  logic                        hold_escalate_q;
  logic                        release_ok;
  logic                        release_escalate;
  logic                        fin_accepted_q;
  logic      [ERASE_CNT_W-1:0] fin_erasures_q;
  logic                        fin_erase_limit;
  logic                        fin_erase_guard;
  esc_req_t                    esc_req_q;
  logic                        esc_valid_q;
  logic                        fin_incomplete;
  logic                        fin_poisoned;
  logic                        fin_length_error;
  logic      [     COPY_W-1:0] fin_copies;
  logic      [       NK_W-1:0] fin_nk;
  logic      [     LIST_W-1:0] fin_max_list;
  logic      [   TP_ETA_W-1:0] fin_tp_eta;
  logic                        recheck_zero;
  logic                        screen;
  logic                        poisoned;
  logic                        final_ok;
  logic                        escalate;
  rec_flags_t                  fin_flags;
  esc_reason_e                 fin_reason;
  word_result_t                result_q;
  logic                        result_valid_q;
  logic                        escalated_q;
  logic                        screened_q;

  // Only flops decide whether the decision register is free, so the
  // escalation handshake does not reach back into the read stage.
  assign decide_stream_free = !fin_valid_q && !esc_valid_q && !hold_q;
  assign release_ok = (fin_valid_q && !escalate || hold_q && !hold_escalate_q)
      && stream_decide_takes_done;
  assign release_escalate = (fin_valid_q && escalate || hold_q && hold_escalate_q)
      && stream_decide_takes_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
      hold_q      <= 1'b0;
      esc_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= stream_decide_valid;
      if (fin_valid_q || hold_q) begin
        hold_q <= !stream_decide_takes_done;
      end
      if (release_escalate) begin
        esc_valid_q <= 1'b1;
      end else if (decide_esc_ready) begin
        esc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fin_valid_q) begin
      hold_escalate_q <= escalate;
    end
  end

  // Word record and outcome
  always_ff @(posedge clk) begin
    if (stream_decide_valid) begin
      esc_req_q.ctx       <= stream_decide_ctx;
      esc_req_q.syndromes <= stream_decide_syndromes;
      fin_accepted_q      <= stream_decide_accepted;
      fin_erasures_q      <= stream_decide_erasures;
    end
    if (fin_valid_q) begin
      esc_req_q.reason    <= fin_reason;
      esc_req_q.flags     <= fin_flags;
      esc_req_q.corrected <= stream_decide_corrected;
      esc_req_q.erasures  <= fin_erasures_q;
    end
  end

  always_comb begin
    recheck_zero = 1'b1;
    for (int unsigned i = 0; i < NK_MAX; i++) begin
      if (i < int'(fin_nk) && stream_decide_recheck[i] != '0) begin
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
  assign fin_tp_eta = esc_req_q.ctx.hdr.prof.user.tp_eta;
  assign fin_erase_limit = esc_req_q.ctx.hdr.prof.user.erase_en
      && (fin_erasures_q > ERASE_CNT_W'(esc_req_q.ctx.hdr.prof.user.erase_max));
  // At f = n - k - 2 the guard leaves no correction outside the erasures, and
  // the hard path has already looked for the only codeword an engine could
  // release, so such a word completes here.
  assign fin_erase_guard = esc_req_q.ctx.hdr.prof.user.erase_en && (fin_erasures_q != '0)
      && (fin_erasures_q == ERASE_CNT_W'(fin_nk) - ERASE_CNT_W'(2));
  assign screen = stream_decide_any_fix && stream_decide_all_high;
  assign poisoned = fin_poisoned || stream_decide_poison;
  assign final_ok = fin_accepted_q && recheck_zero && !screen;
  // A profile without soft engines still escalates when the test-pattern
  // fallback is on, and the scheduler routes such a word to the fallback.
  assign escalate = !fin_incomplete && !poisoned && !final_ok && !fin_erase_limit
      && !fin_erase_guard
      && (fin_max_list != '0 || fin_tp_eta != '0);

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
    fin_flags.retried      = stream_decide_retried;
    fin_flags.poisoned     = poisoned;
    fin_flags.screened     = screen && !fin_incomplete && !poisoned;
  end

  // Outcome registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      escalated_q    <= 1'b0;
      screened_q     <= 1'b0;
    end else begin
      result_valid_q <= release_ok;
      escalated_q    <= release_escalate;
      screened_q     <= fin_valid_q && fin_flags.screened;
    end
  end

  always_ff @(posedge clk) begin
    if (fin_valid_q) begin
      result_q          <= '0;
      result_q.rob_idx  <= esc_req_q.ctx.rob_idx;
      result_q.ret_slot <= esc_req_q.ctx.ret_slot;
      result_q.flags       <= fin_flags;
      result_q.erasures    <= fin_erasures_q;
      result_q.erase_limit <= fin_erase_limit;
      if (fin_incomplete) begin
        result_q.status <= STATUS_FAILED;
        result_q.path   <= PATH_NONE;
      end else if (!poisoned && final_ok) begin
        result_q.status    <= STATUS_OK;
        result_q.path      <= PATH_HARD;
        result_q.corrected <= stream_decide_corrected;
      end else begin
        result_q.status <= STATUS_FAILED;
        result_q.path   <= PATH_HARD;
      end
    end
  end

  assign decide_rob_valid  = result_valid_q;
  assign decide_rob_result = result_q;
  assign decide_esc_valid  = esc_valid_q;
  assign decide_esc_req    = esc_req_q;
  assign word_escalated    = escalated_q;
  assign word_screened     = screened_q;

endmodule
