// Assertions for cbt_correct_decide
module cbt_correct_decide_sva
  import cbt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stream_decide_valid,
    input logic stream_decide_takes_done,
    input logic decide_stream_free,
    input logic fin_valid,
    input logic hold,
    input logic esc_valid,
    input logic result_valid,
    input logic release_ok,
    input logic release_escalate,
    input logic decide_esc_valid,
    input logic esc_erase_en,
    input logic [NK_W-1:0] esc_nk,
    input logic [ERASE_CNT_W-1:0] esc_erasures
);

  logic esc_at_guard;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A word's last symbol passes only into a free decision register
  a_decide_when_free :
  assert property (stream_decide_valid |-> decide_stream_free);

  // One word in the decision stage at a time
  a_one_word :
  assert property ($onehot0({fin_valid, hold, esc_valid}));

  a_result_after_fin :
  assert property (result_valid |-> !fin_valid);

  a_one_release :
  assert property (!(release_ok && release_escalate));

  // No escalation request for a word at f = n - k - 2
  assign esc_at_guard = esc_erase_en && (esc_erasures != '0)
      && (esc_erasures == ERASE_CNT_W'(esc_nk) - ERASE_CNT_W'(2));

  a_guard_no_escalation :
  assert property (decide_esc_valid |-> !esc_at_guard);

  c_outcome_held :
  cover property (fin_valid && !stream_decide_takes_done);

endmodule

bind cbt_correct_decide cbt_correct_decide_sva u_cbt_correct_decide_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .stream_decide_valid     (stream_decide_valid),
    .stream_decide_takes_done(stream_decide_takes_done),
    .decide_stream_free      (decide_stream_free),
    .fin_valid               (fin_valid_q),
    .hold                    (hold_q),
    .esc_valid               (esc_valid_q),
    .result_valid            (result_valid_q),
    .release_ok              (release_ok),
    .release_escalate        (release_escalate),
    .decide_esc_valid        (decide_esc_valid),
    .esc_erase_en            (decide_esc_req.ctx.hdr.prof.user.erase_en),
    .esc_nk                  (decide_esc_req.ctx.hdr.prof.nk),
    .esc_erasures            (decide_esc_req.erasures)
);
