// Byte packer and data queue bank for one output DMA source. Bytes are packed
// into 16-byte beats and written straight into this source's own slots of
// the data queue, one slot of 256 bytes per word, used in turn. A finished
// word's details wait in a small FIFO with the ticket that places it in the
// DMA's production order, and its slot is freed once the DMA has read it.
module cbt_dma_pack
  import cbt_pkg::*;
#(
    parameter  int unsigned WORDS    = 4,
    parameter  int unsigned TICKET_W = 4,
    localparam int unsigned SLOT_W   = $clog2(WORDS),
    localparam int unsigned BEAT_W   = $clog2(SLOT_BYTES / AXI_STRB_W),
    localparam int unsigned RAM_AW   = SLOT_W + BEAT_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // Source byte stream
    input  logic                  src_pack_valid,
    output logic                  pack_src_ready,
    input  logic [     SYM_W-1:0] src_pack_byte,
    input  logic                  src_pack_last,
    input  logic [     SEQ_W-1:0] src_pack_seq,
    input  logic [ ROB_IDX_W-1:0] src_pack_rob_idx,
    // Word finished this cycle and the ticket it gets
    output logic                  pack_dma_word_done,
    input  logic [  TICKET_W-1:0] dma_pack_ticket,
    // Oldest queued word of this source
    output logic                  pack_dma_word_valid,
    input  logic                  dma_pack_word_pop,
    output logic [  TICKET_W-1:0] pack_dma_word_ticket,
    output logic [    SLOT_W-1:0] pack_dma_word_slot,
    output logic [     SEQ_W-1:0] pack_dma_word_seq,
    output logic [ ROB_IDX_W-1:0] pack_dma_word_rob_idx,
    output logic [     SYM_W-1:0] pack_dma_word_last_byte,
    // Beat reads and slot release
    input  logic                  dma_pack_read_enable,
    input  logic [    RAM_AW-1:0] dma_pack_read_address,
    output logic [AXI_DATA_W-1:0] pack_dma_read_data,
    output logic                  pack_dma_parity_error,
    input  logic                  dma_pack_slot_free
);

  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned COUNT_W = $clog2(WORDS + 1);
  localparam int unsigned META_W = TICKET_W + SLOT_W + SEQ_W + ROB_IDX_W + SYM_W;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(WORDS);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  typedef struct packed {
    logic [TICKET_W-1:0]  ticket;
    logic [SLOT_W-1:0]    slot;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [SYM_W-1:0]     last_byte;
  } word_meta_t;

  logic       [  SYM_W-1:0]            byte_index_q;
  logic       [ SLOT_W-1:0]            write_slot_q;
  logic       [COUNT_W-1:0]            queued_q;
  logic       [  LANES-1:0][SYM_W-1:0] lanes_q;
  logic       [  LANES-1:0][SYM_W-1:0] beat_data;
  logic       [ LANE_W-1:0]            lane;
  logic                                byte_fire;
  logic                                beat_done;
  logic                                word_done;
  word_meta_t                          meta_in;
  word_meta_t                          meta_out;
  // The slot count keeps the FIFO from filling, so only the checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                meta_in_ready;
  logic       [COUNT_W-1:0]            meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte handshake
  assign pack_src_ready     = (queued_q != FULL_COUNT);
  assign byte_fire          = src_pack_valid && pack_src_ready;
  assign lane               = byte_index_q[LANE_W-1:0];
  assign beat_done          = byte_fire && ((lane == LAST_LANE) || src_pack_last);
  assign word_done          = byte_fire && src_pack_last;

  assign pack_dma_word_done = word_done;

  // Beat assembly
  // Lanes past a word's last byte are written as zeros. They are never
  // strobed, but the queue's parity covers them, and a lane that no word has
  // written since reset would leave the parity of the last beat unknown.
  always_comb begin
    for (int byte_lane = 0; byte_lane < LANES; byte_lane++) begin
      if (LANE_W'(byte_lane) == lane) begin
        beat_data[byte_lane] = src_pack_byte;
      end else if (src_pack_last && (LANE_W'(byte_lane) > lane)) begin
        beat_data[byte_lane] = '0;
      end else begin
        beat_data[byte_lane] = lanes_q[byte_lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (byte_fire) begin
      lanes_q[lane] <= src_pack_byte;
    end
  end

  // Word position and slot ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_index_q <= '0;
      write_slot_q <= '0;
      queued_q     <= '0;
    end else begin
      if (byte_fire) begin
        byte_index_q <= word_done ? '0 : byte_index_q + 1'b1;
      end
      if (word_done) begin
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (word_done != dma_pack_slot_free) begin
        queued_q <= word_done ? queued_q + 1'b1 : queued_q - 1'b1;
      end
    end
  end

  // Slot storage, 16 beats per word
  cbt_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(WORDS * (SLOT_BYTES / AXI_STRB_W))
  ) u_queue_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (beat_done),
      .write_address({write_slot_q, byte_index_q[SYM_W-1:LANE_W]}),
      .write_data   (beat_data),
      .read_enable  (dma_pack_read_enable),
      .read_address (dma_pack_read_address),
      .read_data    (pack_dma_read_data),
      .parity_error (pack_dma_parity_error),
      .clear        (1'b0)
  );

  // Finished words in production order of this source
  assign meta_in = '{
          ticket: dma_pack_ticket,
          slot: write_slot_q,
          seq: src_pack_seq,
          rob_idx: src_pack_rob_idx,
          last_byte: byte_index_q
      };

  cbt_fifo #(
      .WIDTH(META_W),
      .DEPTH(WORDS)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_done),
      .in_ready (meta_in_ready),
      .in_data  (meta_in),
      .out_valid(pack_dma_word_valid),
      .out_ready(dma_pack_word_pop),
      .out_data (meta_out),
      .count    (meta_count),
      .clear    (1'b0)
  );

  assign pack_dma_word_ticket    = meta_out.ticket;
  assign pack_dma_word_slot      = meta_out.slot;
  assign pack_dma_word_seq       = meta_out.seq;
  assign pack_dma_word_rob_idx   = meta_out.rob_idx;
  assign pack_dma_word_last_byte = meta_out.last_byte;

endmodule
