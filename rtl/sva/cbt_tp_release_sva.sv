// Checks for cbt_tp_release

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_tp_release_sva
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  flush_abort,
    input logic                  collect_release_valid,
    input logic                  collect_release_ready,
    input logic                  release_collect_rd_en,
    input logic [EXT_CAND_W-1:0] release_collect_rd_cand,
    input logic [ TP_DIFF_W-1:0] release_collect_rd_addr,
    input logic                  release_collect_done,
    input logic                  release_copy_rd_en,
    input logic [     POS_W-1:0] release_copy_rd_addr,
    input logic                  release_dma_valid,
    input logic                  release_dma_ready,
    input logic [     SYM_W-1:0] release_dma_byte,
    input logic                  release_dma_last,
    input logic [     SEQ_W-1:0] release_dma_seq,
    input logic [ ROB_IDX_W-1:0] release_dma_rob_idx,
    input logic                  release_ext_valid,
    input logic                  release_ext_ready,
    input ext_sym_t              release_ext_data,
    input logic                  release_ext_last,
    input logic [     SEQ_W-1:0] release_ext_seq,
    input logic [ ROB_IDX_W-1:0] release_ext_rob_idx,
    input logic                  release_restart_valid,
    input logic                  release_restart_ready,
    input tp_req_t               release_restart_req,
    input logic                  release_done_valid,
    input logic                  release_done_ready,
    input word_result_t          release_done_result,
    input logic                  word_ok,
    input logic                  word_screened,
    input logic                  word_failed,
    input logic [           1:0] parity_errors,
    // the word in the stage
    input tp_req_t               req_q,
    // metrics and patterns are the extrinsic checker's
    /* verilator lint_off UNUSEDSIGNAL */
    input tp_select_t            select_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  ext_word_q
);

  localparam int unsigned WORDS_W = 2;

  logic take;
  logic dma_fire;
  logic ext_fire;
  logic restart_fire;
  logic done_fire;
  logic lists_held_q;
  logic [WORDS_W-1:0] words_q;
  logic [POS_W-1:0] bytes_q;
  logic [POS_W-1:0] symbols_q;
  logic [ROB_DEPTH-1:0] ext_sent_q;
  logic [ROB_DEPTH-1:0] bytes_sent_q;
  /* verilator lint_off UNUSEDSIGNAL */
  rec_flags_t flags;
  /* verilator lint_on UNUSEDSIGNAL */
  tp_req_t restart_expected;

  assign take         = collect_release_valid && collect_release_ready;
  assign dma_fire     = release_dma_valid && release_dma_ready;
  assign ext_fire     = release_ext_valid && release_ext_ready;
  assign restart_fire = release_restart_valid && release_restart_ready;
  assign done_fire    = release_done_valid && release_done_ready;
  assign flags        = release_done_result.flags;

  // Words taken and not yet completed or restarted, the collector bank held,
  // and the bytes and symbols sent of the word streaming
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q      <= '0;
      lists_held_q <= 1'b0;
      bytes_q      <= '0;
      symbols_q    <= '0;
      ext_sent_q   <= '0;
      bytes_sent_q <= '0;
    end else if (clear) begin
      words_q      <= '0;
      lists_held_q <= 1'b0;
      bytes_q      <= '0;
      symbols_q    <= '0;
      ext_sent_q   <= '0;
      bytes_sent_q <= '0;
    end else begin
      words_q <= words_q + WORDS_W'(take) - WORDS_W'(restart_fire) - WORDS_W'(done_fire);
      if (take) lists_held_q <= 1'b1;
      else if (release_collect_done) lists_held_q <= 1'b0;
      if (dma_fire) bytes_q <= release_dma_last ? '0 : bytes_q + 1'b1;
      if (ext_fire) symbols_q <= release_ext_last ? '0 : symbols_q + 1'b1;
      if (done_fire) begin
        ext_sent_q[release_done_result.rob_idx]   <= 1'b0;
        bytes_sent_q[release_done_result.rob_idx] <= 1'b0;
      end
      if (ext_fire && release_ext_last) ext_sent_q[release_ext_rob_idx] <= 1'b1;
      if (dma_fire && release_dma_last) bytes_sent_q[release_dma_rob_idx] <= 1'b1;
    end
  end

  always_comb begin
    restart_expected = req_q;
    restart_expected.esc.flags.retried = 1'b1;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Known control
  a_control_known :
  assert property (!$isunknown({collect_release_ready, release_collect_rd_en, release_collect_done,
                                release_copy_rd_en, release_dma_valid, release_ext_valid,
                                release_restart_valid, release_done_valid, word_ok,
                                word_screened, word_failed, parity_errors}));

  a_data_known :
  assert property (release_dma_valid |-> !$isunknown({release_dma_byte, release_dma_last,
                                                      release_dma_seq, release_dma_rob_idx}));

  a_ext_known :
  assert property (release_ext_valid |-> !$isunknown({release_ext_data, release_ext_last,
                                                      release_ext_seq, release_ext_rob_idx}));

  a_done_known :
  assert property (release_done_valid |-> !$isunknown(release_done_result));

  // Handshakes hold while not taken
  a_dma_stable :
  assert property (release_dma_valid && !release_dma_ready && !clear
                   |=> release_dma_valid && $stable({release_dma_byte, release_dma_last,
                                                     release_dma_seq, release_dma_rob_idx}));

  a_ext_stable :
  assert property (release_ext_valid && !release_ext_ready && !clear
                   |=> release_ext_valid && $stable({release_ext_data, release_ext_last,
                                                     release_ext_seq, release_ext_rob_idx}));

  // The flush withdraws a restart, since the word then completes ABORTED
  a_restart_stable :
  assert property (release_restart_valid && !release_restart_ready && !clear && !flush_abort
                   |=> (release_restart_valid && $stable(release_restart_req)) || flush_abort);

  a_done_stable :
  assert property (release_done_valid && !release_done_ready && !clear
                   |=> release_done_valid && $stable(release_done_result));

  // One word in the stage and one result waiting at most, and each word
  // ends in exactly one result or restart
  a_words_bound :
  assert property (words_q <= WORDS_W'(2));

  a_end_of_taken :
  assert property (restart_fire || done_fire |-> words_q != '0);

  a_not_both :
  assert property (!(restart_fire && done_fire) || words_q == WORDS_W'(2));

  a_take_room :
  assert property (take |-> words_q <= WORDS_W'(1) && !release_restart_valid);

  // The collector bank: freed once per word, never before the take
  a_done_once :
  assert property (release_collect_done |-> lists_held_q);

  a_bank_before_take :
  assert property (take |-> !lists_held_q);

  a_bank_freed_first :
  assert property (release_restart_valid || release_dma_valid || release_ext_valid |-> !lists_held_q);

  a_list_read_inside :
  assert property (release_collect_rd_en |-> lists_held_q
                   && release_collect_rd_cand < select_q.kept
                   && release_collect_rd_addr < select_q.length[release_collect_rd_cand]);

  a_copy_read_inside :
  assert property (release_copy_rd_en |-> release_copy_rd_addr < req_q.esc.ctx.hdr.prof.user.n);

  a_parity_count :
  assert property (parity_errors <= 2'd1);

  // Stream lengths: k bytes and n symbols, last on the final one
  a_dma_last :
  assert property (release_dma_valid |-> release_dma_last
                   == (bytes_q == req_q.esc.ctx.hdr.prof.user.k - 1'b1));

  a_ext_last :
  assert property (release_ext_valid |-> release_ext_last
                   == (symbols_q == req_q.esc.ctx.hdr.prof.user.n - 1'b1));

  a_dma_word :
  assert property (release_dma_valid |-> release_dma_seq == req_q.esc.ctx.seq
                   && release_dma_rob_idx == req_q.esc.ctx.rob_idx);

  a_ext_word :
  assert property (release_ext_valid |-> release_ext_seq == req_q.esc.ctx.seq
                   && release_ext_rob_idx == req_q.esc.ctx.rob_idx);

  // Extrinsic symbols only for a word released on an extrinsic profile
  a_ext_only_released :
  assert property (release_ext_valid |-> ext_word_q && req_q.esc.ctx.hdr.prof.user.ext_en
                   && !select_q.parity_error && select_q.found != '0);

  // A word that streamed extrinsic symbols was released before its stream,
  // so only the recheck or a parity error in the stream can fail it
  a_ext_outcome :
  assert property (done_fire && ext_sent_q[release_done_result.rob_idx]
                   |-> !word_screened && (release_done_result.tp_found != '0 || flags.poisoned
                                          || release_done_result.status == STATUS_ABORTED));

  a_bytes_before_result :
  assert property (done_fire && release_done_result.status != STATUS_ABORTED
                   |-> bytes_sent_q[release_done_result.rob_idx]);

  // Restart only of a word not yet retried, with the flag set
  a_restart_once :
  assert property (release_restart_valid |-> !req_q.esc.flags.retried
                   && release_restart_req == restart_expected);

  // Result fields
  a_result_path :
  assert property (release_done_valid |-> release_done_result.path == PATH_SOFT
                   && !release_done_result.erase_limit && !flags.timeout
                   && release_done_result.tp_route != TP_ROUTE_NONE);

  a_corrected_ok :
  assert property (release_done_valid && release_done_result.status != STATUS_OK
                   |-> release_done_result.corrected == '0);

  a_found_aborted :
  assert property (release_done_valid && release_done_result.status == STATUS_ABORTED
                   |-> release_done_result.tp_found == '0);

  a_ok_clean :
  assert property (release_done_valid && release_done_result.status == STATUS_OK
                   |-> !flags.poisoned && release_done_result.tp_found != '0);

  // Outcome pulses
  a_pulse_onehot :
  assert property ($onehot0({word_ok, word_screened, word_failed}));

  a_pulse_with_done :
  assert property (word_ok || word_screened || word_failed |-> done_fire);

  a_pulse_every_word :
  assert property (done_fire && release_done_result.status != STATUS_ABORTED
                   |-> word_ok || word_screened || word_failed);

  a_pulse_aborted :
  assert property (done_fire && release_done_result.status == STATUS_ABORTED
                   |-> !(word_ok || word_screened || word_failed));

  a_pulse_ok :
  assert property (done_fire |-> word_ok == (release_done_result.status == STATUS_OK));

  a_pulse_screened :
  assert property (word_screened |-> flags.screened && !flags.poisoned);

  // Covers
  c_dma_stall :
  cover property (release_dma_valid && !release_dma_ready);

  c_ext_stall :
  cover property (release_ext_valid && !release_ext_ready && release_dma_valid);

  c_restart :
  cover property (restart_fire);

  c_restart_stall :
  cover property (release_restart_valid && !release_restart_ready);

  c_screened :
  cover property (word_screened);

  c_poisoned_retried :
  cover property (done_fire && flags.poisoned && flags.retried && !req_q.esc.flags.poisoned);

  c_abort_in_stream :
  cover property (flush_abort && release_dma_valid);

  c_result_waits :
  cover property (release_done_valid && !release_done_ready && release_dma_valid);

endmodule

bind cbt_tp_release cbt_tp_release_sva u_cbt_tp_release_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear                 (clear),
    .flush_abort           (flush_abort),
    .collect_release_valid (collect_release_valid),
    .collect_release_ready (collect_release_ready),
    .release_collect_rd_en (release_collect_rd_en),
    .release_collect_rd_cand(release_collect_rd_cand),
    .release_collect_rd_addr(release_collect_rd_addr),
    .release_collect_done  (release_collect_done),
    .release_copy_rd_en    (release_copy_rd_en),
    .release_copy_rd_addr  (release_copy_rd_addr),
    .release_dma_valid     (release_dma_valid),
    .release_dma_ready     (release_dma_ready),
    .release_dma_byte      (release_dma_byte),
    .release_dma_last      (release_dma_last),
    .release_dma_seq       (release_dma_seq),
    .release_dma_rob_idx   (release_dma_rob_idx),
    .release_ext_valid     (release_ext_valid),
    .release_ext_ready     (release_ext_ready),
    .release_ext_data      (release_ext_data),
    .release_ext_last      (release_ext_last),
    .release_ext_seq       (release_ext_seq),
    .release_ext_rob_idx   (release_ext_rob_idx),
    .release_restart_valid (release_restart_valid),
    .release_restart_ready (release_restart_ready),
    .release_restart_req   (release_restart_req),
    .release_done_valid    (release_done_valid),
    .release_done_ready    (release_done_ready),
    .release_done_result   (release_done_result),
    .word_ok               (word_ok),
    .word_screened         (word_screened),
    .word_failed           (word_failed),
    .parity_errors         (parity_errors),
    .req_q                 (req_q),
    .select_q              (select_q),
    .ext_word_q            (ext_word_q)
);

/* verilator lint_on SYNCASYNCNET */
