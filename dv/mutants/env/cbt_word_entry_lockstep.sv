// Lockstep miter of word entry against its mutant, with the invariants that
// make it provable by induction
module cbt_word_entry_lockstep
  import cbt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      comb_entry_valid,
    input sym_llr_t  comb_entry_llr,
    input logic      comb_entry_first,
    input logic      comb_entry_last,
    input logic      comb_entry_poison,
    input word_hdr_t comb_entry_hdr,

    input logic                 rob_entry_alloc_ready,
    input logic [    SEQ_W-1:0] rob_entry_seq,
    input logic [ROB_IDX_W-1:0] rob_entry_idx,

    input logic                  ret_entry_slot_valid,
    input logic [RET_SLOT_W-1:0] ret_entry_slot,

    input logic                   correct_entry_credit_valid,
    input logic [HARD_SLOT_W-1:0] correct_entry_credit_slot,
    input logic                   correct_entry_ring_valid,
    input logic [      POS_W-1:0] correct_entry_ring_count,

    input logic entry_syn_ready
);

  localparam int unsigned FIFO_DEPTH = 5;

  typedef struct packed {
    logic                   comb_entry_ready;
    logic                   entry_rob_alloc_valid;
    logic [TAG_W-1:0]       entry_rob_tag;
    logic [CW_IDX_W-1:0]    entry_rob_cw_index;
    logic [PROF_IDX_W-1:0]  entry_rob_profile;
    logic [SYM_W-1:0]       entry_rob_k;
    rec_flags_t             entry_rob_flags;
    logic [2:0]             entry_rob_copies;
    logic                   entry_ret_alloc;
    logic                   entry_ret_wr_en;
    logic [RET_SLOT_W-1:0]  entry_ret_wr_slot;
    logic [POS_W-1:0]       entry_ret_wr_addr;
    sym_llr_t               entry_ret_wr_data;
    logic                   entry_hbuf_wr_en;
    logic                   entry_hbuf_wr_ring;
    logic [HARD_SLOT_W-1:0] entry_hbuf_wr_slot;
    logic [POS_W-1:0]       entry_hbuf_wr_addr;
    hard_sym_t              entry_hbuf_wr_data;
    logic                   entry_syn_valid;
    logic [SYM_W-1:0]       entry_syn_sym;
    logic                   entry_syn_first;
    logic                   entry_syn_last;
    logic                   entry_syn_poison;
    word_ctx_t              entry_syn_ctx;
    logic                   entry_syn_erased;
    logic                   word_entered;
    logic                   erased_symbol;
    logic                   word_erased;
    logic                   word_erase_limit;
  } entry_outputs_t;

  entry_outputs_t gold_out;
  entry_outputs_t gate_out;

  // Both copies
  cbt_word_entry_env gold (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .comb_entry_valid          (comb_entry_valid),
      .comb_entry_ready          (gold_out.comb_entry_ready),
      .comb_entry_llr            (comb_entry_llr),
      .comb_entry_first          (comb_entry_first),
      .comb_entry_last           (comb_entry_last),
      .comb_entry_poison         (comb_entry_poison),
      .comb_entry_hdr            (comb_entry_hdr),
      .rob_entry_alloc_ready     (rob_entry_alloc_ready),
      .entry_rob_alloc_valid     (gold_out.entry_rob_alloc_valid),
      .rob_entry_seq             (rob_entry_seq),
      .rob_entry_idx             (rob_entry_idx),
      .entry_rob_tag             (gold_out.entry_rob_tag),
      .entry_rob_cw_index        (gold_out.entry_rob_cw_index),
      .entry_rob_profile         (gold_out.entry_rob_profile),
      .entry_rob_k               (gold_out.entry_rob_k),
      .entry_rob_flags           (gold_out.entry_rob_flags),
      .entry_rob_copies          (gold_out.entry_rob_copies),
      .ret_entry_slot_valid      (ret_entry_slot_valid),
      .ret_entry_slot            (ret_entry_slot),
      .entry_ret_alloc           (gold_out.entry_ret_alloc),
      .entry_ret_wr_en           (gold_out.entry_ret_wr_en),
      .entry_ret_wr_slot         (gold_out.entry_ret_wr_slot),
      .entry_ret_wr_addr         (gold_out.entry_ret_wr_addr),
      .entry_ret_wr_data         (gold_out.entry_ret_wr_data),
      .correct_entry_credit_valid(correct_entry_credit_valid),
      .correct_entry_credit_slot (correct_entry_credit_slot),
      .correct_entry_ring_valid  (correct_entry_ring_valid),
      .correct_entry_ring_count  (correct_entry_ring_count),
      .entry_hbuf_wr_en          (gold_out.entry_hbuf_wr_en),
      .entry_hbuf_wr_ring        (gold_out.entry_hbuf_wr_ring),
      .entry_hbuf_wr_slot        (gold_out.entry_hbuf_wr_slot),
      .entry_hbuf_wr_addr        (gold_out.entry_hbuf_wr_addr),
      .entry_hbuf_wr_data        (gold_out.entry_hbuf_wr_data),
      .entry_syn_valid           (gold_out.entry_syn_valid),
      .entry_syn_ready           (entry_syn_ready),
      .entry_syn_sym             (gold_out.entry_syn_sym),
      .entry_syn_first           (gold_out.entry_syn_first),
      .entry_syn_last            (gold_out.entry_syn_last),
      .entry_syn_poison          (gold_out.entry_syn_poison),
      .entry_syn_ctx             (gold_out.entry_syn_ctx),
      .entry_syn_erased          (gold_out.entry_syn_erased),
      .word_entered              (gold_out.word_entered),
      .erased_symbol             (gold_out.erased_symbol),
      .word_erased               (gold_out.word_erased),
      .word_erase_limit          (gold_out.word_erase_limit)
  );

  cbt_word_entry_env_gate gate (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .comb_entry_valid          (comb_entry_valid),
      .comb_entry_ready          (gate_out.comb_entry_ready),
      .comb_entry_llr            (comb_entry_llr),
      .comb_entry_first          (comb_entry_first),
      .comb_entry_last           (comb_entry_last),
      .comb_entry_poison         (comb_entry_poison),
      .comb_entry_hdr            (comb_entry_hdr),
      .rob_entry_alloc_ready     (rob_entry_alloc_ready),
      .entry_rob_alloc_valid     (gate_out.entry_rob_alloc_valid),
      .rob_entry_seq             (rob_entry_seq),
      .rob_entry_idx             (rob_entry_idx),
      .entry_rob_tag             (gate_out.entry_rob_tag),
      .entry_rob_cw_index        (gate_out.entry_rob_cw_index),
      .entry_rob_profile         (gate_out.entry_rob_profile),
      .entry_rob_k               (gate_out.entry_rob_k),
      .entry_rob_flags           (gate_out.entry_rob_flags),
      .entry_rob_copies          (gate_out.entry_rob_copies),
      .ret_entry_slot_valid      (ret_entry_slot_valid),
      .ret_entry_slot            (ret_entry_slot),
      .entry_ret_alloc           (gate_out.entry_ret_alloc),
      .entry_ret_wr_en           (gate_out.entry_ret_wr_en),
      .entry_ret_wr_slot         (gate_out.entry_ret_wr_slot),
      .entry_ret_wr_addr         (gate_out.entry_ret_wr_addr),
      .entry_ret_wr_data         (gate_out.entry_ret_wr_data),
      .correct_entry_credit_valid(correct_entry_credit_valid),
      .correct_entry_credit_slot (correct_entry_credit_slot),
      .correct_entry_ring_valid  (correct_entry_ring_valid),
      .correct_entry_ring_count  (correct_entry_ring_count),
      .entry_hbuf_wr_en          (gate_out.entry_hbuf_wr_en),
      .entry_hbuf_wr_ring        (gate_out.entry_hbuf_wr_ring),
      .entry_hbuf_wr_slot        (gate_out.entry_hbuf_wr_slot),
      .entry_hbuf_wr_addr        (gate_out.entry_hbuf_wr_addr),
      .entry_hbuf_wr_data        (gate_out.entry_hbuf_wr_data),
      .entry_syn_valid           (gate_out.entry_syn_valid),
      .entry_syn_ready           (entry_syn_ready),
      .entry_syn_sym             (gate_out.entry_syn_sym),
      .entry_syn_first           (gate_out.entry_syn_first),
      .entry_syn_last            (gate_out.entry_syn_last),
      .entry_syn_poison          (gate_out.entry_syn_poison),
      .entry_syn_ctx             (gate_out.entry_syn_ctx),
      .entry_syn_erased          (gate_out.entry_syn_erased),
      .word_entered              (gate_out.word_entered),
      .erased_symbol             (gate_out.erased_symbol),
      .word_erased               (gate_out.word_erased),
      .word_erase_limit          (gate_out.word_erase_limit)
  );

  // Occupied entries of the syndrome FIFO, counted from the read pointer
  function automatic logic occupied(int unsigned entry, int unsigned read_ptr, int unsigned count);
    return ((entry + FIFO_DEPTH - read_ptr) % FIFO_DEPTH) < count;
  endfunction

  always_comb begin
    // What the miter is for
    assert (gold_out == gate_out);

    // Control state in step
    assert (gold.env_started_q == gate.env_started_q);
    assert (gold.env_word_open_q == gate.env_word_open_q);
    assert (gold.u_entry.credit_free_q == gate.u_entry.credit_free_q);
    assert (gold.u_entry.ring_free_q == gate.u_entry.ring_free_q);
    assert (gold.u_entry.ring_next_q == gate.u_entry.ring_next_q);
    assert (gold.u_entry.ring_q == gate.u_entry.ring_q);
    assert (gold.u_entry.ring_base_q == gate.u_entry.ring_base_q);
    assert (gold.u_entry.index_q == gate.u_entry.index_q);
    assert (gold.u_entry.stage_valid_q == gate.u_entry.stage_valid_q);
    assert (gold.u_entry.write_valid_q == gate.u_entry.write_valid_q);
    assert (gold.u_entry.u_syn_fifo.write_ptr_q == gate.u_entry.u_syn_fifo.write_ptr_q);
    assert (gold.u_entry.u_syn_fifo.read_ptr_q == gate.u_entry.u_syn_fifo.read_ptr_q);
    assert (gold.u_entry.u_syn_fifo.count_q == gate.u_entry.u_syn_fifo.count_q);
    assert (gold.u_entry.erase_count_q == gate.u_entry.erase_count_q);

    // The FIFO's own pointer arithmetic
    assert (gold.u_entry.u_syn_fifo.count_q <= FIFO_DEPTH);
    assert (gold.u_entry.u_syn_fifo.read_ptr_q < FIFO_DEPTH);
    assert (gold.u_entry.u_syn_fifo.write_ptr_q ==
            (gold.u_entry.u_syn_fifo.read_ptr_q + gold.u_entry.u_syn_fifo.count_q) % FIFO_DEPTH);

    // The context register differs only until a word has been opened, which
    // is the claim of the proof
    if (gold.env_word_open_q) assert (gold.u_entry.ctx_q == gate.u_entry.ctx_q);

    // Data in step wherever it is valid
    if (gold.u_entry.stage_valid_q) begin
      assert (gold.u_entry.stage_llr_q == gate.u_entry.stage_llr_q);
      assert (gold.u_entry.stage_first_q == gate.u_entry.stage_first_q);
      assert (gold.u_entry.stage_last_q == gate.u_entry.stage_last_q);
      assert (gold.u_entry.stage_poison_q == gate.u_entry.stage_poison_q);
      assert (gold.u_entry.stage_index_q == gate.u_entry.stage_index_q);
      assert (gold.u_entry.stage_ctx_q == gate.u_entry.stage_ctx_q);
      assert (gold.u_entry.stage_ring_q == gate.u_entry.stage_ring_q);
      assert (gold.u_entry.stage_hbuf_addr_q == gate.u_entry.stage_hbuf_addr_q);
    end
    if (gold.u_entry.write_valid_q) begin
      assert (gold.u_entry.write_llr_q == gate.u_entry.write_llr_q);
      assert (gold.u_entry.write_hard_q == gate.u_entry.write_hard_q);
      assert (gold.u_entry.write_magnitude_q == gate.u_entry.write_magnitude_q);
      assert (gold.u_entry.write_first_q == gate.u_entry.write_first_q);
      assert (gold.u_entry.write_last_q == gate.u_entry.write_last_q);
      assert (gold.u_entry.write_poison_q == gate.u_entry.write_poison_q);
      assert (gold.u_entry.write_erased_q == gate.u_entry.write_erased_q);
      assert (gold.u_entry.write_index_q == gate.u_entry.write_index_q);
      assert (gold.u_entry.write_ctx_q == gate.u_entry.write_ctx_q);
      assert (gold.u_entry.write_ring_q == gate.u_entry.write_ring_q);
      assert (gold.u_entry.write_hbuf_addr_q == gate.u_entry.write_hbuf_addr_q);
    end
    for (int unsigned entry = 0; entry < FIFO_DEPTH; entry++) begin
      if (occupied(
              entry, gold.u_entry.u_syn_fifo.read_ptr_q, gold.u_entry.u_syn_fifo.count_q
          )) begin
        assert (gold.u_entry.u_syn_fifo.entry_q[entry] == gate.u_entry.u_syn_fifo.entry_q[entry]);
      end
    end
  end

endmodule
