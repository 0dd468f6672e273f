// Checks for cbt_ext_pack

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_ext_pack_sva
  import cbt_pkg::*;
#(
    parameter  int unsigned CHUNKS  = 16,
    localparam int unsigned COUNT_W = $clog2(CHUNKS + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 src_pack_valid,
    input logic                 pack_src_ready,
    input ext_sym_t             src_pack_data,
    input logic                 src_pack_last,
    input logic [    SEQ_W-1:0] src_pack_seq,
    input logic [ROB_IDX_W-1:0] src_pack_rob_idx,
    input logic [    SYM_W-1:0] symbol_index_q,
    input logic [  COUNT_W-1:0] queued_q,
    input logic [  COUNT_W-1:0] meta_count,
    input logic                 meta_in_ready,
    input logic                 chunk_done,
    input logic                 dma_pack_chunk_pop,
    input logic                 pack_dma_chunk_valid,
    input logic                 dma_pack_slot_free
);

  localparam logic [SYM_W-1:0] LAST_INDEX = SYM_W'(N_MAX - 1);

  logic                 symbol_fire;
  logic [    SEQ_W-1:0] word_seq_q;
  logic [ROB_IDX_W-1:0] word_rob_idx_q;

  assign symbol_fire = src_pack_valid && pack_src_ready;

  always_ff @(posedge clk) begin
    if (symbol_fire) begin
      word_seq_q     <= src_pack_seq;
      word_rob_idx_q <= src_pack_rob_idx;
    end
  end

  // Source side, held while stalled and with one seq and index per word
  a_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    src_pack_valid && !pack_src_ready |=> src_pack_valid && $stable(src_pack_data) &&
      $stable(src_pack_last) && $stable(src_pack_seq) && $stable(src_pack_rob_idx));

  a_src_word_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    symbol_fire && (symbol_index_q != '0) |-> (src_pack_seq == word_seq_q) &&
      (src_pack_rob_idx == word_rob_idx_q));

  a_src_index_matches_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    symbol_fire |-> src_pack_rob_idx == src_pack_seq[ROB_IDX_W-1:0]);

  a_src_word_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    symbol_fire && (symbol_index_q == LAST_INDEX) |-> src_pack_last);

  // Chunk boundaries every 16 symbols and at the word's end
  a_chunk_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    chunk_done == (symbol_fire && (src_pack_last || (symbol_index_q[3:0] == 4'hF))));

  // Slots and the chunk FIFO
  a_queued_range :
  assert property (@(posedge clk) disable iff (!rst_n) queued_q <= COUNT_W'(CHUNKS));

  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_done |-> meta_in_ready);

  a_meta_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) meta_count <= queued_q);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dma_pack_chunk_pop |-> pack_dma_chunk_valid);

  a_free_queued :
  assert property (@(posedge clk) disable iff (!rst_n) dma_pack_slot_free |-> queued_q != '0);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) queued_q == COUNT_W'(CHUNKS));

endmodule

bind cbt_ext_pack cbt_ext_pack_sva #(
    .CHUNKS(CHUNKS)
) u_cbt_ext_pack_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .src_pack_valid      (src_pack_valid),
    .pack_src_ready      (pack_src_ready),
    .src_pack_data       (src_pack_data),
    .src_pack_last       (src_pack_last),
    .src_pack_seq        (src_pack_seq),
    .src_pack_rob_idx    (src_pack_rob_idx),
    .symbol_index_q      (symbol_index_q),
    .queued_q            (queued_q),
    .meta_count          (meta_count),
    .meta_in_ready       (meta_in_ready),
    .chunk_done          (chunk_done),
    .dma_pack_chunk_pop  (dma_pack_chunk_pop),
    .pack_dma_chunk_valid(pack_dma_chunk_valid),
    .dma_pack_slot_free  (dma_pack_slot_free)
);

/* verilator lint_on SYNCASYNCNET */
