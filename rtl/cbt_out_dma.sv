// AXI4 write manager for data slots, extrinsic slots and completion records.
// Every source's words are queued whole and its extrinsic symbols in chunks
// of up to 8 beats, and tickets handed out as words and chunks finish put
// each class into one production order across sources. At every issue a
// record goes first, then data, then extrinsic, and the window tests of
// records and data run ahead of the issue, so both can go out in every
// cycle. Responses go back to the reorder buffer, and a failed record write
// halts the output.
module cbt_out_dma
  import cbt_pkg::*;
#(
    parameter  int unsigned NUM_SRC         = 4,
    parameter  int unsigned SRC_WORDS       = 4,
    parameter  int unsigned EXT_CHUNKS      = 16,
    parameter  int unsigned HARD_EXT_CHUNKS = 32,
    parameter  int unsigned MAX_BURSTS      = 32,
    localparam int unsigned SLOT_W          = $clog2(SRC_WORDS),
    localparam int unsigned EXT_SLOT_W      =
        $clog2((HARD_EXT_CHUNKS > EXT_CHUNKS) ? HARD_EXT_CHUNKS : EXT_CHUNKS),
    localparam int unsigned SRC_W           = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Data sources
    input  logic    [   NUM_SRC-1:0]                src_dma_valid,
    output logic    [   NUM_SRC-1:0]                src_dma_ready,
    input  logic    [   NUM_SRC-1:0][    SYM_W-1:0] src_dma_byte,
    input  logic    [   NUM_SRC-1:0]                src_dma_last,
    input  logic    [   NUM_SRC-1:0][    SEQ_W-1:0] src_dma_seq,
    input  logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] src_dma_rob_idx,
    // Extrinsic sources
    input  logic    [   NUM_SRC-1:0]                src_ext_valid,
    output logic    [   NUM_SRC-1:0]                src_ext_ready,
    input  ext_sym_t [  NUM_SRC-1:0]                src_ext_data,
    input  logic    [   NUM_SRC-1:0]                src_ext_last,
    input  logic    [   NUM_SRC-1:0][    SEQ_W-1:0] src_ext_seq,
    input  logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] src_ext_rob_idx,
    // Ring set-up and pointers
    // Low address bits below a slot or a record are 0 by definition
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [AXI_ADDR_W-1:0]                slot_base,
    input  logic    [AXI_ADDR_W-1:0]                ring_base,
    input  logic    [AXI_ADDR_W-1:0]                ext_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [           4:0]                ring_log2,
    input  logic    [     SEQ_W-1:0]                cons_idx,
    output logic    [     SEQ_W-1:0]                prod_idx,
    output logic                                    dma_halted,
    output logic    [     SEQ_W-1:0]                dma_err_seq,
    output logic                                    irq_dma_error,
    output logic                                    parity_error,
    input  logic                                    flush_restart,
    // Word entry: the next sequence number, its allocation and the window
    input  logic    [     SEQ_W-1:0]                entry_seq,
    input  logic                                    entry_alloc,
    output logic                                    entry_window_open,
    // Reorder buffer
    output logic    [   NUM_SRC-1:0]                dma_rob_enq_valid,
    output logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx,
    output logic    [   NUM_SRC-1:0]                dma_rob_ext_enq_valid,
    output logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx,
    output logic                                    dma_rob_resp_valid,
    output logic    [ ROB_IDX_W-1:0]                dma_rob_resp_idx,
    output logic                                    dma_rob_resp_bus_error,
    output logic                                    dma_rob_resp_poisoned,
    input  logic                                    rob_dma_rec_valid,
    output logic                                    dma_rob_rec_ready,
    input  record_t                                 rob_dma_rec,
    output logic                                    dma_rob_rec_done,
    output logic                                    dma_rob_rewind,
    // AXI4 write channels
    output logic    [  AXI_ID_W-1:0]                m_axi_awid,
    output logic    [AXI_ADDR_W-1:0]                m_axi_awaddr,
    output logic    [           7:0]                m_axi_awlen,
    output logic    [           2:0]                m_axi_awsize,
    output logic    [           1:0]                m_axi_awburst,
    output logic                                    m_axi_awlock,
    output logic    [           3:0]                m_axi_awcache,
    output logic    [           2:0]                m_axi_awprot,
    output logic    [           3:0]                m_axi_awqos,
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic    [AXI_DATA_W-1:0]                m_axi_wdata,
    output logic    [AXI_STRB_W-1:0]                m_axi_wstrb,
    output logic                                    m_axi_wlast,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    // One ID, so bid carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [  AXI_ID_W-1:0]                m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [           1:0]                m_axi_bresp,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready
);

  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_W = $clog2(SLOT_BYTES / AXI_STRB_W);
  localparam int unsigned RAM_AW = SLOT_W + BEAT_W;
  localparam int unsigned EXT_BEAT_W = $clog2(EXT_CHUNK_BEATS);
  localparam int unsigned EXT_RAM_AW = EXT_SLOT_W + EXT_BEAT_W;
  localparam int unsigned CHUNK_W = SYM_W - $clog2(EXT_CHUNK_SYMS);
  localparam int unsigned BURST_SLOT_W = (EXT_SLOT_W > SLOT_W) ? EXT_SLOT_W : SLOT_W;
  localparam int unsigned TICKET_W = $clog2(NUM_SRC * SRC_WORDS) + 1;
  localparam int unsigned BURST_CNT_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned SLOT_SHIFT = $clog2(SLOT_BYTES);
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned INDEX_W = RING_LOG2_MAX;
  localparam int unsigned DATA_LOW_W = SLOT_SHIFT + INDEX_W;
  localparam int unsigned DATA_HIGH_W = AXI_ADDR_W - DATA_LOW_W;
  localparam int unsigned REC_LOW_W = RECORD_SHIFT + INDEX_W;
  localparam int unsigned REC_HIGH_W = AXI_ADDR_W - REC_LOW_W;
  localparam int unsigned REC_AHEAD = 2;
  localparam int unsigned REC_QUEUE_DEPTH = 2;
  localparam int unsigned W_QUEUE_DEPTH = 4;
  localparam int unsigned REC_COUNT_W = $clog2(REC_QUEUE_DEPTH + 1);
  localparam int unsigned W_COUNT_W = $clog2(W_QUEUE_DEPTH + 1);
  localparam logic [BURST_CNT_W-1:0] BURST_LIMIT = BURST_CNT_W'(MAX_BURSTS);
  localparam logic [BURST_CNT_W-1:0] EXT_BURST_LIMIT = BURST_CNT_W'(MAX_BURSTS - 2);
  localparam logic [LANE_W-1:0] HALF_LAST_LANE = LANE_W'(LANES / 2 - 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  // Data word on its way to the issue
  typedef struct packed {
    logic [SRC_W-1:0]     src;
    logic [SLOT_W-1:0]    slot;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [SYM_W-1:0]     last_byte;
  } data_word_t;

  // W queue entry, one per burst in AW order
  typedef struct packed {
    logic                 is_record;
    logic                 is_ext;
    logic [SRC_W-1:0]     src;
    logic [BURST_SLOT_W-1:0] slot;
    logic [BEAT_W-1:0]    last_beat;
    logic [LANE_W-1:0]    last_lane;
    logic [ROB_IDX_W-1:0] rob_idx;
  } burst_t;

  // Response tracking, one per burst whose last beat has been formed
  typedef struct packed {
    logic                 is_record;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic                 poisoned;
  } resp_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0]     len;
  } aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  // Packers
  logic    [    NUM_SRC-1:0]                 word_done;
  logic    [    NUM_SRC-1:0][  TICKET_W-1:0] word_ticket;
  logic    [    NUM_SRC-1:0]                 queued_valid;
  logic    [    NUM_SRC-1:0]                 queued_pop;
  logic    [    NUM_SRC-1:0][  TICKET_W-1:0] queued_ticket;
  logic    [    NUM_SRC-1:0][    SLOT_W-1:0] queued_slot;
  logic    [    NUM_SRC-1:0][     SEQ_W-1:0] queued_seq;
  logic    [    NUM_SRC-1:0][ ROB_IDX_W-1:0] queued_rob_idx;
  logic    [    NUM_SRC-1:0][     SYM_W-1:0] queued_last_byte;
  logic    [    NUM_SRC-1:0]                 bank_read_enable;
  logic    [    NUM_SRC-1:0][AXI_DATA_W-1:0] bank_read_data;
  logic    [    NUM_SRC-1:0]                 bank_parity_error;
  logic    [    NUM_SRC-1:0]                 bank_slot_free;
  logic    [     RAM_AW-1:0]                 bank_read_address;
  logic    [   TICKET_W-1:0]                 tail_ticket_q;
  logic    [   TICKET_W-1:0]                 tail_ticket_next;

  // Data stages: take, test and head
  logic    [    NUM_SRC-1:0]                 take_match;
  data_word_t                                match_word;
  logic    [   TICKET_W-1:0]                 take_ticket_q;
  logic                                      take_load;
  logic                                      data_take_valid_q;
  data_word_t                                data_take_q;
  logic                                      data_take_move;
  logic                                      data_test_valid_q;
  data_word_t                                data_test_q;
  logic                                      data_test_move;
  logic                                      data_test_fresh_q;
  logic    [      SEQ_W-1:0]                 data_test_distance_q;
  logic    [      SEQ_W-1:0]                 data_test_own_distance_q;
  logic    [      INDEX_W:0]                 data_test_addr_low_q;
  logic    [      INDEX_W:0]                 data_test_own_addr_low_q;
  logic                                      data_head_valid_q;
  data_word_t                                data_head_q;
  logic                                      data_head_fresh_q;
  logic    [      SEQ_W-1:0]                 data_head_distance_q;
  logic    [      SEQ_W-1:0]                 data_head_own_distance_q;
  logic                                      data_head_in_window_q;
  logic    [      INDEX_W:0]                 data_head_addr_low_q;
  logic    [      INDEX_W:0]                 data_head_own_addr_low_q;
  logic    [      SEQ_W-1:0]                 take_distance;
  logic    [      SEQ_W-1:0]                 test_distance;
  logic    [      SEQ_W-1:0]                 head_distance;
  logic    [      SEQ_W-1:0]                 test_distance_now;
  logic    [      SEQ_W-1:0]                 head_distance_now;
  logic    [      INDEX_W:0]                 test_addr_low_now;
  logic    [      INDEX_W:0]                 head_addr_low_now;
  logic    [    INDEX_W-1:0]                 index_mask;
  logic    [    INDEX_W-1:0]                 slot_base_low;
  logic    [      INDEX_W:0]                 take_addr_low;
  logic    [      INDEX_W:0]                 test_addr_low;
  logic    [      INDEX_W:0]                 head_addr_low;

  // Extrinsic head
  logic    [    NUM_SRC-1:0]                 ext_chunk_done;
  logic    [      SRC_W-1:0]                 ext_head_src;
  logic    [ EXT_SLOT_W-1:0]                 ext_head_slot;
  logic    [  ROB_IDX_W-1:0]                 ext_head_rob_idx;
  // Head state that only the checkers read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      ext_head_valid;
  logic    [      SEQ_W-1:0]                 ext_head_seq;
  logic    [    CHUNK_W-1:0]                 ext_head_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ EXT_BEAT_W-1:0]                 ext_head_last_beat;
  logic                                      ext_head_half;
  logic                                      ext_head_take;
  logic    [    NUM_SRC-1:0]                 ext_read_enable;
  logic    [ EXT_RAM_AW-1:0]                 ext_read_address;
  logic    [    NUM_SRC-1:0][AXI_DATA_W-1:0] ext_read_data;
  logic    [    NUM_SRC-1:0]                 ext_parity_error;
  logic    [    NUM_SRC-1:0]                 ext_slot_free;
  logic                                      ext_head_ready;
  logic    [ AXI_ADDR_W-1:0]                 ext_addr;
  logic                                      ext_open_q;
  logic                                      ext_close;

  // Window and addresses
  logic    [      SEQ_W-1:0]                 outside_mask_q;
  logic                                      entry_window_trusted;
  logic                                      entry_window_in;
  logic    [      SEQ_W-1:0]                 rec_seq_q;
  logic                                      rec_step_q;
  logic                                      rec_last_q;
  logic                                      rec_window_trusted;
  logic                                      rec_window_in;
  logic    [  REC_AHEAD-1:0][   INDEX_W:0]   rec_addr_low_q;
  logic    [      INDEX_W:0]                 rec_addr_low;
  logic    [DATA_HIGH_W-1:0]                 slot_high_next_q;
  logic    [ REC_HIGH_W-1:0]                 ring_high_next_q;
  logic    [DATA_HIGH_W-1:0]                 data_addr_high;
  logic    [ REC_HIGH_W-1:0]                 rec_addr_high;
  logic    [ AXI_ADDR_W-1:0]                 data_addr;
  logic    [ AXI_ADDR_W-1:0]                 rec_addr;

  // Issue
  logic                                      halted_q;
  logic                                      restart_pending_q;
  logic    [BURST_CNT_W-1:0]                 bursts_q;
  logic                                      issue_space;
  logic                                      rec_issue;
  logic                                      data_ready;
  logic                                      data_issue;
  logic                                      ext_issue;
  logic                                      data_coming;
  logic                                      burst_issue;
  logic                                      aw_in_ready;
  aw_t                                       aw_in;
  aw_t                                       aw_out;
  burst_t                                    burst_in;
  burst_t                                    burst_out;
  logic                                      burst_valid;
  logic                                      rec_queue_pop;
  record_t                                   rec_queue_out;
  logic    [REC_COUNT_W-1:0]                 rec_queue_count;

  // W beats
  logic    [     BEAT_W-1:0]                 beat_q;
  logic                                      beat_credit;
  logic                                      beat_issue;
  logic                                      beat_last;
  logic                                      stage_valid_q;
  logic                                      stage_is_record_q;
  logic                                      stage_is_ext_q;
  logic    [      SRC_W-1:0]                 stage_src_q;
  logic                                      stage_last_q;
  logic    [     LANE_W-1:0]                 stage_last_lane_q;
  logic    [  ROB_IDX_W-1:0]                 stage_rob_idx_q;
  logic                                      burst_poisoned_q;
  logic    [ AXI_DATA_W-1:0]                 stage_bank_data;
  logic                                      stage_bank_parity;
  logic                                      stage_parity;
  logic    [ AXI_DATA_W-1:0]                 stage_raw_data;
  logic    [ AXI_STRB_W-1:0]                 stage_strb;
  w_beat_t                                   w_in;
  w_beat_t                                   w_out;
  logic    [  W_COUNT_W-1:0]                 w_count;
  logic                                      parity_error_q;

  // Responses
  resp_t                                     resp_in;
  resp_t                                     resp_out;
  logic                                      resp_push;
  logic                                      b_fire;
  logic                                      b_okay;
  logic                                      bready_q;
  logic    [      SEQ_W-1:0]                 prod_idx_q;
  logic    [      SEQ_W-1:0]                 err_seq_q;
  logic                                      irq_dma_error_q;
  logic                                      resp_valid_q;
  logic    [  ROB_IDX_W-1:0]                 resp_rob_idx_q;
  logic                                      resp_bus_error_q;
  logic                                      resp_poisoned_q;
  logic                                      rec_done_q;
  logic                                      rewind_q;

  // Queue status that only the checkers read. The issue limit keeps every
  // queue below its depth, so the design never looks at these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      burst_in_ready;
  logic    [BURST_CNT_W-1:0]                 burst_count;
  logic                                      rec_queue_in_ready;
  logic                                      rec_queue_valid;
  logic                                      w_in_ready;
  logic                                      resp_in_ready;
  logic                                      resp_valid;
  logic    [BURST_CNT_W-1:0]                 resp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Packers and tickets

  // Words finishing in one cycle take consecutive tickets in source order
  always_comb begin
    tail_ticket_next = tail_ticket_q;
    for (int s = 0; s < NUM_SRC; s++) begin
      word_ticket[s] = tail_ticket_next;
      if (word_done[s]) begin
        tail_ticket_next = tail_ticket_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_ticket_q <= '0;
    end else if (|word_done) begin
      tail_ticket_q <= tail_ticket_next;
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    cbt_dma_pack #(
        .WORDS   (SRC_WORDS),
        .TICKET_W(TICKET_W)
    ) u_pack (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .src_pack_valid         (src_dma_valid[s]),
        .pack_src_ready         (src_dma_ready[s]),
        .src_pack_byte          (src_dma_byte[s]),
        .src_pack_last          (src_dma_last[s]),
        .src_pack_seq           (src_dma_seq[s]),
        .src_pack_rob_idx       (src_dma_rob_idx[s]),
        .pack_dma_word_done     (word_done[s]),
        .dma_pack_ticket        (word_ticket[s]),
        .pack_dma_word_valid    (queued_valid[s]),
        .dma_pack_word_pop      (queued_pop[s]),
        .pack_dma_word_ticket   (queued_ticket[s]),
        .pack_dma_word_slot     (queued_slot[s]),
        .pack_dma_word_seq      (queued_seq[s]),
        .pack_dma_word_rob_idx  (queued_rob_idx[s]),
        .pack_dma_word_last_byte(queued_last_byte[s]),
        .dma_pack_read_enable   (bank_read_enable[s]),
        .dma_pack_read_address  (bank_read_address),
        .pack_dma_read_data     (bank_read_data[s]),
        .pack_dma_parity_error  (bank_parity_error[s]),
        .dma_pack_slot_free     (bank_slot_free[s])
    );

    // The reorder buffer counts a data write from the cycle its last byte
    // is taken, so a result arriving in that cycle still waits for it.
    assign dma_rob_enq_valid[s] = word_done[s];
    assign dma_rob_enq_idx[s]   = src_dma_rob_idx[s];
  end

  // Data stages
  // A word is taken from its packer when its ticket comes up, gets its
  // distance to CONS_IDX and the low address sum in the test stage, and
  // reaches the head with its window result, so it can be issued in its first
  // cycle there. Every stage passes one word per cycle.

  always_comb begin
    match_word = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      take_match[s] = queued_valid[s] && (queued_ticket[s] == take_ticket_q);
      if (take_match[s]) begin
        match_word = '{
            src: SRC_W'(s),
            slot: queued_slot[s],
            seq: queued_seq[s],
            rob_idx: queued_rob_idx[s],
            last_byte: queued_last_byte[s]
        };
      end
    end
  end

  assign data_test_move = data_test_valid_q && (!data_head_valid_q || data_issue);
  assign data_take_move = data_take_valid_q && (!data_test_valid_q || data_test_move);
  assign take_load      = (|take_match) && (!data_take_valid_q || data_take_move);
  assign queued_pop     = take_load ? take_match : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ticket_q     <= '0;
      data_take_valid_q <= 1'b0;
      data_test_valid_q <= 1'b0;
      data_head_valid_q <= 1'b0;
    end else begin
      if (take_load) begin
        take_ticket_q <= take_ticket_q + 1'b1;
      end
      if (take_load || data_take_move) begin
        data_take_valid_q <= take_load;
      end
      if (data_take_move || data_test_move) begin
        data_test_valid_q <= data_take_move;
      end
      if (data_test_move || data_issue) begin
        data_head_valid_q <= data_test_move;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_load) begin
      data_take_q <= match_word;
    end
    if (data_take_move) begin
      data_test_q <= data_take_q;
    end
    if (data_test_move) begin
      data_head_q <= data_test_q;
    end
  end

  // Extrinsic chunk queues and head

  cbt_ext_queue #(
      .NUM_SRC    (NUM_SRC),
      .CHUNKS     (EXT_CHUNKS),
      .HARD_CHUNKS(HARD_EXT_CHUNKS)
  ) u_ext_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .ext_base          (ext_base),
      .cons_idx          (cons_idx),
      .outside_mask      (outside_mask_q),
      .src_ext_valid     (src_ext_valid),
      .src_ext_ready     (src_ext_ready),
      .src_ext_data      (src_ext_data),
      .src_ext_last      (src_ext_last),
      .src_ext_seq       (src_ext_seq),
      .src_ext_rob_idx   (src_ext_rob_idx),
      .ext_chunk_done    (ext_chunk_done),
      .ext_head_valid    (ext_head_valid),
      .ext_head_ready    (ext_head_ready),
      .ext_head_addr     (ext_addr),
      .ext_head_take     (ext_head_take),
      .ext_head_src      (ext_head_src),
      .ext_head_slot     (ext_head_slot),
      .ext_head_seq      (ext_head_seq),
      .ext_head_rob_idx  (ext_head_rob_idx),
      .ext_head_index    (ext_head_index),
      .ext_head_last_beat(ext_head_last_beat),
      .ext_head_half     (ext_head_half),
      .ext_read_enable   (ext_read_enable),
      .ext_read_address  (ext_read_address),
      .ext_read_data     (ext_read_data),
      .ext_parity_error  (ext_parity_error),
      .ext_slot_free     (ext_slot_free)
  );

  // A chunk counts in the reorder buffer from the cycle its last symbol is taken
  assign dma_rob_ext_enq_valid = ext_chunk_done;
  assign dma_rob_ext_enq_idx   = src_ext_rob_idx;
  assign ext_head_take         = ext_issue;

  // Consumer window and addresses

  // Every window test takes two stages, the distance to CONS_IDX and then its
  // bits from RING_LOG2 up. CONS_IDX only grows, so a distance from an older
  // CONS_IDX errs on the safe side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outside_mask_q <= '1;
    end else begin
      for (int b = 0; b < SEQ_W; b++) begin
        outside_mask_q[b] <= (b >= int'(ring_log2));
      end
    end
  end

  // Ring addresses
  // The base is added over the INDEX_W bits above the slot or record offset
  // only, and the carry picks the base's upper bits or a register holding
  // them plus one, so an address takes a single stage.
  function automatic logic [INDEX_W:0] addr_low(logic [INDEX_W-1:0] base_low,
                                                 logic [INDEX_W-1:0] seq_low,
                                                 logic [INDEX_W-1:0] inside_low);
    return {1'b0, base_low} + {1'b0, seq_low & inside_low};
  endfunction

  assign index_mask = ~outside_mask_q[INDEX_W-1:0];

  always_ff @(posedge clk) begin
    slot_high_next_q <= slot_base[AXI_ADDR_W-1:DATA_LOW_W] + 1'b1;
    ring_high_next_q <= ring_base[AXI_ADDR_W-1:REC_LOW_W] + 1'b1;
  end

  // Data window
  // A word that stays in a stage repeats the test on its own sequence
  // number, so a CONS_IDX written while it waits reaches it two cycles later,
  // as for every other burst. A word's first result in a stage is loaded as
  // it moves in, and the stage's own repeat takes over a cycle later. This
  // keeps the move, which waits for the issue, on the register enables only.
  assign take_distance = data_take_q.seq - cons_idx;
  assign test_distance = data_test_q.seq - cons_idx;
  assign head_distance = data_head_q.seq - cons_idx;
  assign slot_base_low = slot_base[DATA_LOW_W-1:SLOT_SHIFT];
  assign take_addr_low = addr_low(slot_base_low, data_take_q.seq[INDEX_W-1:0], index_mask);
  assign test_addr_low = addr_low(slot_base_low, data_test_q.seq[INDEX_W-1:0], index_mask);
  assign head_addr_low = addr_low(slot_base_low, data_head_q.seq[INDEX_W-1:0], index_mask);

  always_ff @(posedge clk) begin
    if (data_take_move) begin
      data_test_distance_q <= take_distance;
      data_test_addr_low_q <= take_addr_low;
    end
    if (data_test_move) begin
      data_head_distance_q <= test_distance;
      data_head_addr_low_q <= test_addr_low_now;
    end
    data_test_own_distance_q <= test_distance;
    data_test_own_addr_low_q <= test_addr_low;
    data_head_own_distance_q <= head_distance;
    data_head_own_addr_low_q <= head_addr_low;
  end

  assign test_distance_now = data_test_fresh_q ? data_test_distance_q : data_test_own_distance_q;
  assign test_addr_low_now = data_test_fresh_q ? data_test_addr_low_q : data_test_own_addr_low_q;
  assign head_distance_now = data_head_fresh_q ? data_head_distance_q : data_head_own_distance_q;
  assign head_addr_low_now = data_head_fresh_q ? data_head_addr_low_q : data_head_own_addr_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_test_fresh_q     <= 1'b0;
      data_head_fresh_q     <= 1'b0;
      data_head_in_window_q <= 1'b0;
    end else begin
      data_test_fresh_q <= data_take_move;
      data_head_fresh_q <= data_test_move;
      if (data_test_move) begin
        data_head_in_window_q <= !(|(test_distance_now & outside_mask_q));
      end else begin
        data_head_in_window_q <= !(|(head_distance_now & outside_mask_q));
      end
    end
  end

  assign data_addr_high = head_addr_low_now[INDEX_W] ? slot_high_next_q :
      slot_base[AXI_ADDR_W-1:DATA_LOW_W];
  assign data_addr = {data_addr_high, head_addr_low_now[INDEX_W-1:0], SLOT_SHIFT'(0)};

  // Record window
  // Records leave in sequence order, so the next one's number is our own
  // count. It restarts at PROD_IDX with the rewind, which is when the reorder
  // buffer offers the failed record again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_seq_q  <= '0;
      rec_step_q <= 1'b0;
    end else begin
      if (rewind_q) begin
        rec_seq_q <= prod_idx_q;
      end else if (rec_issue) begin
        rec_seq_q <= rec_seq_q + 1'b1;
      end
      rec_step_q <= rec_issue;
    end
  end

  cbt_seq_window u_rec_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq           (rec_seq_q),
      .seq_step      (rec_issue),
      .seq_restart   (rewind_q),
      .cons_idx      (cons_idx),
      .outside_mask  (outside_mask_q),
      .window_trusted(rec_window_trusted),
      .window_open   (rec_window_in)
  );

  // Address of the count and of the one after it, picked by the last issue
  always_ff @(posedge clk) begin
    for (int k = 0; k < REC_AHEAD; k++) begin
      rec_addr_low_q[k] <= addr_low(ring_base[REC_LOW_W-1:RECORD_SHIFT],
                                    rec_seq_q[INDEX_W-1:0] + INDEX_W'(k), index_mask);
    end
  end

  assign rec_addr_low  = rec_addr_low_q[rec_step_q];
  assign rec_addr_high = rec_addr_low[INDEX_W] ? ring_high_next_q :
      ring_base[AXI_ADDR_W-1:REC_LOW_W];
  assign rec_addr      = {rec_addr_high, rec_addr_low[INDEX_W-1:0], RECORD_SHIFT'(0)};

  // Entry window
  // A word takes its sequence number only inside the consumer window. A word
  // outside it would queue writes that wait on the window, and every later
  // write of its class, an escalated word's rewrite among them, would wait
  // behind it while that word's record holds CONS_IDX back.
  cbt_seq_window u_entry_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq           (entry_seq),
      .seq_step      (entry_alloc),
      .seq_restart   (1'b0),
      .cons_idx      (cons_idx),
      .outside_mask  (outside_mask_q),
      .window_trusted(entry_window_trusted),
      .window_open   (entry_window_in)
  );

  assign entry_window_open = entry_window_trusted && entry_window_in;

  // Burst issue

  // Records go first, then data, then extrinsic. A class waiting on the
  // window never holds a later class back, and a record may pass data or
  // extrinsic that the window holds, because its own writes are older.
  // When the last burst issued was a record, a ready data burst goes first,
  // so a run of records released by an escalated word delays a frame's data
  // by one record only, also when the AW channel stalls between them.
  // Extrinsic also waits while a data word is on its way to the head, so
  // data that is about to be ready is never passed, but not behind a head
  // that the window holds. It goes out only while no other extrinsic burst
  // still has beats to read, so a data burst never waits behind more than
  // one of them and the W buffer. The last two outstanding bursts are kept
  // for data and records.
  assign issue_space = !halted_q && (bursts_q != BURST_LIMIT) && aw_in_ready;
  assign data_ready = data_head_valid_q && data_head_in_window_q;
  assign rec_issue = issue_space && rob_dma_rec_valid && rec_window_trusted && rec_window_in &&
      (rec_queue_count != REC_COUNT_W'(REC_QUEUE_DEPTH)) && !(rec_last_q && data_ready);
  assign data_issue = issue_space && !rec_issue && data_ready;
  assign data_coming = data_head_valid_q ? data_head_in_window_q :
      (data_test_valid_q || data_take_valid_q || (|take_match));
  assign ext_issue = issue_space && !rec_issue && !data_coming && ext_head_ready &&
      (bursts_q < EXT_BURST_LIMIT) && (!ext_open_q || ext_close);
  assign burst_issue = rec_issue || data_issue || ext_issue;
  assign dma_rob_rec_ready = rec_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_open_q <= 1'b0;
    end else if (ext_issue || ext_close) begin
      ext_open_q <= ext_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_last_q <= 1'b0;
    end else if (burst_issue) begin
      rec_last_q <= rec_issue;
    end
  end

  always_comb begin
    if (rec_issue) begin
      aw_in = '{addr: rec_addr, len: '0};
      burst_in = '{
          is_record: 1'b1,
          is_ext: 1'b0,
          src: '0,
          slot: '0,
          last_beat: '0,
          last_lane: '0,
          rob_idx: '0
      };
    end else if (data_issue) begin
      aw_in = '{addr: data_addr, len: data_head_q.last_byte[SYM_W-1:LANE_W]};
      burst_in = '{
          is_record: 1'b0,
          is_ext: 1'b0,
          src: data_head_q.src,
          slot: BURST_SLOT_W'(data_head_q.slot),
          last_beat: data_head_q.last_byte[SYM_W-1:LANE_W],
          last_lane: data_head_q.last_byte[LANE_W-1:0],
          rob_idx: data_head_q.rob_idx
      };
    end else begin
      aw_in = '{addr: ext_addr, len: BEAT_W'(ext_head_last_beat)};
      burst_in = '{
          is_record: 1'b0,
          is_ext: 1'b1,
          src: ext_head_src,
          slot: ext_head_slot,
          last_beat: BEAT_W'(ext_head_last_beat),
          last_lane: ext_head_half ? HALF_LAST_LANE : LANE_W'(LANES - 1),
          rob_idx: ext_head_rob_idx
      };
    end
  end

  cbt_reg_slice #(
      .WIDTH($bits(aw_t))
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_issue),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = aw_out.addr;
  assign m_axi_awlen   = 8'(aw_out.len);
  assign m_axi_awsize  = 3'(LANE_W);
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign m_axi_awprot  = '0;
  assign m_axi_awqos   = '0;

  // Bursts in AW order for the W side
  cbt_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_BURSTS)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_issue),
      .in_ready (burst_in_ready),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(beat_issue && beat_last),
      .out_data (burst_out),
      .count    (burst_count),
      .clear    (1'b0)
  );

  cbt_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(REC_QUEUE_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_issue),
      .in_ready (rec_queue_in_ready),
      .in_data  (rob_dma_rec),
      .out_valid(rec_queue_valid),
      .out_ready(rec_queue_pop),
      .out_data (rec_queue_out),
      .count    (rec_queue_count),
      .clear    (1'b0)
  );

  // W beats, one RAM read or record per cycle while the W queue has room
  // for every beat already in flight

  assign beat_credit = (32'(w_count) + 32'(stage_valid_q)) < W_QUEUE_DEPTH;
  assign beat_issue = burst_valid && beat_credit;
  assign beat_last = burst_out.is_record || (beat_q == burst_out.last_beat);
  assign bank_read_address = {burst_out.slot[SLOT_W-1:0], beat_q};
  assign ext_read_address = {burst_out.slot[EXT_SLOT_W-1:0], beat_q[EXT_BEAT_W-1:0]};
  assign ext_close = beat_issue && beat_last && burst_out.is_ext;

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_bank_ctrl
    assign bank_read_enable[s] = beat_issue && !burst_out.is_record && !burst_out.is_ext &&
        (burst_out.src == SRC_W'(s));
    assign bank_slot_free[s] = bank_read_enable[s] && beat_last;
    assign ext_read_enable[s] = beat_issue && burst_out.is_ext && (burst_out.src == SRC_W'(s));
    assign ext_slot_free[s] = ext_read_enable[s] && beat_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      if (beat_issue) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
      stage_valid_q <= beat_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_issue) begin
      stage_is_record_q <= burst_out.is_record;
      stage_is_ext_q    <= burst_out.is_ext;
      stage_src_q       <= burst_out.src;
      stage_last_q      <= beat_last;
      stage_last_lane_q <= burst_out.is_record ? LANE_W'(LANES - 1) : burst_out.last_lane;
      stage_rob_idx_q   <= burst_out.rob_idx;
    end
  end

  // Bank read data of the staged beat
  always_comb begin
    stage_bank_data   = '0;
    stage_bank_parity = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (stage_src_q == SRC_W'(s)) begin
        stage_bank_data   = stage_is_ext_q ? ext_read_data[s] : bank_read_data[s];
        stage_bank_parity = stage_is_ext_q ? ext_parity_error[s] : bank_parity_error[s];
      end
    end
  end

  // Beat formation, with lanes past the word's last byte sent as zeros
  assign stage_raw_data = stage_is_record_q ? rec_queue_out : stage_bank_data;
  assign stage_parity   = stage_valid_q && !stage_is_record_q && stage_bank_parity;
  assign rec_queue_pop  = stage_valid_q && stage_is_record_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage_strb[lane] = !stage_last_q || (LANE_W'(lane) <= stage_last_lane_q);
    end
    w_in.strb = stage_strb;
    w_in.last = stage_last_q;
    for (int lane = 0; lane < LANES; lane++) begin
      w_in.data[lane*SYM_W+:SYM_W] = stage_strb[lane] ? stage_raw_data[lane*SYM_W+:SYM_W] : '0;
    end
  end

  cbt_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out),
      .count    (w_count),
      .clear    (1'b0)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // A parity error poisons the burst. The word still goes out, and the
  // reorder buffer completes it FAILED.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_poisoned_q <= 1'b0;
      parity_error_q   <= 1'b0;
    end else begin
      if (stage_valid_q) begin
        burst_poisoned_q <= !stage_last_q && (burst_poisoned_q || stage_parity);
      end
      parity_error_q <= stage_parity;
    end
  end

  assign parity_error = parity_error_q;

  // Responses

  assign resp_push = stage_valid_q && stage_last_q;
  assign resp_in = '{
          is_record: stage_is_record_q,
          seq: rec_queue_out.seq,
          rob_idx: stage_rob_idx_q,
          poisoned: burst_poisoned_q || stage_parity
      };

  cbt_fifo #(
      .WIDTH($bits(resp_t)),
      .DEPTH(MAX_BURSTS)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resp_push),
      .in_ready (resp_in_ready),
      .in_data  (resp_in),
      .out_valid(resp_valid),
      .out_ready(b_fire),
      .out_data (resp_out),
      .count    (resp_count),
      .clear    (1'b0)
  );

  assign m_axi_bready = bready_q;
  assign b_fire = m_axi_bvalid && bready_q;
  assign b_okay = (m_axi_bresp == RESP_OKAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q          <= 1'b0;
      bursts_q          <= '0;
      prod_idx_q        <= '0;
      halted_q          <= 1'b0;
      restart_pending_q <= 1'b0;
      err_seq_q         <= '0;
      irq_dma_error_q   <= 1'b0;
      resp_valid_q      <= 1'b0;
      rec_done_q        <= 1'b0;
      rewind_q          <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (burst_issue != b_fire) begin
        bursts_q <= burst_issue ? bursts_q + 1'b1 : bursts_q - 1'b1;
      end
      resp_valid_q    <= b_fire && !resp_out.is_record;
      rec_done_q      <= b_fire && resp_out.is_record && b_okay && !halted_q;
      irq_dma_error_q <= b_fire && resp_out.is_record && !b_okay && !halted_q;
      if (b_fire && resp_out.is_record && !halted_q) begin
        if (b_okay) begin
          prod_idx_q <= prod_idx_q + 1'b1;
        end else begin
          halted_q  <= 1'b1;
          err_seq_q <= resp_out.seq;
        end
      end

      // A restart waits for every burst in flight, then the reorder buffer
      // offers the failed record again
      if (flush_restart && halted_q) begin
        restart_pending_q <= 1'b1;
      end
      // The output stays halted for one more cycle, so the record that the
      // reorder buffer held before the rewind is never taken
      rewind_q <= restart_pending_q && (bursts_q == '0);
      if (restart_pending_q && (bursts_q == '0)) begin
        restart_pending_q <= 1'b0;
      end
      if (rewind_q) begin
        halted_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      resp_rob_idx_q   <= resp_out.rob_idx;
      resp_bus_error_q <= !b_okay;
      resp_poisoned_q  <= resp_out.poisoned;
    end
  end

  assign prod_idx               = prod_idx_q;
  assign dma_halted             = halted_q;
  assign dma_err_seq            = err_seq_q;
  assign irq_dma_error          = irq_dma_error_q;
  assign dma_rob_resp_valid     = resp_valid_q;
  assign dma_rob_resp_idx       = resp_rob_idx_q;
  assign dma_rob_resp_bus_error = resp_bus_error_q;
  assign dma_rob_resp_poisoned  = resp_poisoned_q;
  assign dma_rob_rec_done       = rec_done_q;
  assign dma_rob_rewind         = rewind_q;

endmodule
