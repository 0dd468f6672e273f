// Proof harness for the write order of cbt_out_dma
module cbt_out_dma_formal
  import cbt_pkg::*;
#(
    parameter  int unsigned NUM_SRC    = 2,
    parameter  int unsigned SRC_WORDS  = 2,
    parameter  int unsigned EXT_CHUNKS = 2,
    parameter  int unsigned MAX_BURSTS = 4,
    localparam int unsigned SRC_W      = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1,
    localparam int unsigned CHUNK_W    = SYM_W - $clog2(EXT_CHUNK_SYMS)
) (
    input logic                                   clk,
    // Sources
    input logic    [  NUM_SRC-1:0]                src_dma_valid,
    input logic    [  NUM_SRC-1:0][    SYM_W-1:0] src_dma_byte,
    input logic    [  NUM_SRC-1:0]                src_dma_last,
    input logic    [  NUM_SRC-1:0][    SEQ_W-1:0] src_dma_seq,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] src_dma_rob_idx,
    input logic    [  NUM_SRC-1:0]                src_ext_valid,
    input ext_sym_t [ NUM_SRC-1:0]                src_ext_data,
    input logic    [  NUM_SRC-1:0]                src_ext_last,
    input logic    [  NUM_SRC-1:0][    SEQ_W-1:0] src_ext_seq,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] src_ext_rob_idx,
    // Ring set-up, window and restart
    input logic    [ AXI_ADDR_W-1:0]              slot_base,
    input logic    [ AXI_ADDR_W-1:0]              ring_base,
    input logic    [ AXI_ADDR_W-1:0]              ext_base,
    input logic    [            4:0]              ring_log2,
    input logic    [      SEQ_W-1:0]              cons_idx,
    input logic                                   flush_restart,
    // Word entry
    input logic    [      SEQ_W-1:0]              entry_seq,
    input logic                                   entry_alloc,
    // Reorder buffer records
    input logic                                   rob_dma_rec_valid,
    input record_t                                rob_dma_rec,
    // AXI slave side
    input logic                                   m_axi_awready,
    input logic                                   m_axi_wready,
    input logic    [   AXI_ID_W-1:0]              m_axi_bid,
    input logic    [            1:0]              m_axi_bresp,
    input logic                                   m_axi_bvalid
);

  localparam int unsigned LOG_W = 3;
  localparam int unsigned LOG_DEPTH = 1 << LOG_W;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned INDEX_W = RING_LOG2_MAX;
  localparam int unsigned BEAT_W = $clog2(SLOT_BYTES / AXI_STRB_W);
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);
  localparam logic [1:0] CLASS_RECORD = 2'd0;
  localparam logic [1:0] CLASS_DATA = 2'd1;
  localparam logic [1:0] CLASS_EXT = 2'd2;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under proof

  logic [   NUM_SRC-1:0]                src_dma_ready;
  logic [   NUM_SRC-1:0]                src_ext_ready;
  logic [     SEQ_W-1:0]                prod_idx;
  logic                                 dma_halted;
  logic [     SEQ_W-1:0]                dma_err_seq;
  logic                                 irq_dma_error;
  logic                                 parity_error;
  logic                                 entry_window_open;
  logic [   NUM_SRC-1:0]                dma_rob_enq_valid;
  logic [   NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx;
  logic [   NUM_SRC-1:0]                dma_rob_ext_enq_valid;
  logic [   NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx;
  logic                                 dma_rob_resp_valid;
  logic [ ROB_IDX_W-1:0]                dma_rob_resp_idx;
  logic                                 dma_rob_resp_bus_error;
  logic                                 dma_rob_resp_poisoned;
  logic                                 dma_rob_rec_ready;
  logic                                 dma_rob_rec_done;
  logic                                 dma_rob_rewind;
  logic [  AXI_ID_W-1:0]                m_axi_awid;
  logic [AXI_ADDR_W-1:0]                m_axi_awaddr;
  logic [           7:0]                m_axi_awlen;
  logic [           2:0]                m_axi_awsize;
  logic [           1:0]                m_axi_awburst;
  logic                                 m_axi_awlock;
  logic [           3:0]                m_axi_awcache;
  logic [           2:0]                m_axi_awprot;
  logic [           3:0]                m_axi_awqos;
  logic                                 m_axi_awvalid;
  logic [AXI_DATA_W-1:0]                m_axi_wdata;
  logic [AXI_STRB_W-1:0]                m_axi_wstrb;
  logic                                 m_axi_wlast;
  logic                                 m_axi_wvalid;
  logic                                 m_axi_bready;

  // Every source gets the same chunk count here, which the helpers below assume
  cbt_out_dma #(
      .NUM_SRC        (NUM_SRC),
      .SRC_WORDS      (SRC_WORDS),
      .EXT_CHUNKS     (EXT_CHUNKS),
      .HARD_EXT_CHUNKS(EXT_CHUNKS),
      .MAX_BURSTS     (MAX_BURSTS)
  ) u_dma (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .src_dma_valid         (src_dma_valid),
      .src_dma_ready         (src_dma_ready),
      .src_dma_byte          (src_dma_byte),
      .src_dma_last          (src_dma_last),
      .src_dma_seq           (src_dma_seq),
      .src_dma_rob_idx       (src_dma_rob_idx),
      .src_ext_valid         (src_ext_valid),
      .src_ext_ready         (src_ext_ready),
      .src_ext_data          (src_ext_data),
      .src_ext_last          (src_ext_last),
      .src_ext_seq           (src_ext_seq),
      .src_ext_rob_idx       (src_ext_rob_idx),
      .slot_base             (slot_base),
      .ring_base             (ring_base),
      .ext_base              (ext_base),
      .ring_log2             (ring_log2),
      .cons_idx              (cons_idx),
      .prod_idx              (prod_idx),
      .dma_halted            (dma_halted),
      .dma_err_seq           (dma_err_seq),
      .irq_dma_error         (irq_dma_error),
      .parity_error          (parity_error),
      .flush_restart         (flush_restart),
      .entry_seq             (entry_seq),
      .entry_alloc           (entry_alloc),
      .entry_window_open     (entry_window_open),
      .dma_rob_enq_valid     (dma_rob_enq_valid),
      .dma_rob_enq_idx       (dma_rob_enq_idx),
      .dma_rob_ext_enq_valid (dma_rob_ext_enq_valid),
      .dma_rob_ext_enq_idx   (dma_rob_ext_enq_idx),
      .dma_rob_resp_valid    (dma_rob_resp_valid),
      .dma_rob_resp_idx      (dma_rob_resp_idx),
      .dma_rob_resp_bus_error(dma_rob_resp_bus_error),
      .dma_rob_resp_poisoned (dma_rob_resp_poisoned),
      .rob_dma_rec_valid     (rob_dma_rec_valid),
      .dma_rob_rec_ready     (dma_rob_rec_ready),
      .rob_dma_rec           (rob_dma_rec),
      .dma_rob_rec_done      (dma_rob_rec_done),
      .dma_rob_rewind        (dma_rob_rewind),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready)
  );

  // Handshakes

  logic                 rec_take;
  logic                 data_issue;
  logic                 ext_issue;
  logic                 burst_issue;
  logic                 beat_read;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic [NUM_SRC-1:0]   byte_fire;
  logic [NUM_SRC-1:0]   symbol_fire;
  logic [NUM_SRC-1:0]   word_end;
  logic [NUM_SRC-1:0]   chunk_end;

  assign rec_take    = rob_dma_rec_valid && dma_rob_rec_ready;
  assign data_issue  = u_dma.data_issue;
  assign ext_issue   = u_dma.ext_issue;
  assign burst_issue = rec_take || data_issue || ext_issue;
  assign beat_read   = u_dma.beat_issue;
  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign w_fire      = m_axi_wvalid && m_axi_wready;
  assign b_fire      = m_axi_bvalid && m_axi_bready;

  // Byte and symbol positions of every source's stream
  logic [NUM_SRC-1:0][SYM_W-1:0] byte_index_q;
  logic [NUM_SRC-1:0][SYM_W-1:0] symbol_index_q;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      byte_fire[s]   = src_dma_valid[s] && src_dma_ready[s];
      symbol_fire[s] = src_ext_valid[s] && src_ext_ready[s];
      word_end[s]    = byte_fire[s] && src_dma_last[s];
      chunk_end[s]   = symbol_fire[s] && (src_ext_last[s] || (symbol_index_q[s][3:0] == 4'hF));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      byte_index_q   <= '0;
      symbol_index_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (byte_fire[s]) begin
          byte_index_q[s] <= src_dma_last[s] ? '0 : byte_index_q[s] + 1'b1;
        end
        if (symbol_fire[s]) begin
          symbol_index_q[s] <= src_ext_last[s] ? '0 : symbol_index_q[s] + 1'b1;
        end
      end
    end
  end

  // Expected burst addresses, with the ring index taken from the sequence
  // number as the consumer sees it
  function automatic logic [INDEX_W-1:0] ring_index(logic [SEQ_W-1:0] seq);
    return seq[INDEX_W-1:0] & INDEX_W'((32'd1 << ring_log2) - 1);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] data_address(logic [SEQ_W-1:0] seq);
    return slot_base + (AXI_ADDR_W'(ring_index(seq)) << $clog2(SLOT_BYTES));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] ext_address(logic [SEQ_W-1:0] seq,
                                                        logic [CHUNK_W-1:0] chunk);
    return ext_base + (AXI_ADDR_W'(ring_index(seq)) << EXT_SLOT_SHIFT) +
        (AXI_ADDR_W'(chunk) << $clog2(EXT_CHUNK_BEATS * AXI_STRB_W));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] record_address(logic [SEQ_W-1:0] seq);
    return ring_base + (AXI_ADDR_W'(ring_index(seq)) << $clog2(RECORD_BYTES));
  endfunction

  // Consumer window
  // The test is the spec's two register stages, so a burst issued in a
  // cycle is judged against CONS_IDX of two cycles before
  logic [SEQ_W-1:0] outside_mask;
  logic [SEQ_W-1:0] cons_prev_q;
  logic [SEQ_W-1:0] cons_prev2_q;

  assign outside_mask = ~((SEQ_W'(1) << ring_log2) - 1'b1);

  always_ff @(posedge clk) begin
    cons_prev_q  <= cons_idx;
    cons_prev2_q <= cons_prev_q;
  end

  function automatic logic in_window(logic [SEQ_W-1:0] seq, logic [SEQ_W-1:0] cons);
    return !(|((seq - cons) & outside_mask));
  endfunction

  // Production order logs
  // Data words in the order their last byte was taken, and extrinsic chunks
  // in the order their last symbol was taken, source order within a cycle
  logic [SRC_W-1:0]      data_src_q   [LOG_DEPTH];
  logic [SEQ_W-1:0]      data_seq_q   [LOG_DEPTH];
  logic [BEAT_W-1:0]     data_len_q   [LOG_DEPTH];
  logic [LOG_W-1:0]      data_done_ptr_q;
  logic [LOG_W-1:0]      data_issue_ptr_q;
  logic [SRC_W-1:0]      ext_src_q    [LOG_DEPTH];
  logic [SEQ_W-1:0]      ext_seq_q    [LOG_DEPTH];
  logic [CHUNK_W-1:0]    ext_chunk_q  [LOG_DEPTH];
  logic [BEAT_W-1:0]     ext_len_q    [LOG_DEPTH];
  logic [LOG_W-1:0]      ext_done_ptr_q;
  logic [LOG_W-1:0]      ext_issue_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_done_ptr_q  <= '0;
      data_issue_ptr_q <= '0;
      ext_done_ptr_q   <= '0;
      ext_issue_ptr_q  <= '0;
    end else begin
      automatic logic [LOG_W-1:0] data_ptr = data_done_ptr_q;
      automatic logic [LOG_W-1:0] ext_ptr = ext_done_ptr_q;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (word_end[s]) begin
          data_src_q[data_ptr]  <= SRC_W'(s);
          data_seq_q[data_ptr]  <= src_dma_seq[s];
          data_len_q[data_ptr]  <= byte_index_q[s][SYM_W-1:LANE_W];
          data_ptr = data_ptr + 1'b1;
        end
        if (chunk_end[s]) begin
          ext_src_q[ext_ptr]   <= SRC_W'(s);
          ext_seq_q[ext_ptr]   <= src_ext_seq[s];
          ext_chunk_q[ext_ptr] <= symbol_index_q[s][SYM_W-1:SYM_W-CHUNK_W];
          ext_len_q[ext_ptr]   <= BEAT_W'(symbol_index_q[s][$clog2(EXT_CHUNK_BEATS):1]);
          ext_ptr = ext_ptr + 1'b1;
        end
      end
      data_done_ptr_q <= data_ptr;
      ext_done_ptr_q  <= ext_ptr;
      if (data_issue) begin
        data_issue_ptr_q <= data_issue_ptr_q + 1'b1;
      end
      if (ext_issue) begin
        ext_issue_ptr_q <= ext_issue_ptr_q + 1'b1;
      end
    end
  end

  // A data burst is ready when the oldest word not yet issued is at the
  // head and inside the window
  logic data_ready;

  assign data_ready = u_dma.data_head_valid_q && in_window(data_seq_q[data_issue_ptr_q], cons_prev2_q);

  // Records
  // The reorder buffer offers records in sequence order and after a rewind
  // starts again at PROD_IDX, the oldest record not answered OKAY. We keep
  // that number and its values of the last two cycles for the helpers.
  logic [SEQ_W-1:0] rec_next_q;
  logic [SEQ_W-1:0] rec_prev_q;
  logic [SEQ_W-1:0] rec_prev2_q;
  logic             rec_took_q;
  logic             rec_took2_q;
  logic             rewind_prev_q;
  logic             rewind_prev2_q;

  always_ff @(posedge clk) begin
    rec_prev_q  <= rec_next_q;
    rec_prev2_q <= rec_prev_q;
    if (!rst_n) begin
      rec_next_q     <= '0;
      rec_took_q     <= 1'b0;
      rec_took2_q    <= 1'b0;
      rewind_prev_q  <= 1'b0;
      rewind_prev2_q <= 1'b0;
    end else begin
      if (dma_rob_rewind) begin
        rec_next_q <= prod_idx;
      end else if (rec_take) begin
        rec_next_q <= rec_next_q + 1'b1;
      end
      rec_took_q     <= rec_take;
      rec_took2_q    <= rec_took_q;
      rewind_prev_q  <= dma_rob_rewind;
      rewind_prev2_q <= rewind_prev_q;
    end
  end

  // Word entry numbers of the last two cycles
  logic [SEQ_W-1:0] entry_prev_q;
  logic [SEQ_W-1:0] entry_prev2_q;
  logic             entry_alloc_prev_q;
  logic             entry_alloc_prev2_q;

  always_ff @(posedge clk) begin
    entry_prev_q  <= entry_seq;
    entry_prev2_q <= entry_prev_q;
    if (!rst_n) begin
      entry_alloc_prev_q  <= 1'b0;
      entry_alloc_prev2_q <= 1'b0;
    end else begin
      entry_alloc_prev_q  <= entry_alloc;
      entry_alloc_prev2_q <= entry_alloc_prev_q;
    end
  end

  // Bursts in issue order
  // Each burst keeps its class, its length as issued, the address and
  // length it must carry on AW and, for a record, the record it must carry
  // on W
  logic [1:0]            burst_class_q[LOG_DEPTH];
  logic [BEAT_W-1:0]     burst_len_q  [LOG_DEPTH];
  logic [AXI_ADDR_W-1:0] expect_addr_q[LOG_DEPTH];
  logic [BEAT_W-1:0]     expect_len_q [LOG_DEPTH];
  record_t               burst_rec_q  [LOG_DEPTH];
  logic [LOG_W-1:0]      issue_ptr_q;
  logic [LOG_W-1:0]      aw_ptr_q;
  logic [LOG_W-1:0]      read_ptr_q;
  logic [LOG_W-1:0]      w_ptr_q;
  logic [LOG_W-1:0]      b_ptr_q;
  logic [BEAT_W-1:0]     read_beat_q;
  logic [BEAT_W-1:0]     w_beat_q;
  logic [1:0]            issue_class;
  logic [AXI_ADDR_W-1:0] issue_addr;
  logic [BEAT_W-1:0]     issue_len;
  logic                  read_last;
  logic                  ext_read_done;
  logic [COUNT_W-1:0]    ext_unread_q;

  always_comb begin
    if (rec_take) begin
      issue_class = CLASS_RECORD;
      issue_addr  = record_address(rob_dma_rec.seq);
      issue_len   = '0;
    end else if (data_issue) begin
      issue_class = CLASS_DATA;
      issue_addr  = data_address(data_seq_q[data_issue_ptr_q]);
      issue_len   = data_len_q[data_issue_ptr_q];
    end else begin
      issue_class = CLASS_EXT;
      issue_addr  = ext_address(ext_seq_q[ext_issue_ptr_q], ext_chunk_q[ext_issue_ptr_q]);
      issue_len   = ext_len_q[ext_issue_ptr_q];
    end
  end

  assign read_last     = beat_read && (read_beat_q == burst_len_q[read_ptr_q]);
  assign ext_read_done = read_last && (burst_class_q[read_ptr_q] == CLASS_EXT);

  always_ff @(posedge clk) begin
    if (burst_issue) begin
      burst_class_q[issue_ptr_q] <= issue_class;
      burst_len_q[issue_ptr_q]   <= BEAT_W'(u_dma.aw_in.len);
      expect_addr_q[issue_ptr_q] <= issue_addr;
      expect_len_q[issue_ptr_q]  <= issue_len;
      burst_rec_q[issue_ptr_q]   <= rob_dma_rec;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr_q  <= '0;
      aw_ptr_q     <= '0;
      read_ptr_q   <= '0;
      w_ptr_q      <= '0;
      b_ptr_q      <= '0;
      read_beat_q  <= '0;
      w_beat_q     <= '0;
      ext_unread_q <= '0;
    end else begin
      if (burst_issue) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (aw_fire) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (beat_read) begin
        read_beat_q <= read_last ? '0 : read_beat_q + 1'b1;
      end
      if (read_last) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (m_axi_wlast) begin
          w_ptr_q <= w_ptr_q + 1'b1;
        end
      end
      if (b_fire) begin
        b_ptr_q <= b_ptr_q + 1'b1;
      end
      ext_unread_q <= ext_unread_q + COUNT_W'(ext_issue) - COUNT_W'(ext_read_done);
    end
  end

  // Environment

  // Ring set-up is written while the block is idle, so it holds still here
  logic [AXI_ADDR_W-1:0] slot_base_q;
  logic [AXI_ADDR_W-1:0] ring_base_q;
  logic [AXI_ADDR_W-1:0] ext_base_q;
  logic [           4:0] ring_log2_q;
  logic                  rec_held_q;
  record_t               rec_q;
  logic [1:0]            awake_q = 2'd0;

  always_ff @(posedge clk) begin
    slot_base_q <= slot_base;
    ring_base_q <= ring_base;
    ext_base_q  <= ext_base;
    ring_log2_q <= ring_log2;
    rec_held_q  <= rob_dma_rec_valid && !dma_rob_rec_ready;
    rec_q       <= rob_dma_rec;
    if (!rst_n) begin
      awake_q <= '0;
    end else if (awake_q != 2'd3) begin
      awake_q <= awake_q + 1'b1;
    end
  end

  a_setup_stable :
  assume property (@(posedge clk) !rst_n || ((slot_base == slot_base_q) &&
    (ring_base == ring_base_q) && (ext_base == ext_base_q) && (ring_log2 == ring_log2_q)));

  a_setup_legal :
  assume property (@(posedge clk) (slot_base[$clog2(SLOT_BYTES)-1:0] == '0) &&
    (ring_base[$clog2(RECORD_BYTES)-1:0] == '0) && (ext_base[EXT_BASE_SHIFT-1:0] == '0) &&
    (ring_log2 >= 5'(RING_LOG2_MIN)) && (ring_log2 <= 5'(RING_LOG2_MAX)));

  // Nothing is offered until the ring mask has left its reset value. The
  // mask register follows RING_LOG2 one cycle after reset, and a word that
  // got its address over that cycle would carry the reset mask's carry.
  a_quiet_start :
  assume property (@(posedge clk) (awake_q == 2'd3) ||
    ((src_dma_valid == '0) && (src_ext_valid == '0) && !rob_dma_rec_valid));

  // The reorder buffer holds its record until the DMA takes it
  a_rec_stable :
  assume property (@(posedge clk) !rst_n || !rec_held_q || !rob_dma_rec_valid ||
    (rob_dma_rec == rec_q));

  // The record on offer is the next in sequence order
  a_rec_seq :
  assume property (@(posedge clk) !rst_n || !rob_dma_rec_valid || (rob_dma_rec.seq == rec_next_q));

  // Word entry hands out consecutive sequence numbers
  a_entry_step :
  assume property (@(posedge clk) !rst_n || (awake_q == '0) ||
    (entry_seq == entry_prev_q + SEQ_W'(entry_alloc_prev_q)));

  // A response only for a burst whose last beat has gone. Leaving out the
  // address handshake only widens what the slave may do.
  a_resp_owed :
  assume property (@(posedge clk) !m_axi_bvalid || (w_ptr_q != b_ptr_q));

  // Properties

`ifndef CBT_FORMAL_NO_ORDER
  // Data words issue in production order
  p_data_order :
  assert property (@(posedge clk) !rst_n || !data_issue ||
    ((data_issue_ptr_q != data_done_ptr_q) &&
     (u_dma.data_head_q.src == data_src_q[data_issue_ptr_q]) &&
     (u_dma.data_head_q.seq == data_seq_q[data_issue_ptr_q])));

  // Extrinsic chunks issue in production order
  p_ext_order :
  assert property (@(posedge clk) !rst_n || !ext_issue ||
    ((ext_issue_ptr_q != ext_done_ptr_q) &&
     (u_dma.ext_head_src == ext_src_q[ext_issue_ptr_q]) &&
     (u_dma.ext_head_seq == ext_seq_q[ext_issue_ptr_q]) &&
     (u_dma.ext_head_index == ext_chunk_q[ext_issue_ptr_q])));
`endif

`ifndef CBT_FORMAL_NO_OUTPUT
  // AW carries every burst in issue order, at the address and length of its
  // word, chunk or record
  p_aw_order :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
    ((aw_ptr_q != issue_ptr_q) && (m_axi_awaddr == expect_addr_q[aw_ptr_q]) &&
     (m_axi_awlen == 8'(expect_len_q[aw_ptr_q]))));
`endif

`ifndef CBT_FORMAL_NO_RECORD_DATA
  // Records go out on W in the order they were taken, each as one beat
  p_rec_order :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid ||
    (burst_class_q[w_ptr_q] != CLASS_RECORD) ||
    (m_axi_wlast && (m_axi_wdata == AXI_DATA_W'(burst_rec_q[w_ptr_q]))));
`endif

  // At most one extrinsic burst has beats not yet read into the W buffer
  p_ext_unbuffered :
  assert property (@(posedge clk) !rst_n || (ext_unread_q <= COUNT_W'(1)));

  // Extrinsic never passes a ready data burst, nor a word on its way to an
  // empty data head. A head that the window holds does not hold it back.
  p_data_first :
  assert property (@(posedge clk) !rst_n || !ext_issue ||
    (!data_ready && (u_dma.data_head_valid_q || (data_issue_ptr_q == data_done_ptr_q))));

  // Right after a record, a ready data burst goes before the next record
  p_data_after_record :
  assert property (@(posedge clk) !rst_n || !(rec_took_q && data_ready && rec_take));

`ifdef CBT_FORMAL_ONE_RECORD
  // A ready data burst goes out behind at most one record. This fails on
  // the present RTL when a cycle without issue falls between two records,
  // so it runs only in its own task.
  logic rec_passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_passed_q <= 1'b0;
    end else begin
      rec_passed_q <= data_ready && !data_issue && (rec_passed_q || rec_take);
    end
  end

  p_data_behind_one_record :
  assert property (@(posedge clk) !rst_n || !(rec_passed_q && data_ready && rec_take));
`endif

`ifndef CBT_FORMAL_NO_HELPERS
  // Helpers

  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned BURST_DEPTH = MAX_BURSTS;
  localparam int unsigned TICKET_W = $clog2(NUM_SRC * SRC_WORDS) + 1;

  // Same layout as the DMA's burst queue entry
  typedef struct packed {
    logic                 is_record;
    logic                 is_ext;
    logic [SRC_W-1:0]     src;
    logic [$clog2((EXT_CHUNKS > SRC_WORDS) ? EXT_CHUNKS : SRC_WORDS)-1:0] slot;
    logic [BEAT_W-1:0]    last_beat;
    logic [LANE_W-1:0]    last_lane;
    logic [ROB_IDX_W-1:0] rob_idx;
  } burst_row_t;

  // Same layout as the packer's word queue entry
  typedef struct packed {
    logic [TICKET_W-1:0]  ticket;
    logic [$clog2(SRC_WORDS)-1:0] slot;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [SYM_W-1:0]     last_byte;
  } word_row_t;

  logic [LOG_W-1:0]   in_queue;
  burst_row_t         queue_entry[BURST_DEPTH];
  logic [LOG_W-1:0]   in_w_side;
  logic [LOG_W-1:0]   awaiting_b;
  logic [LOG_W-1:0]   w_lasts;
  logic [COUNT_W-1:0] ext_rows;

  assign in_queue   = issue_ptr_q - read_ptr_q;
  assign in_w_side  = read_ptr_q - w_ptr_q;
  assign awaiting_b = w_ptr_q - b_ptr_q;

  always_comb begin
    ext_rows = '0;
    for (int i = 0; i < BURST_DEPTH; i++) begin
      if ((LOG_W'(i) < in_queue) && (burst_class_q[LOG_W'(read_ptr_q + LOG_W'(i))] == CLASS_EXT)) begin
        ext_rows = ext_rows + 1'b1;
      end
    end
  end

  always_comb begin
    w_lasts = LOG_W'(u_dma.stage_valid_q && u_dma.stage_last_q);
    for (int i = 0; i < W_DEPTH; i++) begin
      if (i < int'(u_dma.u_w_fifo.count_q)) begin
        w_lasts = w_lasts + LOG_W'(u_dma.u_w_fifo.entry_q[2'(u_dma.u_w_fifo.read_ptr_q + 2'(i))][0]);
      end
    end
  end

  // Bursts between issue, beat read, last W beat and response, each step
  // no further than the one before
  h_chain :
  assert property (@(posedge clk) !rst_n ||
    ((32'(in_queue) + 32'(in_w_side) + 32'(awaiting_b)) <= MAX_BURSTS));

  h_bursts :
  assert property (@(posedge clk) !rst_n || (32'(u_dma.bursts_q) == 32'(LOG_W'(issue_ptr_q - b_ptr_q))));

  h_burst_count :
  assert property (@(posedge clk) !rst_n || (32'(u_dma.u_burst_fifo.count_q) == 32'(in_queue)));

  h_w_lasts :
  assert property (@(posedge clk) !rst_n || (w_lasts == in_w_side));

  h_fifo_pointers :
  assert property (@(posedge clk) !rst_n ||
    ((u_dma.u_burst_fifo.write_ptr_q == 2'(u_dma.u_burst_fifo.read_ptr_q + 2'(u_dma.u_burst_fifo.count_q))) &&
     (u_dma.u_w_fifo.write_ptr_q == 2'(u_dma.u_w_fifo.read_ptr_q + 2'(u_dma.u_w_fifo.count_q)))));

  h_w_room :
  assert property (@(posedge clk) !rst_n ||
    ((32'(u_dma.u_w_fifo.count_q) + 32'(u_dma.stage_valid_q)) <= W_DEPTH));

  h_read_beat :
  assert property (@(posedge clk) !rst_n || ((u_dma.beat_q == read_beat_q) &&
    ((in_queue == '0) ? (read_beat_q == '0) : (read_beat_q <= burst_len_q[read_ptr_q]))));

  h_ext_open :
  assert property (@(posedge clk) !rst_n || ((ext_unread_q == COUNT_W'(u_dma.ext_open_q)) &&
    (ext_unread_q == ext_rows)));

  // Start-up
  // Nothing is queued or issued before the ring mask is valid
  h_quiet :
  assert property (@(posedge clk) !rst_n || (awake_q == 2'd3) ||
    (!u_dma.data_take_valid_q && !u_dma.data_test_valid_q && !u_dma.data_head_valid_q &&
     !u_dma.u_ext_queue.head_valid_q && (issue_ptr_q == aw_ptr_q) &&
     (data_issue_ptr_q == data_done_ptr_q) && (ext_issue_ptr_q == ext_done_ptr_q)));

  h_mask :
  assert property (@(posedge clk) !rst_n || (awake_q == '0) ||
    ((u_dma.outside_mask_q == outside_mask) &&
     (ring_log2 >= 5'(RING_LOG2_MIN)) && (ring_log2 <= 5'(RING_LOG2_MAX))));

  // Data stages
  // The take, test and head stages hold the oldest words not yet issued,
  // head first, and the words waiting in the packers follow them in ticket
  // order. A word in the test stage has its distance to CONS_IDX of the
  // cycle before, and the head has that distance and its window result.
  logic [TICKET_W-1:0] data_waiting;
  logic [LOG_W-1:0]    test_row;
  logic [LOG_W-1:0]    take_row;
  logic [LOG_W-1:0]    data_first;
  logic [3:0]          data_total;

  assign data_waiting = u_dma.tail_ticket_q - u_dma.take_ticket_q;
  assign test_row     = data_issue_ptr_q + LOG_W'(u_dma.data_head_valid_q);
  assign take_row     = test_row + LOG_W'(u_dma.data_test_valid_q);
  assign data_first   = take_row + LOG_W'(u_dma.data_take_valid_q);

  function automatic logic word_at(logic [LOG_W-1:0] row, logic [SRC_W-1:0] src,
                                   logic [SEQ_W-1:0] seq, logic [SYM_W-1:0] last_byte);
    return (data_src_q[row] == src) && (data_seq_q[row] == seq) &&
        (data_len_q[row] == last_byte[SYM_W-1:LANE_W]);
  endfunction

  h_data_rows :
  assert property (@(posedge clk) !rst_n ||
    ((LOG_W'(data_done_ptr_q - data_first) == LOG_W'(data_waiting)) &&
     (32'(data_waiting) <= NUM_SRC * SRC_WORDS)));

  h_data_stages :
  assert property (@(posedge clk) !rst_n ||
    ((!u_dma.data_head_valid_q || word_at(data_issue_ptr_q, u_dma.data_head_q.src,
                                          u_dma.data_head_q.seq, u_dma.data_head_q.last_byte)) &&
     (!u_dma.data_test_valid_q || word_at(test_row, u_dma.data_test_q.src,
                                          u_dma.data_test_q.seq, u_dma.data_test_q.last_byte)) &&
     (!u_dma.data_take_valid_q || word_at(take_row, u_dma.data_take_q.src,
                                          u_dma.data_take_q.seq, u_dma.data_take_q.last_byte))));

  h_data_test_window :
  assert property (@(posedge clk) !rst_n || !u_dma.data_test_valid_q ||
    (u_dma.test_distance_now == u_dma.data_test_q.seq - cons_prev_q));

  h_data_head_window :
  assert property (@(posedge clk) !rst_n || !u_dma.data_head_valid_q ||
    ((u_dma.head_distance_now == u_dma.data_head_q.seq - cons_prev_q) &&
     (u_dma.data_head_in_window_q == in_window(u_dma.data_head_q.seq, cons_prev2_q))));

  logic [NUM_SRC-1:0][2:0] data_meta_count;

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_src_words
    word_row_t           word_row[SRC_WORDS];
    logic [TICKET_W-1:0] word_age[SRC_WORDS];
    logic [3:0]          data_slots;

    assign data_meta_count[src] = 3'(u_dma.g_src[src].u_pack.u_meta_fifo.count_q);

    for (genvar k = 0; k < SRC_WORDS; k++) begin : g_word
      assign word_row[k] = u_dma.g_src[src].u_pack.u_meta_fifo.entry_q[
          $clog2(SRC_WORDS)'(u_dma.g_src[src].u_pack.u_meta_fifo.read_ptr_q + k)];
      assign word_age[k] = word_row[k].ticket - u_dma.take_ticket_q;

      h_word_row :
      assert property (@(posedge clk) !rst_n || (k >= int'(data_meta_count[src])) ||
        ((word_age[k] < data_waiting) &&
         (data_src_q[data_first + LOG_W'(word_age[k])] == SRC_W'(src)) &&
         (data_seq_q[data_first + LOG_W'(word_age[k])] == word_row[k].seq) &&
         (data_len_q[data_first + LOG_W'(word_age[k])] ==
          word_row[k].last_byte[SYM_W-1:LANE_W]) &&
         ((k == 0) || (word_age[k] > word_age[(k == 0) ? 0 : k - 1]))));
    end

    // Slots held: queued, in a stage, or in a burst not yet read
    always_comb begin
      data_slots = 4'(data_meta_count[src]) +
          4'(u_dma.data_head_valid_q && (u_dma.data_head_q.src == SRC_W'(src))) +
          4'(u_dma.data_test_valid_q && (u_dma.data_test_q.src == SRC_W'(src))) +
          4'(u_dma.data_take_valid_q && (u_dma.data_take_q.src == SRC_W'(src)));
      for (int i = 0; i < BURST_DEPTH; i++) begin
        if ((LOG_W'(i) < in_queue) && !queue_entry[i].is_record && !queue_entry[i].is_ext &&
            (queue_entry[i].src == SRC_W'(src))) begin
          data_slots = data_slots + 1'b1;
        end
      end
    end

    h_data_slots :
    assert property (@(posedge clk) !rst_n ||
      ((32'(data_meta_count[src]) <= SRC_WORDS) && (32'(data_slots) <= SRC_WORDS) &&
       (32'(u_dma.g_src[src].u_pack.queued_q) == 32'(data_slots)) &&
       (u_dma.g_src[src].u_pack.u_meta_fifo.write_ptr_q ==
        $clog2(SRC_WORDS)'(u_dma.g_src[src].u_pack.u_meta_fifo.read_ptr_q + data_meta_count[src])) &&
       (u_dma.g_src[src].u_pack.byte_index_q == byte_index_q[src])));
  end

  always_comb begin
    data_total = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      data_total = data_total + 4'(data_meta_count[s]);
    end
  end

  h_data_queued :
  assert property (@(posedge clk) !rst_n || (32'(data_total) == 32'(data_waiting)));

  // Record count and windows
  // The DMA's record count is the next record in order, and each window
  // test keeps the number two cycles back, its steps since and the distance
  // to CONS_IDX one and two cycles back. Its result is trusted from the
  // third cycle after reset or a rewind, and then is the test of the
  // current number.
  h_rec_seq :
  assert property (@(posedge clk) !rst_n ||
    ((u_dma.rec_seq_q == rec_next_q) && (u_dma.rec_step_q == rec_took_q)));

  h_rec_window :
  assert property (@(posedge clk) !rst_n ||
    ((u_dma.u_rec_window.step_q == {rec_took2_q, rec_took_q}) &&
     (u_dma.u_rec_window.trusted_q ==
      {(awake_q >= 2'd2) && !rewind_prev_q && !rewind_prev2_q, (awake_q != '0) && !rewind_prev_q}) &&
     (!u_dma.u_rec_window.trusted_q[0] || (rec_next_q == rec_prev_q + SEQ_W'(rec_took_q))) &&
     (!u_dma.u_rec_window.trusted_q[1] || (rec_prev_q == rec_prev2_q + SEQ_W'(rec_took2_q))) &&
     ((awake_q == '0) || (u_dma.u_rec_window.distance_q == rec_prev_q - cons_prev_q)) &&
     ((awake_q < 2'd2) ||
      ((u_dma.u_rec_window.in_window_q[0] == in_window(rec_prev2_q, cons_prev2_q)) &&
       (u_dma.u_rec_window.in_window_q[1] == in_window(rec_prev2_q + 1'b1, cons_prev2_q)) &&
       (u_dma.u_rec_window.in_window_q[2] == in_window(rec_prev2_q + 2'd2, cons_prev2_q)))) &&
     (!u_dma.rec_window_trusted || (u_dma.rec_window_in == in_window(rec_next_q, cons_prev2_q)))));

  h_entry_window :
  assert property (@(posedge clk) !rst_n ||
    ((u_dma.u_entry_window.step_q == {entry_alloc_prev2_q, entry_alloc_prev_q}) &&
     (u_dma.u_entry_window.trusted_q == {awake_q >= 2'd2, awake_q != '0}) &&
     ((awake_q < 2'd2) || (entry_prev_q == entry_prev2_q + SEQ_W'(entry_alloc_prev2_q))) &&
     ((awake_q == '0) || (u_dma.u_entry_window.distance_q == entry_prev_q - cons_prev_q)) &&
     ((awake_q < 2'd2) ||
      ((u_dma.u_entry_window.in_window_q[0] == in_window(entry_prev2_q, cons_prev2_q)) &&
       (u_dma.u_entry_window.in_window_q[1] == in_window(entry_prev2_q + 1'b1, cons_prev2_q)) &&
       (u_dma.u_entry_window.in_window_q[2] == in_window(entry_prev2_q + 2'd2, cons_prev2_q)))) &&
     (!u_dma.entry_window_trusted ||
      (u_dma.entry_window_in == in_window(entry_seq, cons_prev2_q)))));

`ifndef CBT_FORMAL_NO_ORDER
  // Queued chunks
  // The chunks waiting in the packers and the extrinsic head are the rows
  // of the extrinsic log from the issue pointer on, in ticket order. Every
  // packer's slot count covers its queued chunks, the head and the bursts
  // of its source not yet read.
  localparam int unsigned EXT_TICKET_W = $clog2(NUM_SRC * EXT_CHUNKS) + 1;

  typedef struct packed {
    logic [EXT_TICKET_W-1:0] ticket;
    logic [$clog2(EXT_CHUNKS)-1:0] slot;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [CHUNK_W-1:0]   index;
    logic [$clog2(EXT_CHUNK_BEATS)-1:0] last_beat;
    logic                 half;
  } chunk_row_t;

  logic [EXT_TICKET_W-1:0] ext_waiting;
  logic [LOG_W-1:0]        ext_first;
  logic [3:0]              ext_total;

  assign ext_waiting = u_dma.u_ext_queue.tail_ticket_q - u_dma.u_ext_queue.head_ticket_q;
  assign ext_first   = ext_issue_ptr_q + LOG_W'(u_dma.u_ext_queue.head_valid_q);

  h_ext_rows :
  assert property (@(posedge clk) !rst_n ||
    ((LOG_W'(ext_done_ptr_q - ext_first) == LOG_W'(ext_waiting)) &&
     (32'(ext_waiting) <= NUM_SRC * EXT_CHUNKS)));

  h_ext_head :
  assert property (@(posedge clk) !rst_n || !u_dma.u_ext_queue.head_valid_q ||
    ((u_dma.ext_head_src == ext_src_q[ext_issue_ptr_q]) &&
     (u_dma.ext_head_seq == ext_seq_q[ext_issue_ptr_q]) &&
     (u_dma.ext_head_index == ext_chunk_q[ext_issue_ptr_q]) &&
     (BEAT_W'(u_dma.ext_head_last_beat) == ext_len_q[ext_issue_ptr_q])));

  logic [NUM_SRC-1:0][2:0] ext_meta_count;

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_src_chunks
    chunk_row_t              chunk_row[EXT_CHUNKS];
    logic [EXT_TICKET_W-1:0] chunk_age[EXT_CHUNKS];
    logic [3:0]              ext_slots;

    assign ext_meta_count[src] = 3'(u_dma.u_ext_queue.g_src[src].u_pack.u_meta_fifo.count_q);

    for (genvar k = 0; k < EXT_CHUNKS; k++) begin : g_chunk
      assign chunk_row[k] = u_dma.u_ext_queue.g_src[src].u_pack.u_meta_fifo.entry_q[
          $clog2(EXT_CHUNKS)'(u_dma.u_ext_queue.g_src[src].u_pack.u_meta_fifo.read_ptr_q + k)];
      assign chunk_age[k] = chunk_row[k].ticket - u_dma.u_ext_queue.head_ticket_q;

      h_chunk_row :
      assert property (@(posedge clk) !rst_n || (k >= int'(ext_meta_count[src])) ||
        ((chunk_age[k] < ext_waiting) &&
         (ext_src_q[ext_first + LOG_W'(chunk_age[k])] == SRC_W'(src)) &&
         (ext_seq_q[ext_first + LOG_W'(chunk_age[k])] == chunk_row[k].seq) &&
         (ext_chunk_q[ext_first + LOG_W'(chunk_age[k])] == chunk_row[k].index) &&
         (ext_len_q[ext_first + LOG_W'(chunk_age[k])] == BEAT_W'(chunk_row[k].last_beat)) &&
         ((k == 0) || (chunk_age[k] > chunk_age[(k == 0) ? 0 : k - 1]))));
    end

    // Slots held: queued, at the head, or in a burst not yet read
    always_comb begin
      ext_slots = 4'(ext_meta_count[src]) +
          4'(u_dma.u_ext_queue.head_valid_q && (u_dma.ext_head_src == SRC_W'(src)));
      for (int i = 0; i < BURST_DEPTH; i++) begin
        if ((LOG_W'(i) < in_queue) && queue_entry[i].is_ext && (queue_entry[i].src == SRC_W'(src))) begin
          ext_slots = ext_slots + 1'b1;
        end
      end
    end

    h_ext_slots :
    assert property (@(posedge clk) !rst_n ||
      ((32'(ext_meta_count[src]) <= EXT_CHUNKS) && (32'(ext_slots) <= EXT_CHUNKS) &&
       (32'(u_dma.u_ext_queue.g_src[src].u_pack.queued_q) == 32'(ext_slots)) &&
       (u_dma.u_ext_queue.g_src[src].u_pack.u_meta_fifo.write_ptr_q ==
        $clog2(EXT_CHUNKS)'(u_dma.u_ext_queue.g_src[src].u_pack.u_meta_fifo.read_ptr_q + ext_meta_count[src])) &&
       (u_dma.u_ext_queue.g_src[src].u_pack.symbol_index_q == symbol_index_q[src])));
  end

  always_comb begin
    ext_total = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      ext_total = ext_total + 4'(ext_meta_count[s]);
    end
  end

  h_ext_queued :
  assert property (@(posedge clk) !rst_n || (32'(ext_total) == 32'(ext_waiting)));
`endif

`ifndef CBT_FORMAL_NO_OUTPUT
  // Addresses and the AW slice
  // Every data stage holds the low sum of its own word, and the record sums
  // are those of the count one cycle back and the number after it. The
  // registers of the upper bits plus one follow their base.
  localparam int unsigned DATA_LOW_W = $clog2(SLOT_BYTES) + INDEX_W;
  localparam int unsigned REC_LOW_W = $clog2(RECORD_BYTES) + INDEX_W;
  localparam int unsigned EXT_LOW_W = EXT_SLOT_SHIFT + INDEX_W;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0]     len;
  } aw_row_t;

  aw_row_t aw_main;
  aw_row_t aw_skid;

  assign aw_main = u_dma.u_aw_slice.main_data_q;
  assign aw_skid = u_dma.u_aw_slice.skid_data_q;

  function automatic logic [INDEX_W:0] low_sum(logic [INDEX_W-1:0] base, logic [SEQ_W-1:0] seq);
    return {1'b0, base} + {1'b0, ring_index(seq)};
  endfunction

  h_rec_addr :
  assert property (@(posedge clk) !rst_n || (awake_q < 2'd2) ||
    ((u_dma.rec_addr_low_q[0] == low_sum(ring_base[REC_LOW_W-1:$clog2(RECORD_BYTES)], rec_prev_q)) &&
     (u_dma.rec_addr_low_q[1] ==
      low_sum(ring_base[REC_LOW_W-1:$clog2(RECORD_BYTES)], rec_prev_q + 1'b1)) &&
     (u_dma.ring_high_next_q == ring_base[AXI_ADDR_W-1:REC_LOW_W] + 1'b1)));

  h_data_addr :
  assert property (@(posedge clk) !rst_n ||
    (((awake_q == '0) || (u_dma.slot_high_next_q == slot_base[AXI_ADDR_W-1:DATA_LOW_W] + 1'b1)) &&
     (!u_dma.data_test_valid_q || (u_dma.test_addr_low_now ==
       low_sum(slot_base[DATA_LOW_W-1:$clog2(SLOT_BYTES)], u_dma.data_test_q.seq))) &&
     (!u_dma.data_head_valid_q || (u_dma.head_addr_low_now ==
       low_sum(slot_base[DATA_LOW_W-1:$clog2(SLOT_BYTES)], u_dma.data_head_q.seq)))));

  h_ext_addr :
  assert property (@(posedge clk) !rst_n || !u_dma.u_ext_queue.head_valid_q ||
    (u_dma.u_ext_queue.settle_q == '0) ||
    ((u_dma.u_ext_queue.addr_low_q == low_sum(ext_base[EXT_LOW_W-1:EXT_SLOT_SHIFT], u_dma.ext_head_seq)) &&
     ((u_dma.u_ext_queue.settle_q != 2'd2) || (u_dma.u_ext_queue.addr_high_q ==
       ext_base[AXI_ADDR_W-1:EXT_LOW_W] + (AXI_ADDR_W - EXT_LOW_W)'(u_dma.u_ext_queue.addr_low_q[INDEX_W])))));

  h_aw_slice :
  assert property (@(posedge clk) !rst_n ||
    ((32'(LOG_W'(issue_ptr_q - aw_ptr_q)) ==
      32'(u_dma.u_aw_slice.main_valid_q) + 32'(u_dma.u_aw_slice.skid_valid_q)) &&
     (!u_dma.u_aw_slice.skid_valid_q || u_dma.u_aw_slice.main_valid_q) &&
     (!u_dma.u_aw_slice.main_valid_q ||
      ((aw_main.addr == expect_addr_q[aw_ptr_q]) && (aw_main.len == expect_len_q[aw_ptr_q]))) &&
     (!u_dma.u_aw_slice.skid_valid_q ||
      ((aw_skid.addr == expect_addr_q[aw_ptr_q + 1'b1]) &&
       (aw_skid.len == expect_len_q[aw_ptr_q + 1'b1])))));
`endif

`ifndef CBT_FORMAL_NO_RECORD_DATA
  // Records between issue and W
  // A record is queued from its issue until its beat is staged, and the
  // beats in the W queue and the stage belong to the rows from the W
  // pointer on, one row per last beat
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_row_t;

  logic [LOG_W-1:0] stage_row;
  logic [LOG_W-1:0] rec_first;
  logic [LOG_W-1:0] rec_span;
  logic [LOG_W-1:0] rec_rows;
  logic [LOG_W-1:0] w_row    [W_DEPTH];
  w_row_t           w_entry  [W_DEPTH];
  logic [LOG_W-1:0] rec_rank [BURST_DEPTH + 1];

  assign stage_row = u_dma.stage_last_q ? read_ptr_q - 1'b1 : read_ptr_q;
  assign rec_first = read_ptr_q - LOG_W'(u_dma.stage_valid_q && u_dma.stage_is_record_q);
  assign rec_span  = issue_ptr_q - rec_first;

  always_comb begin
    automatic logic [LOG_W-1:0] row = w_ptr_q;
    for (int i = 0; i < W_DEPTH; i++) begin
      w_entry[i] = u_dma.u_w_fifo.entry_q[2'(u_dma.u_w_fifo.read_ptr_q + 2'(i))];
      w_row[i]   = row;
      if (w_entry[i].last) begin
        row = row + 1'b1;
      end
    end
    rec_rows = '0;
    for (int k = 0; k <= BURST_DEPTH; k++) begin
      rec_rank[k] = rec_rows;
      if ((LOG_W'(k) < rec_span) && (burst_class_q[LOG_W'(rec_first + LOG_W'(k))] == CLASS_RECORD)) begin
        rec_rows = rec_rows + 1'b1;
      end
    end
  end

  h_stage :
  assert property (@(posedge clk) !rst_n || !u_dma.stage_valid_q ||
    ((stage_row == LOG_W'(w_ptr_q + w_lasts - LOG_W'(u_dma.stage_last_q))) &&
     (u_dma.stage_is_record_q == (burst_class_q[stage_row] == CLASS_RECORD)) &&
     (!u_dma.stage_is_record_q || u_dma.stage_last_q) &&
     (u_dma.stage_last_q || ((in_queue != '0) && (read_beat_q != '0)))));

  h_rec_queue :
  assert property (@(posedge clk) !rst_n ||
    ((32'(u_dma.u_rec_fifo.count_q) == 32'(rec_rows)) && (rec_rows <= LOG_W'(2)) &&
     (u_dma.u_rec_fifo.write_ptr_q == 1'(u_dma.u_rec_fifo.read_ptr_q + 1'(u_dma.u_rec_fifo.count_q)))));

  for (genvar k = 0; k < BURST_DEPTH + 1; k++) begin : g_rec_rows
    h_rec_row :
    assert property (@(posedge clk) !rst_n || (LOG_W'(k) >= rec_span) ||
      (burst_class_q[LOG_W'(rec_first + LOG_W'(k))] != CLASS_RECORD) ||
      (u_dma.u_rec_fifo.entry_q[1'(u_dma.u_rec_fifo.read_ptr_q + 1'(rec_rank[k]))] ==
       burst_rec_q[LOG_W'(rec_first + LOG_W'(k))]));
  end

  for (genvar i = 0; i < W_DEPTH; i++) begin : g_w_rows
    h_w_row :
    assert property (@(posedge clk) !rst_n || (i >= int'(u_dma.u_w_fifo.count_q)) ||
      (((LOG_W'(w_row[i] - w_ptr_q) < in_w_side) ||
        ((w_row[i] == read_ptr_q) && (in_queue != '0) && (read_beat_q != '0))) &&
       ((burst_class_q[w_row[i]] != CLASS_RECORD) ||
        (w_entry[i].last && (w_entry[i].data == AXI_DATA_W'(burst_rec_q[w_row[i]]))))));
  end
`endif

  // Every queued burst matches its row of the issue log
  for (genvar i = 0; i < BURST_DEPTH; i++) begin : g_burst_rows
    logic [LOG_W-1:0] row;
    burst_row_t entry;
    assign row   = read_ptr_q + LOG_W'(i);
    assign entry = u_dma.u_burst_fifo.entry_q[2'(u_dma.u_burst_fifo.read_ptr_q + 2'(i))];
    assign queue_entry[i] = entry;

    h_burst_row :
    assert property (@(posedge clk) !rst_n || (LOG_W'(i) >= in_queue) ||
      ((entry.is_ext == (burst_class_q[row] == CLASS_EXT)) &&
       (entry.is_record == (burst_class_q[row] == CLASS_RECORD)) &&
       (BEAT_W'(entry.last_beat) == burst_len_q[row]) &&
       ((burst_class_q[row] != CLASS_RECORD) || (burst_len_q[row] == '0)) &&
       (burst_class_q[row] != 2'd3)));
  end
`endif

  // Covers

  c_ext_behind_ext :
  cover property (@(posedge clk) rst_n && ext_issue && (ext_unread_q == COUNT_W'(1)));

  c_data_behind_ext :
  cover property (@(posedge clk) rst_n && data_issue && (ext_unread_q == COUNT_W'(1)));

  c_record_after_data :
  cover property (@(posedge clk) rst_n && rec_take && (issue_ptr_q != aw_ptr_q) &&
    (burst_class_q[issue_ptr_q - 1'b1] == CLASS_DATA));

  c_two_sources_ext :
  cover property (@(posedge clk) rst_n && (chunk_end == {NUM_SRC{1'b1}}));

  c_records_back_to_back :
  cover property (@(posedge clk) rst_n && rec_took_q && rec_take);

  c_data_before_record :
  cover property (@(posedge clk) rst_n && rec_took_q && data_issue && rob_dma_rec_valid);

  c_rewind_twice :
  cover property (@(posedge clk) rst_n && dma_rob_rewind && rewind_prev2_q);

endmodule
