// Checks for cbt_out_dma

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_out_dma_sva
  import cbt_pkg::*;
#(
    parameter  int unsigned NUM_SRC     = 3,
    parameter  int unsigned MAX_BURSTS  = 32,
    parameter  int unsigned TICKET_W    = 4,
    parameter  int unsigned BEAT_W      = 4,
    parameter  int unsigned CHUNK_W     = 4,
    localparam int unsigned BURST_CNT_W = $clog2(MAX_BURSTS + 1),
    localparam int unsigned SRC_W       = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    // Ring
    input logic [ AXI_ADDR_W-1:0] slot_base,
    input logic [ AXI_ADDR_W-1:0] ring_base,
    input logic [ AXI_ADDR_W-1:0] ext_base,
    input logic [            4:0] ring_log2,
    input logic [      SEQ_W-1:0] cons_idx,
    input logic [      SEQ_W-1:0] prod_idx,
    input logic                   dma_halted,
    input logic                   irq_dma_error,
    input logic                   rewind_q,
    // AXI
    input logic [   AXI_ID_W-1:0] m_axi_awid,
    input logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic [            2:0] m_axi_awsize,
    input logic [            1:0] m_axi_awburst,
    input logic                   m_axi_awlock,
    input logic [            3:0] m_axi_awcache,
    input logic [            2:0] m_axi_awprot,
    input logic [            3:0] m_axi_awqos,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [ AXI_DATA_W-1:0] m_axi_wdata,
    input logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    // Data sources
    input logic [    NUM_SRC-1:0] src_dma_valid,
    input logic [    NUM_SRC-1:0] src_dma_ready,
    input logic [    NUM_SRC-1:0] src_dma_last,
    input logic [    NUM_SRC-1:0][SEQ_W-1:0] src_dma_seq,
    // Internal
    input logic [    NUM_SRC-1:0] word_done,
    input logic [    NUM_SRC-1:0] take_match,
    input logic [   TICKET_W-1:0] tail_ticket_q,
    input logic [   TICKET_W-1:0] take_ticket_q,
    input logic                   data_take_valid_q,
    input logic [      SRC_W-1:0] data_take_src_q,
    input logic [      SEQ_W-1:0] data_take_seq_q,
    input logic                   data_test_valid_q,
    input logic [      SRC_W-1:0] data_test_src_q,
    input logic [      SEQ_W-1:0] data_test_seq_q,
    input logic                   data_head_valid_q,
    input logic [      SRC_W-1:0] data_head_src_q,
    input logic [      SEQ_W-1:0] data_head_seq_q,
    input logic                   data_head_in_window_q,
    input logic [      SEQ_W-1:0] outside_mask_q,
    input logic [      SEQ_W-1:0] rec_seq_q,
    input logic                   rec_window_trusted,
    input logic                   entry_window_trusted,
    input logic                   entry_window_open,
    input logic                   rob_dma_rec_valid,
    input logic [      SEQ_W-1:0] rob_dma_rec_seq,
    input record_t                rob_dma_rec,
    input logic                   rec_issue,
    input logic                   data_issue,
    input logic                   halted_q,
    input logic [BURST_CNT_W-1:0] bursts_q,
    input logic                   burst_in_ready,
    input logic                   rec_queue_in_ready,
    input logic                   stage_valid_q,
    input logic                   w_in_ready,
    input logic                   resp_push,
    input logic                   resp_in_ready,
    input logic                   resp_valid,
    input logic                   b_fire,
    input logic [     BEAT_W-1:0] aw_in_len,
    input logic                   aw_in_ready,
    // Extrinsic
    input logic [    NUM_SRC-1:0] ext_chunk_done,
    input logic [    NUM_SRC-1:0][SEQ_W-1:0] src_ext_seq,
    input logic [    NUM_SRC-1:0] src_ext_valid,
    input logic [    NUM_SRC-1:0] src_ext_ready,
    input logic [    NUM_SRC-1:0] src_ext_last,
    input logic                   ext_issue,
    input logic                   ext_head_valid,
    input logic [      SEQ_W-1:0] ext_head_seq,
    input logic [    CHUNK_W-1:0] ext_head_index,
    input logic                   ext_close
);

  // Bursts between selection and their last W beat never exceed MAX_BURSTS,
  // so a ring of twice that many lengths is enough
  localparam int unsigned LOG_W = $clog2(MAX_BURSTS) + 1;
  localparam int unsigned LOG_DEPTH = 1 << LOG_W;

  logic                 burst_issue;
  logic                 aw_fire;
  logic                 w_fire;
  logic [   BEAT_W-1:0] burst_len_q    [LOG_DEPTH];
  logic [LOG_DEPTH-1:0] burst_record_q;
  logic [LOG_DEPTH-1:0] burst_ext_q;
  logic [    LOG_W-1:0] issue_ptr_q;
  logic [    LOG_W-1:0] aw_ptr_q;
  logic [    LOG_W-1:0] w_ptr_q;
  logic [   BEAT_W-1:0] w_beat_q;
  logic                 rec_fired_q;
  logic [    SEQ_W-1:0] last_rec_seq_q;
  logic [ TICKET_W-1:0] words_done_q;
  logic [ TICKET_W-1:0] words_issued_q;
  logic [ TICKET_W-1:0] done_now;
  logic [      SEQ_W:0] ring_size;
  logic [    SEQ_W-1:0] rec_distance;
  logic [    SEQ_W-1:0] data_distance;
  logic [    SEQ_W-1:0] ext_distance;
  logic [          1:0] ext_unbuffered_q;

  localparam int unsigned INDEX_W = RING_LOG2_MAX;
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);
  localparam int unsigned CHUNK_SHIFT = $clog2(EXT_CHUNK_BEATS * AXI_STRB_W);

  // Address and length each burst must carry, and the record of a record
  // burst, in issue order
  logic [AXI_ADDR_W-1:0] expect_addr_q[LOG_DEPTH];
  logic [    BEAT_W-1:0] expect_len_q [LOG_DEPTH];
  record_t               burst_rec_q  [LOG_DEPTH];
  logic [AXI_ADDR_W-1:0] issue_addr;
  logic [    BEAT_W-1:0] issue_len;

  // Data words in the order their last byte was taken, source order within
  // a cycle
  localparam int unsigned WORD_LOG_W = 5;
  logic [      SRC_W-1:0] word_src_q       [1 << WORD_LOG_W];
  logic [      SEQ_W-1:0] word_seq_q       [1 << WORD_LOG_W];
  logic [     BEAT_W-1:0] word_len_q       [1 << WORD_LOG_W];
  logic [ WORD_LOG_W-1:0] word_done_ptr_q;
  logic [ WORD_LOG_W-1:0] word_issue_ptr_q;
  logic [    NUM_SRC-1:0][SYM_W-1:0] data_byte_index;
  logic [    NUM_SRC-1:0] word_end;
  logic [ WORD_LOG_W-1:0] word_test_ptr;
  logic [ WORD_LOG_W-1:0] word_take_ptr;
  logic [   TICKET_W-1:0] words_in_stages;

  // Extrinsic chunks in production order, source order within a cycle
  localparam int unsigned CHUNK_LOG_W = 7;
  logic [      SEQ_W-1:0] chunk_seq_q      [1 << CHUNK_LOG_W];
  logic [    CHUNK_W-1:0] chunk_index_q    [1 << CHUNK_LOG_W];
  logic [     BEAT_W-1:0] chunk_len_q      [1 << CHUNK_LOG_W];
  logic [CHUNK_LOG_W-1:0] chunk_done_ptr_q;
  logic [CHUNK_LOG_W-1:0] chunk_issue_ptr_q;
  logic [    NUM_SRC-1:0][SYM_W-1:0] ext_symbol_index;

  // Symbol position of every source's stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_symbol_index <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (src_ext_valid[s] && src_ext_ready[s]) begin
          ext_symbol_index[s] <= src_ext_last[s] ? '0 : ext_symbol_index[s] + 1'b1;
        end
      end
    end
  end

  logic [NUM_SRC-1:0] chunk_end;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      chunk_end[s] = src_ext_valid[s] && src_ext_ready[s] &&
          (src_ext_last[s] || (ext_symbol_index[s][3:0] == 4'hF));
    end
  end

  a_ext_chunk_done :
  assert property (@(posedge clk) disable iff (!rst_n) ext_chunk_done == chunk_end);

  // Byte position of every data source's stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_byte_index <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (src_dma_valid[s] && src_dma_ready[s]) begin
          data_byte_index[s] <= src_dma_last[s] ? '0 : data_byte_index[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      word_end[s] = src_dma_valid[s] && src_dma_ready[s] && src_dma_last[s];
    end
  end

  a_word_done :
  assert property (@(posedge clk) disable iff (!rst_n) word_done == word_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_done_ptr_q  <= '0;
      word_issue_ptr_q <= '0;
    end else begin
      automatic logic [WORD_LOG_W-1:0] ptr = word_done_ptr_q;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (word_end[s]) begin
          word_src_q[ptr] <= SRC_W'(s);
          word_seq_q[ptr] <= src_dma_seq[s];
          word_len_q[ptr] <= data_byte_index[s][SYM_W-1:LANE_W];
          ptr = ptr + 1'b1;
        end
      end
      word_done_ptr_q <= ptr;
      if (data_issue) begin
        word_issue_ptr_q <= word_issue_ptr_q + 1'b1;
      end
    end
  end

  assign burst_issue   = rec_issue || data_issue || ext_issue;
  assign aw_fire       = m_axi_awvalid && m_axi_awready;
  assign w_fire        = m_axi_wvalid && m_axi_wready;
  assign ring_size     = (SEQ_W + 1)'(1) << ring_log2;
  assign rec_distance  = rob_dma_rec_seq - cons_idx;
  assign data_distance = data_head_seq_q - cons_idx;

  // Words in the data stages, head first, are the next ones in order
  assign word_test_ptr   = word_issue_ptr_q + WORD_LOG_W'(data_head_valid_q);
  assign word_take_ptr   = word_test_ptr + WORD_LOG_W'(data_test_valid_q);
  assign words_in_stages = TICKET_W'(data_head_valid_q) + TICKET_W'(data_test_valid_q) +
      TICKET_W'(data_take_valid_q);
  assign ext_distance  = ext_head_seq - cons_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_done_ptr_q  <= '0;
      chunk_issue_ptr_q <= '0;
      ext_unbuffered_q  <= '0;
    end else begin
      automatic logic [CHUNK_LOG_W-1:0] ptr = chunk_done_ptr_q;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (ext_chunk_done[s]) begin
          chunk_seq_q[ptr]   <= src_ext_seq[s];
          chunk_index_q[ptr] <= ext_symbol_index[s][SYM_W-1:SYM_W-CHUNK_W];
          chunk_len_q[ptr]   <= BEAT_W'(ext_symbol_index[s][$clog2(EXT_CHUNK_SYMS)-1:1]);
          ptr = ptr + 1'b1;
        end
      end
      chunk_done_ptr_q <= ptr;
      if (ext_issue) begin
        chunk_issue_ptr_q <= chunk_issue_ptr_q + 1'b1;
      end
      ext_unbuffered_q <= ext_unbuffered_q + 2'(ext_issue) - 2'(ext_close);
    end
  end

  always_comb begin
    done_now = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      done_now = done_now + TICKET_W'(word_done[s]);
    end
  end

  // Expected addresses, with the ring index taken from the sequence number
  // as the consumer sees it
  function automatic logic [AXI_ADDR_W-1:0] ring_offset(logic [INDEX_W-1:0] seq_low, int unsigned shift);
    logic [INDEX_W-1:0] index;
    index = seq_low & INDEX_W'((32'd1 << ring_log2) - 1);
    return AXI_ADDR_W'(index) << shift;
  endfunction

  always_comb begin
    if (rec_issue) begin
      issue_addr = ring_base + ring_offset(rob_dma_rec.seq[INDEX_W-1:0], $clog2(RECORD_BYTES));
      issue_len  = '0;
    end else if (data_issue) begin
      issue_addr = slot_base + ring_offset(word_seq_q[word_issue_ptr_q][INDEX_W-1:0], $clog2(SLOT_BYTES));
      issue_len  = word_len_q[word_issue_ptr_q];
    end else begin
      issue_addr = ext_base + ring_offset(chunk_seq_q[chunk_issue_ptr_q][INDEX_W-1:0], EXT_SLOT_SHIFT) +
          (AXI_ADDR_W'(chunk_index_q[chunk_issue_ptr_q]) << CHUNK_SHIFT);
      issue_len = chunk_len_q[chunk_issue_ptr_q];
    end
  end

  // Burst lengths in issue order, for the AW and W sides
  always_ff @(posedge clk) begin
    if (burst_issue) begin
      burst_len_q[issue_ptr_q]    <= aw_in_len;
      burst_record_q[issue_ptr_q] <= rec_issue;
      burst_ext_q[issue_ptr_q]    <= ext_issue;
      expect_addr_q[issue_ptr_q]  <= issue_addr;
      expect_len_q[issue_ptr_q]   <= issue_len;
      burst_rec_q[issue_ptr_q]    <= rob_dma_rec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr_q    <= '0;
      aw_ptr_q       <= '0;
      w_ptr_q        <= '0;
      w_beat_q       <= '0;
      rec_fired_q    <= 1'b0;
      last_rec_seq_q <= '0;
      words_done_q   <= '0;
      words_issued_q <= '0;
    end else begin
      if (burst_issue) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (aw_fire) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (m_axi_wlast) begin
          w_ptr_q <= w_ptr_q + 1'b1;
        end
      end
      if (rewind_q) begin
        rec_fired_q <= 1'b0;
      end else if (rec_issue) begin
        rec_fired_q    <= 1'b1;
        last_rec_seq_q <= rob_dma_rec_seq;
      end
      words_done_q <= words_done_q + done_now;
      if (data_issue) begin
        words_issued_q <= words_issued_q + 1'b1;
      end
    end
  end

  // Reset values. The check starts at the second edge in reset, because a
  // simulation that begins with rst_n already low has no reset edge before
  // the first clock edge.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_awready,
        m_axi_wready,
        m_axi_bvalid,
        word_done,
        rec_issue,
        data_issue,
        ext_issue,
        ext_chunk_done
      }
  ));

  // AXI handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (m_axi_awid == '0) && (m_axi_awsize == 3'd4) && (m_axi_awburst == 2'b01) &&
      !m_axi_awlock && (m_axi_awcache == 4'b0011) && (m_axi_awprot == '0) &&
      (m_axi_awqos == '0) && (m_axi_awlen < 8'd16));

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[3:0] == '0);

  a_aw_len_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire |-> m_axi_awlen == 8'(burst_len_q[aw_ptr_q]));

  a_wlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire |-> m_axi_wlast == (w_beat_q == burst_len_q[w_ptr_q]));

  a_w_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_ptr_q != issue_ptr_q);

  a_record_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && burst_record_q[w_ptr_q] |-> m_axi_wstrb == '1);

  a_strobes_first_lane :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb[0]);

  a_strobes_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wlast |-> m_axi_wstrb == '1);

  // Responses match bursts
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> resp_valid);

  a_bursts_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_q <= BURST_CNT_W'(MAX_BURSTS));

  // Records in order, and every burst inside the window
  a_records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_issue && rec_fired_q |-> rob_dma_rec_seq == last_rec_seq_q + 1'b1);

  a_record_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_issue |-> (SEQ_W + 1)'(rec_distance) < ring_size);

  a_data_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_issue |-> (SEQ_W + 1)'(data_distance) < ring_size);

  // A ready data burst goes before the record that would follow a record
  a_data_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rec_issue) && data_head_valid_q && data_head_in_window_q |-> !rec_issue);

  a_rec_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_issue |-> rob_dma_rec_valid);

  a_ext_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ext_issue |-> ext_head_valid);

  a_ext_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    ext_issue |-> (SEQ_W + 1)'(ext_distance) < ring_size);

  a_no_issue_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
    halted_q |-> !rec_issue && !data_issue && !ext_issue);

  a_issue_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rec_issue, data_issue, ext_issue}));

  a_issue_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_issue |-> aw_in_ready);

  // Class order at an issue: extrinsic never passes a data head inside the
  // window, nor a word on its way to an empty head
  a_data_before_ext :
  assert property (@(posedge clk) disable iff (!rst_n)
    ext_issue |-> (data_head_valid_q ? !data_head_in_window_q :
      !(data_test_valid_q || data_take_valid_q || (|take_match))));

  // The head's window result is the test of its own number against CONS_IDX
  // two cycles back, however long the word stayed in a stage
  a_data_head_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_head_valid_q |->
      data_head_in_window_q == !(|((data_head_seq_q - $past(cons_idx, 2)) & $past(outside_mask_q))));

  // Records and word entry use their window results only once trusted, and a
  // record on offer is the one the DMA counts as next
  a_rec_trusted :
  assert property (@(posedge clk) disable iff (!rst_n) rec_issue |-> rec_window_trusted);

  a_entry_trusted :
  assert property (@(posedge clk) disable iff (!rst_n) entry_window_open |-> entry_window_trusted);

  a_rec_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_dma_rec_valid |-> rob_dma_rec_seq == rec_seq_q);

  a_rec_seq_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_q |=> rec_seq_q == $past(prod_idx));

  a_ext_keeps_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ext_issue |-> bursts_q < BURST_CNT_W'(MAX_BURSTS - 2));

  // Extrinsic chunks in the order their last symbol was taken
  a_ext_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ext_issue |-> (ext_head_seq == chunk_seq_q[chunk_issue_ptr_q]) &&
      (ext_head_index == chunk_index_q[chunk_issue_ptr_q]) && (chunk_issue_ptr_q != chunk_done_ptr_q));

  // Data words issue in the order their last byte was taken (p_data_order),
  // and a word in a stage is the next one after those ahead of it
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_issue |-> (word_issue_ptr_q != word_done_ptr_q) &&
      (data_head_src_q == word_src_q[word_issue_ptr_q]) &&
      (data_head_seq_q == word_seq_q[word_issue_ptr_q]));

  a_data_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_head_valid_q |-> (data_head_src_q == word_src_q[word_issue_ptr_q]) &&
      (data_head_seq_q == word_seq_q[word_issue_ptr_q]));

  a_data_test_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_test_valid_q |-> (data_test_src_q == word_src_q[word_test_ptr]) &&
      (data_test_seq_q == word_seq_q[word_test_ptr]));

  a_data_take_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_take_valid_q |-> (data_take_src_q == word_src_q[word_take_ptr]) &&
      (data_take_seq_q == word_seq_q[word_take_ptr]));

  // Every AW carries the next burst issued, at the address and length of its
  // word, chunk or record (p_aw_order)
  a_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (aw_ptr_q != issue_ptr_q) && (m_axi_awaddr == expect_addr_q[aw_ptr_q]) &&
      (m_axi_awlen == 8'(expect_len_q[aw_ptr_q])));

  // A record burst is one beat holding the record taken for it, so records
  // leave in the order they were taken (p_rec_order)
  a_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && burst_record_q[w_ptr_q] |->
      m_axi_wlast && (m_axi_wdata == AXI_DATA_W'(burst_rec_q[w_ptr_q])));

  // A data burst never sits behind more than one extrinsic burst that still
  // has beats outside the W buffer. Single-expression form for the formal
  // tools: !rst_n || (ext_unbuffered_q <= 1).
  a_ext_unbuffered :
  assert property (@(posedge clk) disable iff (!rst_n) ext_unbuffered_q <= 2'd1);

  a_data_behind_one_ext :
  assert property (@(posedge clk) disable iff (!rst_n) data_issue |-> ext_unbuffered_q <= 2'd1);

  // Extrinsic burst format. Single-expression form for the formal tools:
  // !rst_n || !m_axi_awvalid || !burst_ext_q[aw_ptr_q] ||
  //   ((m_axi_awaddr[6:0] == 0) && (m_axi_awlen < 8))
  a_ext_aw_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && burst_ext_q[aw_ptr_q] |-> (m_axi_awaddr[6:0] == '0) && (m_axi_awlen < 8'd8));

  a_ext_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && burst_ext_q[w_ptr_q] |->
      (m_axi_wstrb == '1) || (m_axi_wlast && (m_axi_wstrb == 16'h00FF)));

  // Queues never overflow
  a_burst_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_issue |-> burst_in_ready);

  a_rec_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_issue |-> rec_queue_in_ready);

  a_w_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q |-> w_in_ready);

  a_resp_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push |-> resp_in_ready);

  // Every word queued is issued once: one head per ticket, and the words
  // done less the words issued are those waiting
  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) (take_match & (take_match - 1'b1)) == '0);

  a_words_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    words_done_q - words_issued_q == tail_ticket_q - take_ticket_q + words_in_stages);

  // Output state
  a_prod_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (prod_idx == $past(
      prod_idx
  )) || (prod_idx == $past(
      prod_idx
  ) + 1'b1));

  a_prod_halted :
  assert property (@(posedge clk) disable iff (!rst_n) dma_halted && $past(
      dma_halted
  ) |-> prod_idx == $past(
      prod_idx
  ));

  a_irq_halt :
  assert property (@(posedge clk) disable iff (!rst_n) irq_dma_error |-> dma_halted);

  c_record_passes_data :
  cover property (@(posedge clk) disable iff (!rst_n) rec_issue && data_head_valid_q);

  c_data_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) data_issue ##1 data_issue);

  c_records_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rec_issue ##1 rec_issue);

  c_stages_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    data_head_valid_q && data_test_valid_q && data_take_valid_q);

  c_burst_limit :
  cover property (@(posedge clk) disable iff (!rst_n) bursts_q == BURST_CNT_W'(MAX_BURSTS));

endmodule

bind cbt_out_dma cbt_out_dma_sva #(
    .NUM_SRC   (NUM_SRC),
    .MAX_BURSTS(MAX_BURSTS),
    .TICKET_W  (TICKET_W),
    .BEAT_W    (BEAT_W),
    .CHUNK_W   (CHUNK_W)
) u_cbt_out_dma_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .slot_base            (slot_base),
    .ring_base            (ring_base),
    .ext_base             (ext_base),
    .ring_log2            (ring_log2),
    .cons_idx             (cons_idx),
    .prod_idx             (prod_idx),
    .dma_halted           (dma_halted),
    .irq_dma_error        (irq_dma_error),
    .rewind_q             (rewind_q),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_awlock         (m_axi_awlock),
    .m_axi_awcache        (m_axi_awcache),
    .m_axi_awprot         (m_axi_awprot),
    .m_axi_awqos          (m_axi_awqos),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .src_dma_valid        (src_dma_valid),
    .src_dma_ready        (src_dma_ready),
    .src_dma_last         (src_dma_last),
    .src_dma_seq          (src_dma_seq),
    .word_done            (word_done),
    .take_match           (take_match),
    .tail_ticket_q        (tail_ticket_q),
    .take_ticket_q        (take_ticket_q),
    .data_take_valid_q    (data_take_valid_q),
    .data_take_src_q      (data_take_q.src),
    .data_take_seq_q      (data_take_q.seq),
    .data_test_valid_q    (data_test_valid_q),
    .data_test_src_q      (data_test_q.src),
    .data_test_seq_q      (data_test_q.seq),
    .data_head_valid_q    (data_head_valid_q),
    .data_head_src_q      (data_head_q.src),
    .data_head_seq_q      (data_head_q.seq),
    .data_head_in_window_q(data_head_in_window_q),
    .outside_mask_q       (outside_mask_q),
    .rec_seq_q            (rec_seq_q),
    .rec_window_trusted   (rec_window_trusted),
    .entry_window_trusted (entry_window_trusted),
    .entry_window_open    (entry_window_open),
    .rob_dma_rec_valid    (rob_dma_rec_valid),
    .rob_dma_rec_seq      (rob_dma_rec.seq),
    .rob_dma_rec          (rob_dma_rec),
    .rec_issue            (rec_issue),
    .data_issue           (data_issue),
    .halted_q             (halted_q),
    .bursts_q             (bursts_q),
    .burst_in_ready       (burst_in_ready),
    .rec_queue_in_ready   (rec_queue_in_ready),
    .stage_valid_q        (stage_valid_q),
    .w_in_ready           (w_in_ready),
    .resp_push            (resp_push),
    .resp_in_ready        (resp_in_ready),
    .resp_valid           (resp_valid),
    .b_fire               (b_fire),
    .aw_in_len            (aw_in.len),
    .aw_in_ready          (aw_in_ready),
    .ext_chunk_done       (ext_chunk_done),
    .src_ext_seq          (src_ext_seq),
    .src_ext_valid        (src_ext_valid),
    .src_ext_ready        (src_ext_ready),
    .src_ext_last         (src_ext_last),
    .ext_issue            (ext_issue),
    .ext_head_valid       (ext_head_valid),
    .ext_head_seq         (ext_head_seq),
    .ext_head_index       (ext_head_index),
    .ext_close            (ext_close)
);

/* verilator lint_on SYNCASYNCNET */
