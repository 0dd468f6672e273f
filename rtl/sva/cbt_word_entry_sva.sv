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
    input logic                  write_first_q,
    input logic                  write_last_q,
    input logic                  write_erased_q,
    input sym_llr_t              write_llr_q,
    input logic                  write_erase_en,
    input logic [POS_W-1:0]      write_index_q,
    input logic [ERASE_CNT_W-1:0] erase_count_next,
    input hard_sym_t             entry_hbuf_wr_data,
    input logic                  erased_symbol,
    input logic                  word_erased,
    input logic                  word_erase_limit,
    input logic                  syn_fifo_in_ready,
    input logic [HARD_SLOTS-1:0] credit_free_q,
    input logic                  correct_entry_credit_valid,
    input logic [HARD_SLOT_W-1:0] correct_entry_credit_slot,
    input logic                  ring_word,
    input logic                  ring_ok,
    input logic [HARD_RING_W:0]  ring_free_q,
    input logic                  correct_entry_ring_valid,
    input logic [POS_W-1:0]      correct_entry_ring_count
);

  // Push never meets a full FIFO
  a_syn_push_space :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> syn_fifo_in_ready);

  // First symbol only with every resource
  a_first_has_resources :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_entry_valid && comb_entry_ready && comb_entry_first
      |-> rob_entry_alloc_ready && ret_entry_slot_valid
          && (ring_word ? ring_ok : (credit_free_q != '0)));

  // Ring entries: never more free than the ring holds, and a word gives back
  // no more than was taken
  a_ring_free_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_free_q <= (HARD_RING_W + 1)'(HARD_RING));

  a_ring_return_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      correct_entry_ring_valid
      |-> 32'(ring_free_q) + 32'(correct_entry_ring_count) <= HARD_RING);

  // Credit returned only while taken
  a_credit_return_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      correct_entry_credit_valid |-> !credit_free_q[correct_entry_credit_slot]);

  // Erased mark is the zero test of the eight sums on an ERASE_EN profile
  a_erased_zero_test :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q |-> write_erased_q
          == (write_erase_en && (write_llr_q == '0)));

  a_erased_decides_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q && write_erased_q
      |-> entry_hbuf_wr_data.erased && (entry_hbuf_wr_data.hard == '0)
          && (entry_hbuf_wr_data.rel == '0));

  // f never exceeds the positions entered
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q |-> 32'(erase_count_next) <= 32'(write_index_q) + 1);

  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q && write_first_q |-> write_index_q == '0);

  // Events
  a_symbol_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      erased_symbol == $past(write_valid_q && write_erased_q));

  a_limit_is_erased :
  assert property (@(posedge clk) disable iff (!rst_n) word_erase_limit |-> word_erased);

  a_word_event_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_erased |-> $past(write_valid_q && write_last_q));

  c_word_erase_limit :
  cover property (@(posedge clk) disable iff (!rst_n) word_erase_limit);

endmodule

bind cbt_word_entry cbt_word_entry_sva u_cbt_word_entry_sva (
    .write_erase_en(write_ctx_q.hdr.prof.user.erase_en),
    .*
);
