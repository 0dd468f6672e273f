// Assertions for cbt_correct_decide
module cbt_correct_decide_sva (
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
    input logic release_escalate
);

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
    .release_escalate        (release_escalate)
);
