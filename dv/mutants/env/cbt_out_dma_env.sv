// Output DMA at the block's parameters with its AXI address and data masked
// by their valids, for equivalence runs of the mutants
module cbt_out_dma_env
  import cbt_pkg::*;
#(
    parameter int unsigned NUM_SRC = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic    [   NUM_SRC-1:0]                src_dma_valid,
    output logic    [   NUM_SRC-1:0]                src_dma_ready,
    input  logic    [   NUM_SRC-1:0][    SYM_W-1:0] src_dma_byte,
    input  logic    [   NUM_SRC-1:0]                src_dma_last,
    input  logic    [   NUM_SRC-1:0][    SEQ_W-1:0] src_dma_seq,
    input  logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] src_dma_rob_idx,
    input  logic    [   NUM_SRC-1:0]                src_ext_valid,
    output logic    [   NUM_SRC-1:0]                src_ext_ready,
    input  ext_sym_t [  NUM_SRC-1:0]                src_ext_data,
    input  logic    [   NUM_SRC-1:0]                src_ext_last,
    input  logic    [   NUM_SRC-1:0][    SEQ_W-1:0] src_ext_seq,
    input  logic    [   NUM_SRC-1:0][ROB_IDX_W-1:0] src_ext_rob_idx,
    input  logic    [AXI_ADDR_W-1:0]                slot_base,
    input  logic    [AXI_ADDR_W-1:0]                ring_base,
    input  logic    [AXI_ADDR_W-1:0]                ext_base,
    input  logic    [           4:0]                ring_log2,
    input  logic    [     SEQ_W-1:0]                cons_idx,
    output logic    [     SEQ_W-1:0]                prod_idx,
    output logic                                    dma_halted,
    output logic    [     SEQ_W-1:0]                dma_err_seq,
    output logic                                    irq_dma_error,
    output logic                                    parity_error,
    input  logic                                    flush_restart,
    input  logic    [     SEQ_W-1:0]                entry_seq,
    input  logic                                    entry_alloc,
    output logic                                    entry_window_open,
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
    input  logic    [  AXI_ID_W-1:0]                m_axi_bid,
    input  logic    [           1:0]                m_axi_bresp,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready
);

  // The formal run starts in reset, as the block does after power-up. The
  // inputs are left free, so every input sequence is covered, the legal
  // ones among them.
  logic env_started_q = 1'b0;
  logic env_rst_n;

  logic [AXI_ADDR_W-1:0] dut_awaddr;
  logic [           7:0] dut_awlen;
  logic [AXI_DATA_W-1:0] dut_wdata;
  logic [AXI_STRB_W-1:0] dut_wstrb;
  logic                  dut_wlast;

  always_ff @(posedge clk) env_started_q <= 1'b1;
  assign env_rst_n = rst_n && env_started_q;

  // Only the source count is set at the top level
  cbt_out_dma #(
      .NUM_SRC(NUM_SRC)
  ) u_dma (
      .rst_n       (env_rst_n),
      .m_axi_awaddr(dut_awaddr),
      .m_axi_awlen (dut_awlen),
      .m_axi_wdata (dut_wdata),
      .m_axi_wstrb (dut_wstrb),
      .m_axi_wlast (dut_wlast),
      .*
  );

  // Outputs as the consumers read them, with data only while it is valid
  assign m_axi_awaddr = m_axi_awvalid ? dut_awaddr : '0;
  assign m_axi_awlen  = m_axi_awvalid ? dut_awlen : '0;
  assign m_axi_wdata  = m_axi_wvalid ? dut_wdata : '0;
  assign m_axi_wstrb  = m_axi_wvalid ? dut_wstrb : '0;
  assign m_axi_wlast  = m_axi_wvalid && dut_wlast;

endmodule
