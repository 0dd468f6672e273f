// Testbench top for the reorder buffer and the output DMA, structs as plain ports
module tb_rob
  import cbt_pkg::*;
#(
    parameter int unsigned NUM_SRC = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Word entry, and the DMA's window for it when entry_window_en is set
    output logic                         rob_entry_alloc_ready,
    input  logic                         entry_window_en,
    output logic                         dma_entry_window_open,
    input  logic                         entry_rob_alloc_valid,
    output logic [            SEQ_W-1:0] rob_entry_seq,
    output logic [        ROB_IDX_W-1:0] rob_entry_idx,
    input  logic [            TAG_W-1:0] entry_rob_tag,
    input  logic [         CW_IDX_W-1:0] entry_rob_cw_index,
    input  logic [       PROF_IDX_W-1:0] entry_rob_profile,
    input  logic [            SYM_W-1:0] entry_rob_k,
    input  logic [                  6:0] entry_rob_flags,
    input  logic [                  2:0] entry_rob_copies,
    input  logic                         entry_rob_ext_en,
    // Flush
    input  logic                         flush_mark,
    input  logic                         flush_active,
    // Hard result
    input  logic                         hard_rob_valid,
    input  logic [        ROB_IDX_W-1:0] hard_rob_idx,
    input  logic [                  1:0] hard_rob_status,
    input  logic [                  1:0] hard_rob_path,
    input  logic [                  6:0] hard_rob_flags,
    input  logic [            SYM_W-1:0] hard_rob_corrected,
    input  logic [           LIST_W-1:0] hard_rob_list_size,
    input  logic [           PASS_W-1:0] hard_rob_passes,
    input  logic [      ERASE_CNT_W-1:0] hard_rob_erasures,
    input  logic                         hard_rob_erase_limit,
    input  logic [                  1:0] hard_rob_tp_route,
    input  logic [       TP_FOUND_W-1:0] hard_rob_tp_found,
    // Soft result
    input  logic                         soft_rob_valid,
    input  logic [        ROB_IDX_W-1:0] soft_rob_idx,
    input  logic [                  1:0] soft_rob_status,
    input  logic [                  1:0] soft_rob_path,
    input  logic [                  6:0] soft_rob_flags,
    input  logic [            SYM_W-1:0] soft_rob_corrected,
    input  logic [           LIST_W-1:0] soft_rob_list_size,
    input  logic [           PASS_W-1:0] soft_rob_passes,
    input  logic [      ERASE_CNT_W-1:0] soft_rob_erasures,
    input  logic                         soft_rob_erase_limit,
    input  logic [                  1:0] soft_rob_tp_route,
    input  logic [       TP_FOUND_W-1:0] soft_rob_tp_found,
    // Events
    output logic                         word_ok,
    output logic                         word_failed,
    output logic                         word_aborted,
    output logic                         word_poisoned,
    output logic                         irq_record,
    output logic                         irq_failed,
    output logic                         irq_dma_error,
    output logic                         parity_error,
    // What the bench samples every cycle, in one word, word_ok in bit 0
    output logic [ SEQ_W+2*NUM_SRC+11:0] tb_status,
    // Data sources, source s in bits [s*W +: W]
    input  logic [          NUM_SRC-1:0] src_dma_valid,
    output logic [          NUM_SRC-1:0] src_dma_ready,
    input  logic [    NUM_SRC*SYM_W-1:0] src_dma_byte,
    input  logic [          NUM_SRC-1:0] src_dma_last,
    input  logic [    NUM_SRC*SEQ_W-1:0] src_dma_seq,
    input  logic [NUM_SRC*ROB_IDX_W-1:0] src_dma_rob_idx,
    // Extrinsic sources, laid out as the data sources
    input  logic [          NUM_SRC-1:0] src_ext_valid,
    output logic [          NUM_SRC-1:0] src_ext_ready,
    input  logic [NUM_SRC*EXT_SYM_W-1:0] src_ext_data,
    input  logic [          NUM_SRC-1:0] src_ext_last,
    input  logic [    NUM_SRC*SEQ_W-1:0] src_ext_seq,
    input  logic [NUM_SRC*ROB_IDX_W-1:0] src_ext_rob_idx,
    // Registers
    input  logic [       AXI_ADDR_W-1:0] slot_base,
    input  logic [       AXI_ADDR_W-1:0] ring_base,
    input  logic [       AXI_ADDR_W-1:0] ext_base,
    input  logic [                  4:0] ring_log2,
    input  logic [            SEQ_W-1:0] cons_idx,
    output logic [            SEQ_W-1:0] prod_idx,
    output logic                         dma_halted,
    output logic [            SEQ_W-1:0] dma_err_seq,
    input  logic                         flush_restart,
    // AXI4 write channels
    output logic [         AXI_ID_W-1:0] m_axi_awid,
    output logic [       AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                  7:0] m_axi_awlen,
    output logic [                  2:0] m_axi_awsize,
    output logic [                  1:0] m_axi_awburst,
    output logic                         m_axi_awlock,
    output logic [                  3:0] m_axi_awcache,
    output logic [                  2:0] m_axi_awprot,
    output logic [                  3:0] m_axi_awqos,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic [       AXI_DATA_W-1:0] m_axi_wdata,
    output logic [       AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    input  logic [         AXI_ID_W-1:0] m_axi_bid,
    input  logic [                  1:0] m_axi_bresp,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready
);

  word_result_t                                hard_result;
  word_result_t                                soft_result;
  logic         [  NUM_SRC-1:0][    SYM_W-1:0] src_byte;
  logic         [  NUM_SRC-1:0][    SEQ_W-1:0] src_seq;
  logic         [  NUM_SRC-1:0][ROB_IDX_W-1:0] src_rob_idx;
  ext_sym_t     [  NUM_SRC-1:0]                ext_data;
  logic         [  NUM_SRC-1:0][    SEQ_W-1:0] ext_seq;
  logic         [  NUM_SRC-1:0][ROB_IDX_W-1:0] ext_rob_idx;

  // Reorder buffer and DMA link
  logic         [  NUM_SRC-1:0]                dma_rob_enq_valid;
  logic         [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx;
  logic         [  NUM_SRC-1:0]                dma_rob_ext_enq_valid;
  logic         [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx;
  logic                                        dma_rob_resp_valid;
  logic         [ROB_IDX_W-1:0]                dma_rob_resp_idx;
  logic                                        dma_rob_resp_bus_error;
  logic                                        dma_rob_resp_poisoned;
  logic                                        rob_dma_rec_valid;
  logic                                        dma_rob_rec_ready;
  record_t                                     rob_dma_rec;
  logic                                        dma_rob_rec_done;
  logic                                        dma_rob_rewind;
  logic                                        rob_alloc_ready;
  logic                                        entry_alloc_valid;

  assign hard_result = '{
          tp_route: tp_route_e'(hard_rob_tp_route),
          tp_found: hard_rob_tp_found,
          rob_idx: hard_rob_idx,
          ret_slot: '0,
          status: status_e'(hard_rob_status),
          path: path_e'(hard_rob_path),
          flags: hard_rob_flags,
          corrected: hard_rob_corrected,
          list_size: hard_rob_list_size,
          passes: hard_rob_passes,
          erasures: hard_rob_erasures,
          erase_limit: hard_rob_erase_limit
      };

  assign soft_result = '{
          tp_route: tp_route_e'(soft_rob_tp_route),
          tp_found: soft_rob_tp_found,
          rob_idx: soft_rob_idx,
          ret_slot: '0,
          status: status_e'(soft_rob_status),
          path: path_e'(soft_rob_path),
          flags: soft_rob_flags,
          corrected: soft_rob_corrected,
          list_size: soft_rob_list_size,
          passes: soft_rob_passes,
          erasures: soft_rob_erasures,
          erase_limit: soft_rob_erase_limit
      };

  // Word entry takes a sequence number only inside the window
  assign entry_alloc_valid = entry_rob_alloc_valid && (dma_entry_window_open || !entry_window_en);
  assign rob_entry_alloc_ready = rob_alloc_ready && (dma_entry_window_open || !entry_window_en);

  assign src_byte = src_dma_byte;
  assign src_seq = src_dma_seq;
  assign src_rob_idx = src_dma_rob_idx;
  assign ext_data = src_ext_data;
  assign ext_seq = src_ext_seq;
  assign ext_rob_idx = src_ext_rob_idx;

  cbt_rob #(
      .NUM_SRC(NUM_SRC)
  ) u_rob (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rob_entry_alloc_ready (rob_alloc_ready),
      .entry_rob_alloc_valid (entry_alloc_valid),
      .rob_entry_seq         (rob_entry_seq),
      .rob_entry_idx         (rob_entry_idx),
      .entry_rob_tag         (entry_rob_tag),
      .entry_rob_cw_index    (entry_rob_cw_index),
      .entry_rob_profile     (entry_rob_profile),
      .entry_rob_k           (entry_rob_k),
      .entry_rob_flags       (entry_rob_flags),
      .entry_rob_copies      (entry_rob_copies),
      .entry_rob_ext_en      (entry_rob_ext_en),
      .flush_mark            (flush_mark),
      .flush_active          (flush_active),
      .hard_rob_valid        (hard_rob_valid),
      .hard_rob_result       (hard_result),
      .soft_rob_valid        (soft_rob_valid),
      .soft_rob_result       (soft_result),
      .word_ok               (word_ok),
      .word_failed           (word_failed),
      .word_aborted          (word_aborted),
      .word_poisoned         (word_poisoned),
      .irq_record            (irq_record),
      .irq_failed            (irq_failed),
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
      .dma_rob_rewind        (dma_rob_rewind)
  );

  cbt_out_dma #(
      .NUM_SRC(NUM_SRC)
  ) u_dma (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .src_dma_valid         (src_dma_valid),
      .src_dma_ready         (src_dma_ready),
      .src_dma_byte          (src_byte),
      .src_dma_last          (src_dma_last),
      .src_dma_seq           (src_seq),
      .src_dma_rob_idx       (src_rob_idx),
      .src_ext_valid         (src_ext_valid),
      .src_ext_ready         (src_ext_ready),
      .src_ext_data          (ext_data),
      .src_ext_last          (src_ext_last),
      .src_ext_seq           (ext_seq),
      .src_ext_rob_idx       (ext_rob_idx),
      .slot_base             (slot_base),
      .ring_base             (ring_base),
      .ext_base              (ext_base),
      .ring_log2             (ring_log2),
      .cons_idx              (cons_idx),
      .entry_seq             (rob_entry_seq),
      .entry_alloc           (entry_rob_alloc_valid && rob_entry_alloc_ready),
      .entry_window_open     (dma_entry_window_open),
      .prod_idx              (prod_idx),
      .dma_halted            (dma_halted),
      .dma_err_seq           (dma_err_seq),
      .irq_dma_error         (irq_dma_error),
      .parity_error          (parity_error),
      .flush_restart         (flush_restart),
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

  assign tb_status = {prod_idx, dma_halted, m_axi_bready, m_axi_wvalid, m_axi_awvalid,
                      rob_entry_alloc_ready, src_ext_ready, src_dma_ready, parity_error,
                      irq_dma_error, irq_failed, irq_record, word_aborted, word_failed, word_ok};

endmodule
