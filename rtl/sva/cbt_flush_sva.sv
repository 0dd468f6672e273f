// Checks for cbt_flush

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_flush_sva
  import cbt_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ctrl_flush_start,
    input logic             flush_active,
    input logic             flush_done,
    input logic             input_idle,
    input logic             buffer_idle,
    input logic             combine_idle,
    input logic [SEQ_W-1:0] rob_next_seq,
    input logic [SEQ_W-1:0] dma_prod_idx,
    input logic             dma_halted,
    input logic             flush_hold,
    input logic             flush_drain,
    input logic             flush_abort,
    input logic             flush_mark,
    input logic             flush_restart,
    input logic             busy
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_control_known :
  assert property (!$isunknown(
      {flush_active, flush_done, flush_hold, flush_drain, flush_abort, flush_mark, flush_restart}
  ));

  // Every control holds for the whole flush
  a_hold_active :
  assert property (flush_hold == flush_active);

  a_abort_active :
  assert property (flush_abort == flush_active);

  a_drain_active :
  assert property (flush_drain |-> busy);

  // One mark per flush, at its start, and the start restarts the output
  a_mark_start :
  assert property (flush_mark |-> ctrl_flush_start && !busy);

  a_mark_restart :
  assert property (flush_mark |-> flush_restart);

  a_start_busy :
  assert property (ctrl_flush_start && !busy |=> busy);

  // The end condition, and the input released in the next cycle
  a_done_condition :
  assert property (flush_done |-> busy && input_idle && buffer_idle && combine_idle &&
    (dma_prod_idx == rob_next_seq) && !dma_halted);

  a_done_ends :
  assert property (flush_done |=> !busy);

  a_done_pulse :
  assert property (flush_done |=> !flush_done);

  // A record is answered at most once per sequence number given
  a_prod_behind_next :
  assert property ((rob_next_seq - dma_prod_idx) <= ROB_DEPTH);

  c_flush_done :
  cover property (flush_done);

  c_restart_in_flush :
  cover property (ctrl_flush_start && busy);

endmodule

bind cbt_flush cbt_flush_sva u_cbt_flush_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_flush_start(ctrl_flush_start),
    .flush_active    (flush_active),
    .flush_done      (flush_done),
    .input_idle      (input_idle),
    .buffer_idle     (buffer_idle),
    .combine_idle    (combine_idle),
    .rob_next_seq    (rob_next_seq),
    .dma_prod_idx    (dma_prod_idx),
    .dma_halted      (dma_halted),
    .flush_hold      (flush_hold),
    .flush_drain     (flush_drain),
    .flush_abort     (flush_abort),
    .flush_mark      (flush_mark),
    .flush_restart   (flush_restart),
    .busy            (busy)
);

/* verilator lint_on SYNCASYNCNET */
