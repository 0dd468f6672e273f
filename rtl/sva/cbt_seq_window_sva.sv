// Checks for cbt_seq_window

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_seq_window_sva
  import cbt_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [SEQ_W-1:0] seq,
    input logic             seq_step,
    input logic             seq_restart,
    input logic [SEQ_W-1:0] cons_idx,
    input logic [SEQ_W-1:0] outside_mask,
    input logic             window_trusted,
    input logic             window_open
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Known control
  a_control_known :
  assert property (!$isunknown({seq_step, seq_restart, window_trusted}));

  // A trusted number got there by its steps alone
  a_steps :
  assert property (window_trusted |->
    seq == $past(seq, 2) + SEQ_W'($past(seq_step, 2)) + SEQ_W'($past(seq_step)));

  // A trusted result is the test of the current number against CONS_IDX two
  // cycles back and the mask one cycle back
  a_result :
  assert property (window_trusted |->
    window_open == !(|((seq - $past(cons_idx, 2)) & $past(outside_mask))));

  // Two cycles untrusted after a restart
  a_restart :
  assert property (seq_restart |=> !window_trusted ##1 !window_trusted);

  c_two_steps :
  cover property (window_trusted && $past(seq_step) && $past(seq_step, 2));

endmodule

bind cbt_seq_window cbt_seq_window_sva u_cbt_seq_window_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq           (seq),
    .seq_step      (seq_step),
    .seq_restart   (seq_restart),
    .cons_idx      (cons_idx),
    .outside_mask  (outside_mask),
    .window_trusted(window_trusted),
    .window_open   (window_open)
);

/* verilator lint_on SYNCASYNCNET */
