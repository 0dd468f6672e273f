// Assertions for cbt_select and its interface to cbt_rebuild
module cbt_select_sva
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                [SLOT_COUNT_W-1:0] parity_errors,
    input logic                [       SLOTS-1:0] slot_parity_error,
    input logic                                   ctrl_select_word_valid,
    input logic                                   ctrl_select_word_ready,
    input select_word_t                           ctrl_select_word,
    input logic                                   ctrl_select_pass_valid,
    input logic                                   ctrl_select_pass_ready,
    input select_pass_t                           ctrl_select_pass,
    input logic                                   factor_select_valid,
    input logic                                   factor_select_ready,
    input factor_series_t                         factor_select_series,
    input logic                                   select_ctrl_cand_valid,
    input logic                                   select_ctrl_cand_ready,
    input select_cand_t                           select_ctrl_cand,
    input logic                                   select_ctrl_pass_valid,
    input logic                                   select_ctrl_pass_ready,
    input select_pass_result_t                    select_ctrl_pass_result,
    input logic                                   select_ctrl_word_valid,
    input logic                                   select_ctrl_word_ready,
    input select_word_result_t                    select_ctrl_word_result,
    input logic                [       SLOTS-1:0] select_release_member,
    input logic                [       SLOTS-1:0] kept_slots_q,
    input logic                [      LIST_W-1:0] kept_count_q,
    input logic                [       SLOTS-1:0][METRIC_W-1:0] slot_metric_q,
    input logic                                   word_accept,
    input logic                                   rebuild_cmd_valid,
    input logic                                   rebuild_cmd_ready,
    input logic                [      SLOT_W-1:0] free_slot,
    input logic                                   best_valid_q,
    input logic                [      SLOT_W-1:0] best_slot_q,
    input logic                [    METRIC_W-1:0] best_metric_q,
    input logic                                   word_erase_en,
    input logic                [ ERASE_CNT_W-1:0] word_erasures,
    input logic                [        NK_W-1:0] word_nk,
    input logic                [       POS_W-1:0] cand_informative,
    input logic                                   clear
);

  logic guard_on;
  logic [POS_W:0] guard_sum;

  // A clear takes effect at the end of its cycle, so the properties stand
  // down in the clear cycle and the one after it, which covers any attempt
  // that samples the clear cycle
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear || clear_q);

  // Reset and clear
  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |->
                   !select_ctrl_cand_valid && !select_ctrl_pass_valid
                   && !select_ctrl_word_valid);

  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=>
                   !select_ctrl_cand_valid && !select_ctrl_pass_valid
                   && !select_ctrl_word_valid);

  // Handshakes
  a_word_cmd_stable :
  assert property (ctrl_select_word_valid && !ctrl_select_word_ready |=>
                   ctrl_select_word_valid && $stable(
      ctrl_select_word
  ));

  a_pass_cmd_stable :
  assert property (ctrl_select_pass_valid && !ctrl_select_pass_ready |=>
                   ctrl_select_pass_valid && $stable(
      ctrl_select_pass
  ));

  a_series_stable :
  assert property (factor_select_valid && !factor_select_ready |=> factor_select_valid && $stable(
      factor_select_series
  ));

  a_cand_stable :
  assert property (select_ctrl_cand_valid && !select_ctrl_cand_ready |=>
                   select_ctrl_cand_valid && $stable(
      select_ctrl_cand
  ));

  a_pass_stable :
  assert property (select_ctrl_pass_valid && !select_ctrl_pass_ready |=>
                   select_ctrl_pass_valid && $stable(
      select_ctrl_pass_result
  ));

  a_word_stable :
  assert property (select_ctrl_word_valid && !select_ctrl_word_ready |=>
                   select_ctrl_word_valid && $stable(
      select_ctrl_word_result
  ));

  // A pass candidate never lands on the running best
  a_slot_free :
  assert property (rebuild_cmd_valid && best_valid_q |-> free_slot != best_slot_q);

  a_best_slot_exists :
  assert property (best_valid_q |-> best_slot_q < SLOT_W'(SLOTS));

  a_slot_exists :
  assert property (rebuild_cmd_valid |-> free_slot < SLOT_W'(SLOTS));

  a_rebuild_taken :
  assert property (rebuild_cmd_valid |-> rebuild_cmd_ready);

  // The running best only improves within a word
  a_best_improves :
  assert property (best_valid_q && !word_accept |=> best_valid_q && best_metric_q <= $past(
      best_metric_q
  ));

  // Results
  a_stop_releases :
  assert property (select_ctrl_pass_valid && select_ctrl_pass_result.stop |->
                   select_ctrl_pass_result.release_word);

  a_winner_kept :
  assert property (select_ctrl_pass_valid && select_ctrl_pass_result.winner_valid |->
                   select_ctrl_pass_result.winner < select_ctrl_pass_result.series);

  a_failed_uncorrected :
  assert property (select_ctrl_word_valid && select_ctrl_word_result.status != STATUS_OK |->
                   select_ctrl_word_result.corrected == '0);

  // Erasure guard. A kept candidate of a word with erasures differs from the
  // hard decisions in at most n - k - 2 - f positions that are not erased.
  assign guard_on  = word_erase_en && (word_erasures != '0);
  assign guard_sum = (POS_W + 1)'(cand_informative) + (POS_W + 1)'(word_erasures) + (POS_W + 1)'(2);

  a_guard_kept :
  assert property (select_ctrl_cand_valid && select_ctrl_cand.kept && guard_on |->
                   guard_sum <= (POS_W + 1)'(word_nk));

  c_guard_drop :
  cover property (select_ctrl_cand_valid && !select_ctrl_cand.kept && guard_on
                  && guard_sum > (POS_W + 1)'(word_nk));

  // Candidate set of the release: one slot per kept candidate of the last
  // computed pass, none of them the running best's, whose metric its slot keeps
  a_kept_slots :
  assert property (select_ctrl_pass_valid |-> $countones(kept_slots_q) == 32'(kept_count_q));

  a_member_count :
  assert property (select_ctrl_word_valid && best_valid_q |-> $countones(select_release_member)
                   == 32'(kept_count_q) + 32'(!kept_slots_q[best_slot_q]));

  a_best_metric :
  assert property (best_valid_q |-> slot_metric_q[best_slot_q] == best_metric_q);

  a_member_best :
  assert property (best_valid_q |-> select_release_member[best_slot_q]);

  a_member_failed :
  assert property (select_ctrl_word_valid && !best_valid_q |-> select_release_member == '0);

  // Every word RAM slot with a bad read counts, also in the cycle that a
  // clear follows
  a_parity_count :
  assert property (disable iff (!rst_n) parity_errors == SLOT_COUNT_W'($countones(
      slot_parity_error
  )));

endmodule

bind cbt_select cbt_select_sva u_cbt_select_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .parity_errors          (parity_errors),
    .slot_parity_error      (slot_parity_error),
    .ctrl_select_word_valid (ctrl_select_word_valid),
    .ctrl_select_word_ready (ctrl_select_word_ready),
    .ctrl_select_word       (ctrl_select_word),
    .ctrl_select_pass_valid (ctrl_select_pass_valid),
    .ctrl_select_pass_ready (ctrl_select_pass_ready),
    .ctrl_select_pass       (ctrl_select_pass),
    .factor_select_valid    (factor_select_valid),
    .factor_select_ready    (factor_select_ready),
    .factor_select_series   (factor_select_series),
    .select_ctrl_cand_valid (select_ctrl_cand_valid),
    .select_ctrl_cand_ready (select_ctrl_cand_ready),
    .select_ctrl_cand       (select_ctrl_cand),
    .select_ctrl_pass_valid (select_ctrl_pass_valid),
    .select_ctrl_pass_ready (select_ctrl_pass_ready),
    .select_ctrl_pass_result(select_ctrl_pass_result),
    .select_ctrl_word_valid (select_ctrl_word_valid),
    .select_ctrl_word_ready (select_ctrl_word_ready),
    .select_ctrl_word_result(select_ctrl_word_result),
    .select_release_member  (select_release_member),
    .kept_slots_q           (kept_slots_q),
    .kept_count_q           (kept_count_q),
    .slot_metric_q          (slot_metric_q),
    .word_accept            (word_accept),
    .rebuild_cmd_valid      (rebuild_cmd_valid),
    .rebuild_cmd_ready      (rebuild_cmd_ready),
    .free_slot              (free_slot),
    .best_valid_q           (best_valid_q),
    .best_slot_q            (best_slot_q),
    .best_metric_q          (best_metric_q),
    .word_erase_en          (word_q.erase_en),
    .word_erasures          (word_q.erasures),
    .word_nk                (word_q.code.nk),
    .cand_informative       (cand_result_q.informative),
    .clear                  (clear)
);
