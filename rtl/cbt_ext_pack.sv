// Extrinsic chunk queue of one output DMA source. Symbols are paired into
// 16-byte beats (symbol 2i in the low half) and written into this source's
// own 8-beat chunk slots, used in turn. A chunk ends after its sixteenth
// symbol or the word's last one, and its details then wait in a FIFO with
// the ticket that places it in the DMA's extrinsic order until the DMA has
// read it.
module cbt_ext_pack
  import cbt_pkg::*;
#(
    parameter  int unsigned CHUNKS   = 16,
    parameter  int unsigned TICKET_W = 6,
    localparam int unsigned SLOT_W   = $clog2(CHUNKS),
    localparam int unsigned BEAT_W   = $clog2(EXT_CHUNK_BEATS),
    localparam int unsigned RAM_AW   = SLOT_W + BEAT_W,
    localparam int unsigned CHUNK_W  = SYM_W - $clog2(EXT_CHUNK_SYMS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // Source symbol stream
    input  logic                  src_pack_valid,
    output logic                  pack_src_ready,
    input  ext_sym_t              src_pack_data,
    input  logic                  src_pack_last,
    input  logic [     SEQ_W-1:0] src_pack_seq,
    input  logic [ ROB_IDX_W-1:0] src_pack_rob_idx,
    // Chunk finished this cycle and the ticket it gets
    output logic                  pack_dma_chunk_done,
    input  logic [  TICKET_W-1:0] dma_pack_ticket,
    // Oldest queued chunk of this source
    output logic                  pack_dma_chunk_valid,
    input  logic                  dma_pack_chunk_pop,
    output logic [  TICKET_W-1:0] pack_dma_chunk_ticket,
    output logic [    SLOT_W-1:0] pack_dma_chunk_slot,
    output logic [     SEQ_W-1:0] pack_dma_chunk_seq,
    output logic [ ROB_IDX_W-1:0] pack_dma_chunk_rob_idx,
    output logic [   CHUNK_W-1:0] pack_dma_chunk_index,
    output logic [    BEAT_W-1:0] pack_dma_chunk_last_beat,
    output logic                  pack_dma_chunk_half,
    // Beat reads and slot release
    input  logic                  dma_pack_read_enable,
    input  logic [    RAM_AW-1:0] dma_pack_read_address,
    output logic [AXI_DATA_W-1:0] pack_dma_read_data,
    output logic                  pack_dma_parity_error,
    input  logic                  dma_pack_slot_free
);

  localparam int unsigned COUNT_W = $clog2(CHUNKS + 1);
  localparam int unsigned META_W = TICKET_W + SLOT_W + SEQ_W + ROB_IDX_W + CHUNK_W + BEAT_W + 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(CHUNKS);

  typedef struct packed {
    logic [TICKET_W-1:0]  ticket;
    logic [SLOT_W-1:0]    slot;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [CHUNK_W-1:0]   index;
    logic [BEAT_W-1:0]    last_beat;
    logic                 half;
  } chunk_meta_t;

  logic        [    SYM_W-1:0] symbol_index_q;
  logic        [   SLOT_W-1:0] write_slot_q;
  logic        [  COUNT_W-1:0] queued_q;
  ext_sym_t                    even_symbol_q;
  logic                        symbol_fire;
  logic                        odd_symbol;
  logic                        beat_done;
  logic                        chunk_done;
  logic        [AXI_DATA_W-1:0] beat_data;
  chunk_meta_t                 meta_in;
  chunk_meta_t                 meta_out;
  // The slot count keeps the FIFO from filling, so only the checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        meta_in_ready;
  logic        [  COUNT_W-1:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Symbol handshake
  assign pack_src_ready = (queued_q != FULL_COUNT);
  assign symbol_fire    = src_pack_valid && pack_src_ready;
  assign odd_symbol     = symbol_index_q[0];
  assign beat_done      = symbol_fire && (odd_symbol || src_pack_last);
  assign chunk_done     = symbol_fire && ((symbol_index_q[3:0] == 4'hF) || src_pack_last);

  assign pack_dma_chunk_done = chunk_done;

  // Beat assembly, an even last symbol alone in the low half
  always_comb begin
    if (odd_symbol) begin
      beat_data = {src_pack_data, even_symbol_q};
    end else begin
      beat_data = {EXT_SYM_W'(0), src_pack_data};
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_fire && !odd_symbol) begin
      even_symbol_q <= src_pack_data;
    end
  end

  // Symbol position and slot ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_index_q <= '0;
      write_slot_q   <= '0;
      queued_q       <= '0;
    end else begin
      if (symbol_fire) begin
        symbol_index_q <= src_pack_last ? '0 : symbol_index_q + 1'b1;
      end
      if (chunk_done) begin
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (chunk_done != dma_pack_slot_free) begin
        queued_q <= chunk_done ? queued_q + 1'b1 : queued_q - 1'b1;
      end
    end
  end

  // Chunk storage, 8 beats per slot
  cbt_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(CHUNKS * EXT_CHUNK_BEATS)
  ) u_queue_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (beat_done),
      .write_address({write_slot_q, symbol_index_q[BEAT_W:1]}),
      .write_data   (beat_data),
      .read_enable  (dma_pack_read_enable),
      .read_address (dma_pack_read_address),
      .read_data    (pack_dma_read_data),
      .parity_error (pack_dma_parity_error),
      .clear        (1'b0)
  );

  // Finished chunks in production order of this source
  assign meta_in = '{
          ticket: dma_pack_ticket,
          slot: write_slot_q,
          seq: src_pack_seq,
          rob_idx: src_pack_rob_idx,
          index: symbol_index_q[SYM_W-1:$clog2(EXT_CHUNK_SYMS)],
          last_beat: symbol_index_q[BEAT_W:1],
          half: !odd_symbol
      };

  cbt_fifo #(
      .WIDTH(META_W),
      .DEPTH(CHUNKS)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk_done),
      .in_ready (meta_in_ready),
      .in_data  (meta_in),
      .out_valid(pack_dma_chunk_valid),
      .out_ready(dma_pack_chunk_pop),
      .out_data (meta_out),
      .count    (meta_count),
      .clear    (1'b0)
  );

  assign pack_dma_chunk_ticket    = meta_out.ticket;
  assign pack_dma_chunk_slot      = meta_out.slot;
  assign pack_dma_chunk_seq       = meta_out.seq;
  assign pack_dma_chunk_rob_idx   = meta_out.rob_idx;
  assign pack_dma_chunk_index     = meta_out.index;
  assign pack_dma_chunk_last_beat = meta_out.last_beat;
  assign pack_dma_chunk_half      = meta_out.half;

endmodule
