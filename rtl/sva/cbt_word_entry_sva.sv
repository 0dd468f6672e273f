// Word entry checks
module cbt_word_entry_sva
  import cbt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  comb_entry_valid,
    input logic                  comb_entry_ready,
    input logic                  comb_entry_first,
    input logic                  rob_entry_alloc_ready,
    input logic                  ret_entry_slot_valid,
    input logic                  write_valid_q,
    input logic                  syn_fifo_in_ready,
    input logic [HARD_SLOTS-1:0] credit_free_q,
    input logic                  correct_entry_credit_valid,
    input logic [HARD_SLOT_W-1:0] correct_entry_credit_slot
);

  // Push never meets a full FIFO
  a_syn_push_space :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> syn_fifo_in_ready);

  // First symbol only with every resource
  a_first_has_resources :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_entry_valid && comb_entry_ready && comb_entry_first
      |-> rob_entry_alloc_ready && ret_entry_slot_valid && (credit_free_q != '0));

  // Credit returned only while taken
  a_credit_return_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      correct_entry_credit_valid |-> !credit_free_q[correct_entry_credit_slot]);

endmodule

bind cbt_word_entry cbt_word_entry_sva u_cbt_word_entry_sva (.*);
