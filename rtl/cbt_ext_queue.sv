// Extrinsic side of the output DMA: one chunk queue per source, a deeper one
// for the correction stream, and the head chunk in production order. A ticket
// handed out when a chunk's last symbol is taken orders the chunks of every
// source, and the head register holds the chunk with the next ticket until the
// DMA issues its burst. The head's window test and burst address take two
// stages, and a new head waits for both.
module cbt_ext_queue
  import cbt_pkg::*;
#(
    parameter  int unsigned NUM_SRC     = 4,
    parameter  int unsigned CHUNKS      = 16,
    parameter  int unsigned HARD_CHUNKS = CHUNKS,
    localparam int unsigned SLOT_W      = $clog2((HARD_CHUNKS > CHUNKS) ? HARD_CHUNKS : CHUNKS),
    localparam int unsigned SRC_W       = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1,
    localparam int unsigned BEAT_W      = $clog2(EXT_CHUNK_BEATS),
    localparam int unsigned RAM_AW      = SLOT_W + BEAT_W,
    localparam int unsigned CHUNK_W     = SYM_W - $clog2(EXT_CHUNK_SYMS)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Region, window and the DMA's mask of sequence bits past the ring
    // Bits below a chunk are 0 by definition
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [AXI_ADDR_W-1:0]               ext_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [    SEQ_W-1:0]               cons_idx,
    input  logic     [    SEQ_W-1:0]               outside_mask,
    // Extrinsic sources
    input  logic     [  NUM_SRC-1:0]               src_ext_valid,
    output logic     [  NUM_SRC-1:0]               src_ext_ready,
    input  ext_sym_t [  NUM_SRC-1:0]               src_ext_data,
    input  logic     [  NUM_SRC-1:0]               src_ext_last,
    input  logic     [  NUM_SRC-1:0][   SEQ_W-1:0] src_ext_seq,
    input  logic     [  NUM_SRC-1:0][ROB_IDX_W-1:0] src_ext_rob_idx,
    // Chunks queued, for the reorder buffer
    output logic     [  NUM_SRC-1:0]               ext_chunk_done,
    // Head chunk
    output logic                                   ext_head_valid,
    output logic                                   ext_head_ready,
    output logic     [AXI_ADDR_W-1:0]               ext_head_addr,
    input  logic                                   ext_head_take,
    output logic     [    SRC_W-1:0]               ext_head_src,
    output logic     [   SLOT_W-1:0]               ext_head_slot,
    output logic     [    SEQ_W-1:0]               ext_head_seq,
    output logic     [ROB_IDX_W-1:0]               ext_head_rob_idx,
    output logic     [  CHUNK_W-1:0]               ext_head_index,
    output logic     [   BEAT_W-1:0]               ext_head_last_beat,
    output logic                                   ext_head_half,
    // Beat reads and slot release
    input  logic     [  NUM_SRC-1:0]               ext_read_enable,
    input  logic     [   RAM_AW-1:0]               ext_read_address,
    output logic     [  NUM_SRC-1:0][AXI_DATA_W-1:0] ext_read_data,
    output logic     [  NUM_SRC-1:0]               ext_parity_error,
    input  logic     [  NUM_SRC-1:0]               ext_slot_free
);

  localparam int unsigned TICKET_W = $clog2(HARD_CHUNKS + (NUM_SRC - 1) * CHUNKS) + 1;
  localparam int unsigned INDEX_W = RING_LOG2_MAX;
  localparam int unsigned LOW_W = EXT_SLOT_SHIFT + INDEX_W;
  localparam int unsigned HIGH_W = AXI_ADDR_W - LOW_W;
  localparam int unsigned CHUNK_SHIFT = EXT_SLOT_SHIFT - CHUNK_W;
  localparam logic [1:0] SETTLE_CYCLES = 2'd2;

  logic [NUM_SRC-1:0]                queued_valid;
  logic [NUM_SRC-1:0]                queued_pop;
  logic [NUM_SRC-1:0][ TICKET_W-1:0] queued_ticket;
  logic [NUM_SRC-1:0][   SLOT_W-1:0] queued_slot;
  logic [NUM_SRC-1:0][    SEQ_W-1:0] queued_seq;
  logic [NUM_SRC-1:0][ROB_IDX_W-1:0] queued_rob_idx;
  logic [NUM_SRC-1:0][  CHUNK_W-1:0] queued_index;
  logic [NUM_SRC-1:0][   BEAT_W-1:0] queued_last_beat;
  logic [NUM_SRC-1:0]                queued_half;
  logic [NUM_SRC-1:0][ TICKET_W-1:0] chunk_ticket;
  logic [ TICKET_W-1:0]              tail_ticket_q;
  logic [ TICKET_W-1:0]              tail_ticket_next;
  logic [ TICKET_W-1:0]              head_ticket_q;
  logic [NUM_SRC-1:0]                head_match;
  logic                              head_load;
  logic                              head_valid_q;
  logic [    SRC_W-1:0]              match_src;
  logic [   SLOT_W-1:0]              match_slot;
  logic [    SEQ_W-1:0]              match_seq;
  logic [ROB_IDX_W-1:0]              match_rob_idx;
  logic [  CHUNK_W-1:0]              match_index;
  logic [   BEAT_W-1:0]              match_last_beat;
  logic                              match_half;
  logic [  INDEX_W-1:0]              slot_index;
  logic [    SEQ_W-1:0]              distance_q;
  logic                              in_window_q;
  logic [          1:0]              settle_q;
  logic [    INDEX_W:0]              addr_low_q;
  logic [   HIGH_W-1:0]              addr_high_q;

  // Tickets, consecutive in source order within a cycle
  always_comb begin
    tail_ticket_next = tail_ticket_q;
    for (int s = 0; s < NUM_SRC; s++) begin
      chunk_ticket[s] = tail_ticket_next;
      if (ext_chunk_done[s]) begin
        tail_ticket_next = tail_ticket_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_ticket_q <= '0;
    end else if (|ext_chunk_done) begin
      tail_ticket_q <= tail_ticket_next;
    end
  end

  // Chunk queues
  // Source 0, the correction stream, gets the deeper queue. Its chunks wait
  // behind those of the soft sources that release at the same time, while
  // each soft source only ever needs room for the one word it releases.
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    localparam int unsigned SOURCE_CHUNKS = (s == 0) ? HARD_CHUNKS : CHUNKS;
    localparam int unsigned SOURCE_SLOT_W = $clog2(SOURCE_CHUNKS);

    cbt_ext_pack #(
        .CHUNKS  (SOURCE_CHUNKS),
        .TICKET_W(TICKET_W)
    ) u_pack (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .src_pack_valid          (src_ext_valid[s]),
        .pack_src_ready          (src_ext_ready[s]),
        .src_pack_data           (src_ext_data[s]),
        .src_pack_last           (src_ext_last[s]),
        .src_pack_seq            (src_ext_seq[s]),
        .src_pack_rob_idx        (src_ext_rob_idx[s]),
        .pack_dma_chunk_done     (ext_chunk_done[s]),
        .dma_pack_ticket         (chunk_ticket[s]),
        .pack_dma_chunk_valid    (queued_valid[s]),
        .dma_pack_chunk_pop      (queued_pop[s]),
        .pack_dma_chunk_ticket   (queued_ticket[s]),
        .pack_dma_chunk_slot     (queued_slot[s][SOURCE_SLOT_W-1:0]),
        .pack_dma_chunk_seq      (queued_seq[s]),
        .pack_dma_chunk_rob_idx  (queued_rob_idx[s]),
        .pack_dma_chunk_index    (queued_index[s]),
        .pack_dma_chunk_last_beat(queued_last_beat[s]),
        .pack_dma_chunk_half     (queued_half[s]),
        .dma_pack_read_enable    (ext_read_enable[s]),
        .dma_pack_read_address   (ext_read_address[SOURCE_SLOT_W+BEAT_W-1:0]),
        .pack_dma_read_data      (ext_read_data[s]),
        .pack_dma_parity_error   (ext_parity_error[s]),
        .dma_pack_slot_free      (ext_slot_free[s])
    );

    if (SOURCE_SLOT_W < SLOT_W) begin : g_narrow
      assign queued_slot[s][SLOT_W-1:SOURCE_SLOT_W] = '0;
    end
  end

  // Head chunk
  // The fields are taken in the loop, so no source index reads past the
  // last source.
  always_comb begin
    match_src       = '0;
    match_slot      = '0;
    match_seq       = '0;
    match_rob_idx   = '0;
    match_index     = '0;
    match_last_beat = '0;
    match_half      = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      head_match[s] = queued_valid[s] && (queued_ticket[s] == head_ticket_q);
      if (head_match[s]) begin
        match_src       = SRC_W'(s);
        match_slot      = queued_slot[s];
        match_seq       = queued_seq[s];
        match_rob_idx   = queued_rob_idx[s];
        match_index     = queued_index[s];
        match_last_beat = queued_last_beat[s];
        match_half      = queued_half[s];
      end
    end
  end

  assign head_load  = (|head_match) && (!head_valid_q || ext_head_take);
  assign queued_pop = head_load ? head_match : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      head_ticket_q <= '0;
    end else begin
      if (head_load || ext_head_take) begin
        head_valid_q <= head_load;
      end
      if (head_load) begin
        head_ticket_q <= head_ticket_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      ext_head_src       <= match_src;
      ext_head_slot      <= match_slot;
      ext_head_seq       <= match_seq;
      ext_head_rob_idx   <= match_rob_idx;
      ext_head_index     <= match_index;
      ext_head_last_beat <= match_last_beat;
      ext_head_half      <= match_half;
    end
  end

  assign ext_head_valid = head_valid_q;

  // Window and address of the head chunk
  // A new head waits two cycles for the distance and then its high bits,
  // and the base is added above the slot offset with the carry one cycle
  // later
  assign slot_index = ext_head_seq[INDEX_W-1:0] & ~outside_mask[INDEX_W-1:0];

  always_ff @(posedge clk) begin
    distance_q  <= ext_head_seq - cons_idx;
    addr_low_q  <= {1'b0, ext_base[LOW_W-1:EXT_SLOT_SHIFT]} + {1'b0, slot_index};
    addr_high_q <= ext_base[AXI_ADDR_W-1:LOW_W] + HIGH_W'(addr_low_q[INDEX_W]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_window_q <= 1'b0;
      settle_q    <= '0;
    end else begin
      in_window_q <= !(|(distance_q & outside_mask));
      if (head_load || !head_valid_q) begin
        settle_q <= '0;
      end else if (settle_q != SETTLE_CYCLES) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign ext_head_ready = head_valid_q && (settle_q == SETTLE_CYCLES) && in_window_q;
  assign ext_head_addr  = {addr_high_q, addr_low_q[INDEX_W-1:0], ext_head_index, CHUNK_SHIFT'(0)};

endmodule
