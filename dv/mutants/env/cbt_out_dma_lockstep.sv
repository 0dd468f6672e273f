// Lockstep miter of the output DMA against its mutant or one of its extrinsic
// queue, with the invariants that miter.py's register pairs leave out
module cbt_out_dma_lockstep
  import cbt_pkg::*;
#(
    // The block's source count: correction stream, two engines, fallback
    localparam int unsigned NUM_SRC = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic    [   NUM_SRC-1:0]                src_dma_valid,
    input logic    [   NUM_SRC-1:0][    SYM_W-1:0] src_dma_byte,
    input logic    [   NUM_SRC-1:0]                src_dma_last,
    input logic    [   NUM_SRC-1:0][    SEQ_W-1:0] src_dma_seq,
    input logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] src_dma_rob_idx,
    input logic    [   NUM_SRC-1:0]                src_ext_valid,
    input ext_sym_t [  NUM_SRC-1:0]                src_ext_data,
    input logic    [   NUM_SRC-1:0]                src_ext_last,
    input logic    [   NUM_SRC-1:0][    SEQ_W-1:0] src_ext_seq,
    input logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] src_ext_rob_idx,
    input logic    [AXI_ADDR_W-1:0]                slot_base,
    input logic    [AXI_ADDR_W-1:0]                ring_base,
    input logic    [AXI_ADDR_W-1:0]                ext_base,
    input logic    [           4:0]                ring_log2,
    input logic    [     SEQ_W-1:0]                cons_idx,
    input logic                                    flush_restart,
    input logic    [     SEQ_W-1:0]                entry_seq,
    input logic                                    entry_alloc,
    input logic                                    rob_dma_rec_valid,
    input record_t                                 rob_dma_rec,
    input logic                                    m_axi_awready,
    input logic                                    m_axi_wready,
    input logic    [  AXI_ID_W-1:0]                m_axi_bid,
    input logic    [           1:0]                m_axi_bresp,
    input logic                                    m_axi_bvalid
);

  // The DMA's MAX_BURSTS, the depth of its burst FIFO. A deeper FIFO would
  // leave entries without an invariant below and fail the induction step.
  localparam int unsigned BURSTS = 32;
  localparam int unsigned BEAT_W = $clog2(SLOT_BYTES / AXI_STRB_W);
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned SOURCE_SLOT_W = 4;

  // Entry of the DMA's burst FIFO, as cbt_out_dma packs it
  typedef struct packed {
    logic                 is_record;
    logic                 is_ext;
    logic [1:0]           src;
    logic [SLOT_W-1:0]    slot;
    logic [BEAT_W-1:0]    last_beat;
    logic [LANE_W-1:0]    last_lane;
    logic [ROB_IDX_W-1:0] rob_idx;
  } burst_t;

  typedef struct packed {
    logic [NUM_SRC-1:0]                src_dma_ready;
    logic [NUM_SRC-1:0]                src_ext_ready;
    logic [SEQ_W-1:0]                  prod_idx;
    logic                              dma_halted;
    logic [SEQ_W-1:0]                  dma_err_seq;
    logic                              irq_dma_error;
    logic                              parity_error;
    logic                              entry_window_open;
    logic [NUM_SRC-1:0]                dma_rob_enq_valid;
    logic [NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx;
    logic [NUM_SRC-1:0]                dma_rob_ext_enq_valid;
    logic [NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx;
    logic                              dma_rob_resp_valid;
    logic [ROB_IDX_W-1:0]              dma_rob_resp_idx;
    logic                              dma_rob_resp_bus_error;
    logic                              dma_rob_resp_poisoned;
    logic                              dma_rob_rec_ready;
    logic                              dma_rob_rec_done;
    logic                              dma_rob_rewind;
    logic [AXI_ID_W-1:0]               m_axi_awid;
    logic [AXI_ADDR_W-1:0]             m_axi_awaddr;
    logic [7:0]                        m_axi_awlen;
    logic [2:0]                        m_axi_awsize;
    logic [1:0]                        m_axi_awburst;
    logic                              m_axi_awlock;
    logic [3:0]                        m_axi_awcache;
    logic [2:0]                        m_axi_awprot;
    logic [3:0]                        m_axi_awqos;
    logic                              m_axi_awvalid;
    logic [AXI_DATA_W-1:0]             m_axi_wdata;
    logic [AXI_STRB_W-1:0]             m_axi_wstrb;
    logic                              m_axi_wlast;
    logic                              m_axi_wvalid;
    logic                              m_axi_bready;
  } dma_outputs_t;

  dma_outputs_t gold_out;
  dma_outputs_t gate_out;
  burst_t [BURSTS-1:0] gold_burst;
  burst_t [BURSTS-1:0] gate_burst;

  // Both copies
  cbt_out_dma_env #(
      .NUM_SRC(NUM_SRC)
  ) gold (
      .*,
      .src_dma_ready          (gold_out.src_dma_ready),
      .src_ext_ready          (gold_out.src_ext_ready),
      .prod_idx               (gold_out.prod_idx),
      .dma_halted             (gold_out.dma_halted),
      .dma_err_seq            (gold_out.dma_err_seq),
      .irq_dma_error          (gold_out.irq_dma_error),
      .parity_error           (gold_out.parity_error),
      .entry_window_open      (gold_out.entry_window_open),
      .dma_rob_enq_valid      (gold_out.dma_rob_enq_valid),
      .dma_rob_enq_idx        (gold_out.dma_rob_enq_idx),
      .dma_rob_ext_enq_valid  (gold_out.dma_rob_ext_enq_valid),
      .dma_rob_ext_enq_idx    (gold_out.dma_rob_ext_enq_idx),
      .dma_rob_resp_valid     (gold_out.dma_rob_resp_valid),
      .dma_rob_resp_idx       (gold_out.dma_rob_resp_idx),
      .dma_rob_resp_bus_error (gold_out.dma_rob_resp_bus_error),
      .dma_rob_resp_poisoned  (gold_out.dma_rob_resp_poisoned),
      .dma_rob_rec_ready      (gold_out.dma_rob_rec_ready),
      .dma_rob_rec_done       (gold_out.dma_rob_rec_done),
      .dma_rob_rewind         (gold_out.dma_rob_rewind),
      .m_axi_awid             (gold_out.m_axi_awid),
      .m_axi_awaddr           (gold_out.m_axi_awaddr),
      .m_axi_awlen            (gold_out.m_axi_awlen),
      .m_axi_awsize           (gold_out.m_axi_awsize),
      .m_axi_awburst          (gold_out.m_axi_awburst),
      .m_axi_awlock           (gold_out.m_axi_awlock),
      .m_axi_awcache          (gold_out.m_axi_awcache),
      .m_axi_awprot           (gold_out.m_axi_awprot),
      .m_axi_awqos            (gold_out.m_axi_awqos),
      .m_axi_awvalid          (gold_out.m_axi_awvalid),
      .m_axi_wdata            (gold_out.m_axi_wdata),
      .m_axi_wstrb            (gold_out.m_axi_wstrb),
      .m_axi_wlast            (gold_out.m_axi_wlast),
      .m_axi_wvalid           (gold_out.m_axi_wvalid),
      .m_axi_bready           (gold_out.m_axi_bready)
  );

  cbt_out_dma_env_gate #(
      .NUM_SRC(NUM_SRC)
  ) gate (
      .*,
      .src_dma_ready          (gate_out.src_dma_ready),
      .src_ext_ready          (gate_out.src_ext_ready),
      .prod_idx               (gate_out.prod_idx),
      .dma_halted             (gate_out.dma_halted),
      .dma_err_seq            (gate_out.dma_err_seq),
      .irq_dma_error          (gate_out.irq_dma_error),
      .parity_error           (gate_out.parity_error),
      .entry_window_open      (gate_out.entry_window_open),
      .dma_rob_enq_valid      (gate_out.dma_rob_enq_valid),
      .dma_rob_enq_idx        (gate_out.dma_rob_enq_idx),
      .dma_rob_ext_enq_valid  (gate_out.dma_rob_ext_enq_valid),
      .dma_rob_ext_enq_idx    (gate_out.dma_rob_ext_enq_idx),
      .dma_rob_resp_valid     (gate_out.dma_rob_resp_valid),
      .dma_rob_resp_idx       (gate_out.dma_rob_resp_idx),
      .dma_rob_resp_bus_error (gate_out.dma_rob_resp_bus_error),
      .dma_rob_resp_poisoned  (gate_out.dma_rob_resp_poisoned),
      .dma_rob_rec_ready      (gate_out.dma_rob_rec_ready),
      .dma_rob_rec_done       (gate_out.dma_rob_rec_done),
      .dma_rob_rewind         (gate_out.dma_rob_rewind),
      .m_axi_awid             (gate_out.m_axi_awid),
      .m_axi_awaddr           (gate_out.m_axi_awaddr),
      .m_axi_awlen            (gate_out.m_axi_awlen),
      .m_axi_awsize           (gate_out.m_axi_awsize),
      .m_axi_awburst          (gate_out.m_axi_awburst),
      .m_axi_awlock           (gate_out.m_axi_awlock),
      .m_axi_awcache          (gate_out.m_axi_awcache),
      .m_axi_awprot           (gate_out.m_axi_awprot),
      .m_axi_awqos            (gate_out.m_axi_awqos),
      .m_axi_awvalid          (gate_out.m_axi_awvalid),
      .m_axi_wdata            (gate_out.m_axi_wdata),
      .m_axi_wstrb            (gate_out.m_axi_wstrb),
      .m_axi_wlast            (gate_out.m_axi_wlast),
      .m_axi_wvalid           (gate_out.m_axi_wvalid),
      .m_axi_bready           (gate_out.m_axi_bready)
  );

  // RAMs. Each pair reads the same free word, which is sound because their
  // ports are asserted equal and both copies start alike.
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_ram
    always_comb begin
      assume (gold.u_dma.g_src[s].u_pack.u_queue_ram.free_word ==
              gate.u_dma.g_src[s].u_pack.u_queue_ram.free_word);
      assume (gold.u_dma.u_ext_queue.g_src[s].u_pack.u_queue_ram.free_word ==
              gate.u_dma.u_ext_queue.g_src[s].u_pack.u_queue_ram.free_word);
      assert (gold.u_dma.g_src[s].u_pack.u_queue_ram.port_view ==
              gate.u_dma.g_src[s].u_pack.u_queue_ram.port_view);
      assert (gold.u_dma.u_ext_queue.g_src[s].u_pack.u_queue_ram.port_view ==
              gate.u_dma.u_ext_queue.g_src[s].u_pack.u_queue_ram.port_view);
    end
  end

  for (genvar entry = 0; entry < BURSTS; entry++) begin : g_burst
    assign gold_burst[entry] = gold.u_dma.u_burst_fifo.entry_q[entry];
    assign gate_burst[entry] = gate.u_dma.u_burst_fifo.entry_q[entry];
  end

  always_comb begin
    // What the miter is for
    assert (gold_out == gate_out);

    // The head chunk's slot may differ in its upper bit only for sources 1
    // to 3, whose queues are 16 chunks deep, which is the claim of the proof
    assert (gold.u_dma.u_ext_queue.ext_head_slot[SOURCE_SLOT_W-1:0] ==
            gate.u_dma.u_ext_queue.ext_head_slot[SOURCE_SLOT_W-1:0]);
    if (gold.u_dma.u_ext_queue.ext_head_src == '0) begin
      assert (gold.u_dma.u_ext_queue.ext_head_slot == gate.u_dma.u_ext_queue.ext_head_slot);
    end

    // and so may a queued burst's, for an extrinsic burst of those sources
    for (int unsigned entry = 0; entry < BURSTS; entry++) begin
      assert (gold_burst[entry].is_record == gate_burst[entry].is_record);
      assert (gold_burst[entry].is_ext == gate_burst[entry].is_ext);
      assert (gold_burst[entry].src == gate_burst[entry].src);
      assert (gold_burst[entry].slot[SOURCE_SLOT_W-1:0] ==
              gate_burst[entry].slot[SOURCE_SLOT_W-1:0]);
      assert (gold_burst[entry].last_beat == gate_burst[entry].last_beat);
      assert (gold_burst[entry].last_lane == gate_burst[entry].last_lane);
      assert (gold_burst[entry].rob_idx == gate_burst[entry].rob_idx);
      if (!gold_burst[entry].is_ext || (gold_burst[entry].src == '0)) begin
        assert (gold_burst[entry].slot == gate_burst[entry].slot);
      end
    end
  end

endmodule
