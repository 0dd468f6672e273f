// Word entry: gives each released word its sequence number, reorder buffer
// entry, retention slot and hard-path credit (a hard slot, or n entries of the
// hard word buffer's ring for a word of n <= 8), then fans its symbols out to
// the retention store, the hard word buffer and the syndrome unit. All three
// resources are presented as ready-to-take state, so the first symbol of a
// word is accepted in the cycle after the last symbol of the previous one.
module cbt_word_entry
  import cbt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // released words from the combining unit
    input  logic      comb_entry_valid,
    output logic      comb_entry_ready,
    input  sym_llr_t  comb_entry_llr,
    input  logic      comb_entry_first,
    input  logic      comb_entry_last,
    input  logic      comb_entry_poison,
    input  word_hdr_t comb_entry_hdr,

    // reorder buffer allocation
    input  logic                        rob_entry_alloc_ready,
    output logic                        entry_rob_alloc_valid,
    input  logic       [     SEQ_W-1:0] rob_entry_seq,
    input  logic       [ ROB_IDX_W-1:0] rob_entry_idx,
    output logic       [     TAG_W-1:0] entry_rob_tag,
    output logic       [  CW_IDX_W-1:0] entry_rob_cw_index,
    output logic       [PROF_IDX_W-1:0] entry_rob_profile,
    output logic       [     SYM_W-1:0] entry_rob_k,
    output rec_flags_t                  entry_rob_flags,
    output logic       [           2:0] entry_rob_copies,

    // retention slot allocation and writes
    input  logic                      ret_entry_slot_valid,
    input  logic     [RET_SLOT_W-1:0] ret_entry_slot,
    output logic                      entry_ret_alloc,
    output logic                      entry_ret_wr_en,
    output logic     [RET_SLOT_W-1:0] entry_ret_wr_slot,
    output logic     [     POS_W-1:0] entry_ret_wr_addr,
    output sym_llr_t                  entry_ret_wr_data,

    // hard-path credits and hard word buffer writes
    input  logic                        correct_entry_credit_valid,
    input  logic      [HARD_SLOT_W-1:0] correct_entry_credit_slot,
    input  logic                        correct_entry_ring_valid,
    input  logic      [      POS_W-1:0] correct_entry_ring_count,
    output logic                        entry_hbuf_wr_en,
    output logic                        entry_hbuf_wr_ring,
    output logic      [HARD_SLOT_W-1:0] entry_hbuf_wr_slot,
    output logic      [      POS_W-1:0] entry_hbuf_wr_addr,
    output hard_sym_t                   entry_hbuf_wr_data,

    // syndrome unit
    output logic                  entry_syn_valid,
    input  logic                  entry_syn_ready,
    output logic      [SYM_W-1:0] entry_syn_sym,
    output logic                  entry_syn_erased,
    output logic                  entry_syn_first,
    output logic                  entry_syn_last,
    output logic                  entry_syn_poison,
    output word_ctx_t             entry_syn_ctx,

    output logic word_entered,
    output logic erased_symbol,
    output logic word_erased,
    output logic word_erase_limit
);

  // Two symbols can be in flight behind an accept, so acceptance keeps three
  // FIFO entries free.
  localparam int unsigned SYN_FIFO_DEPTH = 5;
  localparam int unsigned SYN_IN_FLIGHT = 3;
  localparam int unsigned SYN_COUNT_W = $clog2(SYN_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic             erased;
    logic             first;
    logic             last;
    logic             poison;
    word_ctx_t        ctx;
  } syn_item_t;

  logic      [  HARD_SLOTS-1:0]            credit_free_q;
  logic      [  HARD_SLOTS-1:0]            credit_take_mask;
  logic      [  HARD_SLOTS-1:0]            credit_return_mask;
  logic                                    credit_avail;
  logic      [ HARD_SLOT_W-1:0]            credit_slot;

  // Ring of the hard word buffer
  logic      [ HARD_RING_W:0]              ring_free_q;
  logic      [ HARD_RING_W-1:0]            ring_next_q;
  logic                                    ring_word;
  logic                                    ring_ok;
  logic                                    ring_take;
  logic                                    ring_q;
  logic      [ HARD_RING_W-1:0]            ring_base_q;
  logic      [ HARD_RING_W-1:0]            ring_address;
  logic      [       POS_W-1:0]            hbuf_addr_now;
  logic                                    stage_ring_q;
  logic      [       POS_W-1:0]            stage_hbuf_addr_q;
  logic                                    write_ring_q;
  logic      [       POS_W-1:0]            write_hbuf_addr_q;

  logic                                    resources_ok;
  logic                                    syn_space_ok;
  logic                                    accept;
  logic                                    accept_first;

  word_ctx_t                               ctx_next;
  word_ctx_t                               ctx_q;
  logic      [       POS_W-1:0]            index_q;
  logic      [       POS_W-1:0]            index_now;

  logic                                    stage_valid_q;
  sym_llr_t                                stage_llr_q;
  logic                                    stage_first_q;
  logic                                    stage_last_q;
  logic                                    stage_poison_q;
  logic      [       POS_W-1:0]            stage_index_q;
  word_ctx_t                               stage_ctx_q;

  logic      [       SYM_W-1:0]            stage_hard;
  logic      [BITS_PER_SYM-1:0][REL_W-1:0] stage_magnitude;
  logic                                    stage_erased;

  logic                                    write_valid_q;
  sym_llr_t                                write_llr_q;
  logic      [       SYM_W-1:0]            write_hard_q;
  logic      [BITS_PER_SYM-1:0][REL_W-1:0] write_magnitude_q;
  logic                                    write_erased_q;
  logic                                    write_first_q;
  logic                                    write_last_q;
  logic                                    write_poison_q;
  logic      [       POS_W-1:0]            write_index_q;
  word_ctx_t                               write_ctx_q;

  logic      [             3:0][REL_W-1:0] rel_level1;
  logic      [             1:0][REL_W-1:0] rel_level2;
  logic      [       REL_W-1:0]            write_rel;

  logic      [ ERASE_CNT_W-1:0]            erase_count_q;
  logic      [ ERASE_CNT_W-1:0]            erase_count_next;
  logic                                    erase_over_limit;

  syn_item_t                               syn_fifo_in;
  syn_item_t                               syn_fifo_out;
  // Acceptance keeps two entries free, so the push never meets a full FIFO;
  // the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    syn_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ SYN_COUNT_W-1:0]            syn_fifo_count;

  // lowest free hard-path credit
  always_comb begin
    credit_avail = 1'b0;
    credit_slot  = '0;
    for (int slot = HARD_SLOTS - 1; slot >= 0; slot--) begin
      if (credit_free_q[slot]) begin
        credit_avail = 1'b1;
        credit_slot  = HARD_SLOT_W'(slot);
      end
    end
  end

  // A short word needs ring entries in place of a hard slot. Room is judged
  // for the longest short word, so that the ready does not wait for a
  // compare with the header's n.
  assign ring_word = (comb_entry_hdr.prof.user.n <= POS_W'(HARD_RING_N));
  assign ring_ok   = (ring_free_q >= (HARD_RING_W + 1)'(HARD_RING_N));

  // acceptance
  assign resources_ok = rob_entry_alloc_ready && ret_entry_slot_valid
      && (ring_word ? ring_ok : credit_avail);
  assign syn_space_ok = (syn_fifo_count <= SYN_COUNT_W'(SYN_FIFO_DEPTH - SYN_IN_FLIGHT));
  assign comb_entry_ready = syn_space_ok && (!comb_entry_first || resources_ok);
  assign accept = comb_entry_valid && comb_entry_ready;
  assign accept_first = accept && comb_entry_first;

  assign entry_rob_alloc_valid = accept_first;
  assign entry_ret_alloc = accept_first;
  assign entry_rob_tag = comb_entry_hdr.tag;
  assign entry_rob_cw_index = comb_entry_hdr.cw_index;
  assign entry_rob_profile = comb_entry_hdr.prof.index;
  assign entry_rob_k = comb_entry_hdr.prof.user.k;
  always_comb begin
    entry_rob_flags = '0;
    entry_rob_flags.length_error = comb_entry_hdr.length_error;
    entry_rob_flags.combined = (comb_entry_hdr.copies != '0);
  end
  assign entry_rob_copies = 3'(comb_entry_hdr.copies) + 3'd1;
  assign word_entered = accept_first;

  // credit mask
  always_comb begin
    credit_take_mask   = '0;
    credit_return_mask = '0;
    if (accept_first && !ring_word) credit_take_mask[credit_slot] = 1'b1;
    if (correct_entry_credit_valid) credit_return_mask[correct_entry_credit_slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_free_q <= '1;
    end else if (accept_first || correct_entry_credit_valid) begin
      credit_free_q <= (credit_free_q & ~credit_take_mask) | credit_return_mask;
    end
  end

  // Ring entries, taken in entry order and given back n at a time in the
  // same order by the correction stream
  assign ring_take = accept_first && ring_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_free_q <= (HARD_RING_W + 1)'(HARD_RING);
      ring_next_q <= '0;
    end else begin
      if (ring_take || correct_entry_ring_valid) begin
        ring_free_q <= ring_free_q
            - (ring_take ? comb_entry_hdr.prof.user.n : '0)
            + (correct_entry_ring_valid ? correct_entry_ring_count : '0);
      end
      if (ring_take) begin
        ring_next_q <= ring_next_q + HARD_RING_W'(comb_entry_hdr.prof.user.n);
      end
    end
  end

  // word context
  always_comb begin
    ctx_next.hdr       = comb_entry_hdr;
    ctx_next.seq       = rob_entry_seq;
    ctx_next.rob_idx   = rob_entry_idx;
    ctx_next.ret_slot  = ret_entry_slot;
    ctx_next.hard_slot = ring_word ? '0 : credit_slot;
  end

  assign index_now = comb_entry_first ? '0 : index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q   <= '0;
      index_q <= '0;
    end else if (accept) begin
      if (comb_entry_first) ctx_q <= ctx_next;
      index_q <= index_now + POS_W'(1);
    end
  end

  // Ring base of the word being taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q      <= 1'b0;
      ring_base_q <= '0;
    end else if (accept_first) begin
      ring_q      <= ring_word;
      ring_base_q <= ring_next_q;
    end
  end

  // Hard word buffer address, the ring entry of a short word
  assign ring_address = (comb_entry_first ? ring_next_q : ring_base_q) + HARD_RING_W'(index_now);
  assign hbuf_addr_now = (comb_entry_first ? ring_word : ring_q) ? POS_W'(ring_address) : index_now;

  // symbol stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage_llr_q    <= comb_entry_llr;
      stage_first_q  <= comb_entry_first;
      stage_last_q   <= comb_entry_last;
      stage_poison_q <= comb_entry_poison;
      stage_index_q  <= index_now;
      stage_ctx_q    <= comb_entry_first ? ctx_next : ctx_q;
      stage_ring_q   <= comb_entry_first ? ring_word : ring_q;
      stage_hbuf_addr_q <= hbuf_addr_now;
    end
  end

  // hard decision and bit magnitudes
  always_comb begin
    for (int bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
      stage_hard[bit_index] = stage_llr_q[bit_index][LLR_W-1];
      stage_magnitude[bit_index] = stage_llr_q[bit_index][LLR_W-1]
          ? (~stage_llr_q[bit_index] + REL_W'(1)) : stage_llr_q[bit_index];
    end
  end

  // Erased symbol, all eight sums zero on an ERASE_EN profile
  assign stage_erased = stage_ctx_q.hdr.prof.user.erase_en && (stage_llr_q == '0);

  // write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      write_llr_q       <= stage_llr_q;
      write_hard_q      <= stage_hard;
      write_magnitude_q <= stage_magnitude;
      write_erased_q    <= stage_erased;
      write_first_q     <= stage_first_q;
      write_last_q      <= stage_last_q;
      write_poison_q    <= stage_poison_q;
      write_index_q     <= stage_index_q;
      write_ctx_q       <= stage_ctx_q;
      write_ring_q      <= stage_ring_q;
      write_hbuf_addr_q <= stage_hbuf_addr_q;
    end
  end

  // reliability, a three-level minimum tree
  always_comb begin
    for (int pair = 0; pair < 4; pair++) begin
      rel_level1[pair] = (write_magnitude_q[2*pair] < write_magnitude_q[2*pair+1])
          ? write_magnitude_q[2*pair] : write_magnitude_q[2*pair+1];
    end
    for (int pair = 0; pair < 2; pair++) begin
      rel_level2[pair] = (rel_level1[2*pair] < rel_level1[2*pair+1])
          ? rel_level1[2*pair] : rel_level1[2*pair+1];
    end
    write_rel = (rel_level2[0] < rel_level2[1]) ? rel_level2[0] : rel_level2[1];
  end

  // fan-out
  assign entry_ret_wr_en    = write_valid_q;
  assign entry_ret_wr_slot  = write_ctx_q.ret_slot;
  assign entry_ret_wr_addr  = write_index_q;
  assign entry_ret_wr_data  = write_llr_q;

  assign entry_hbuf_wr_en   = write_valid_q;
  assign entry_hbuf_wr_ring = write_ring_q;
  assign entry_hbuf_wr_slot = write_ctx_q.hard_slot;
  assign entry_hbuf_wr_addr = write_hbuf_addr_q;
  assign entry_hbuf_wr_data = '{erased: write_erased_q, hard: write_hard_q, rel: write_rel};

  // Erasure count f of the word at the write stage
  assign erase_count_next = (write_first_q ? '0 : erase_count_q)
      + ERASE_CNT_W'(write_erased_q);
  assign erase_over_limit = write_ctx_q.hdr.prof.user.erase_en
      && (erase_count_next > ERASE_CNT_W'(write_ctx_q.hdr.prof.user.erase_max));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_count_q <= '0;
    end else if (write_valid_q) begin
      erase_count_q <= erase_count_next;
    end
  end

  // Erasure events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_symbol    <= 1'b0;
      word_erased      <= 1'b0;
      word_erase_limit <= 1'b0;
    end else begin
      erased_symbol    <= write_valid_q && write_erased_q;
      word_erased      <= write_valid_q && write_last_q && (erase_count_next != '0);
      word_erase_limit <= write_valid_q && write_last_q && erase_over_limit;
    end
  end

  always_comb begin
    syn_fifo_in.sym    = write_hard_q;
    syn_fifo_in.erased = write_erased_q;
    syn_fifo_in.first  = write_first_q;
    syn_fifo_in.last   = write_last_q;
    syn_fifo_in.poison = write_poison_q;
    syn_fifo_in.ctx    = write_ctx_q;
  end

  cbt_fifo #(
      .WIDTH($bits(syn_item_t)),
      .DEPTH(SYN_FIFO_DEPTH)
  ) u_syn_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_valid_q),
      .in_ready (syn_fifo_in_ready),
      .in_data  (syn_fifo_in),
      .out_valid(entry_syn_valid),
      .out_ready(entry_syn_ready),
      .out_data (syn_fifo_out),
      .count    (syn_fifo_count),
      .clear    (1'b0)
  );

  assign entry_syn_sym    = syn_fifo_out.sym;
  assign entry_syn_erased = syn_fifo_out.erased;
  assign entry_syn_first  = syn_fifo_out.first;
  assign entry_syn_last   = syn_fifo_out.last;
  assign entry_syn_poison = syn_fifo_out.poison;
  assign entry_syn_ctx    = syn_fifo_out.ctx;

endmodule
