// Testbench top for the test-pattern decoder with a retention store model
module tb_tp
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    localparam int unsigned REQ_W      = $bits(tp_req_t),
    localparam int unsigned RET_WORDS  = RET_SLOTS << POS_W,
    localparam int unsigned RET_ADDR_W = $clog2(RET_WORDS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush_abort,
    input  logic [           REL_W-1:0] screen_thr,

    // Scheduler side: a random request with the fields the decoder reads
    input  logic                        start_valid,
    output logic                        start_ready,
    input  logic [           REQ_W-1:0] req_fill,
    input  logic [           SYM_W-1:0] prof_poly,
    input  logic [           SYM_W-1:0] prof_fcr,
    input  logic [           POS_W-1:0] prof_n,
    input  logic [           POS_W-1:0] prof_k,
    input  logic                        prof_erase_en,
    input  logic [     ERASE_MAX_W-1:0] prof_erase_max,
    input  logic                        prof_ext_en,
    input  logic [          BETA_W-1:0] prof_beta,
    input  logic [          TP_ETA_W-1:0] prof_tp_eta,
    input  logic [RED_CONSTS*SYM_W-1:0] prof_red,
    input  logic [           SYM_W-1:0] prof_alpha_fcr,
    input  logic [           SYM_W-1:0] prof_alpha_1mfcr,
    input  logic [           SYM_W-1:0] prof_alpha_top,
    input  logic [            NK_W-1:0] prof_nk,
    input  logic [             T_W-1:0] prof_t,
    input  logic [    NK_MAX*SYM_W-1:0] prof_roots,
    input  logic [           SEQ_W-1:0] word_seq,
    input  logic [       ROB_IDX_W-1:0] word_rob_idx,
    input  logic [      RET_SLOT_W-1:0] word_ret_slot,
    input  logic [    NK_MAX*SYM_W-1:0] word_syndromes,
    input  logic [     ERASE_CNT_W-1:0] word_erasures,
    input  logic [                 6:0] word_flags,
    input  logic [        TP_ETA_W-1:0] word_eta,
    input  logic [                 1:0] word_route,
    input  logic [          LIST_W-1:0] word_list_size,
    input  logic [          PASS_W-1:0] word_passes,
    output logic [           REQ_W-1:0] start_req,

    // Junk on the retention data outside a read
    input  logic [       RET_SYM_W-1:0] ret_junk,
    output logic                        ret_read,
    output logic                        ret_error,

    // Output DMA and extrinsic sinks
    output logic                        dma_valid,
    input  logic                        dma_ready,
    output logic [           SYM_W-1:0] dma_byte,
    output logic                        dma_last,
    output logic [           SEQ_W-1:0] dma_seq,
    output logic [       ROB_IDX_W-1:0] dma_rob_idx,
    output logic                        ext_valid,
    input  logic                        ext_ready,
    output logic [       EXT_SYM_W-1:0] ext_data,
    output logic                        ext_last,
    output logic [           SEQ_W-1:0] ext_seq,
    output logic [       ROB_IDX_W-1:0] ext_rob_idx,

    // Done results, field by field
    output logic                        done_valid,
    input  logic                        done_ready,
    output logic [                 1:0] done_tp_route,
    output logic [      TP_FOUND_W-1:0] done_tp_found,
    output logic [       ROB_IDX_W-1:0] done_rob_idx,
    output logic [      RET_SLOT_W-1:0] done_ret_slot,
    output logic [                 1:0] done_status,
    output logic [                 1:0] done_path,
    output logic [                 6:0] done_flags,
    output logic [           SYM_W-1:0] done_corrected,
    output logic [          LIST_W-1:0] done_list_size,
    output logic [          PASS_W-1:0] done_passes,
    output logic [     ERASE_CNT_W-1:0] done_erasures,
    output logic                        done_erase_limit,

    output logic                        word_ok,
    output logic                        word_screened,
    output logic                        word_failed,
    output logic [                 2:0] parity_errors
);

  tp_req_t      req;
  word_result_t result;
  sym_llr_t     ret_data;
  logic         ret_rd_en;
  logic         ret_rd_valid;
  logic [RET_SLOT_W-1:0] ret_rd_slot;
  logic [     POS_W-1:0] ret_rd_addr;
  logic [ RET_ADDR_W-1:0] ret_rd_index;

  // Request from the test's fields over random fill
  always_comb begin
    req                                 = tp_req_t'(req_fill);
    req.esc.ctx.hdr.prof.user.poly      = prof_poly;
    req.esc.ctx.hdr.prof.user.fcr       = prof_fcr;
    req.esc.ctx.hdr.prof.user.n         = prof_n;
    req.esc.ctx.hdr.prof.user.k         = prof_k;
    req.esc.ctx.hdr.prof.user.erase_en  = prof_erase_en;
    req.esc.ctx.hdr.prof.user.erase_max = prof_erase_max;
    req.esc.ctx.hdr.prof.user.ext_en    = prof_ext_en;
    req.esc.ctx.hdr.prof.user.beta      = prof_beta;
    req.esc.ctx.hdr.prof.user.tp_eta    = prof_tp_eta;
    req.esc.ctx.hdr.prof.red            = gf_red_t'(prof_red);
    req.esc.ctx.hdr.prof.alpha_fcr      = prof_alpha_fcr;
    req.esc.ctx.hdr.prof.alpha_1mfcr    = prof_alpha_1mfcr;
    req.esc.ctx.hdr.prof.alpha_top      = prof_alpha_top;
    req.esc.ctx.hdr.prof.nk             = prof_nk;
    req.esc.ctx.hdr.prof.t              = prof_t;
    req.esc.ctx.hdr.prof.roots          = prof_roots;
    req.esc.ctx.seq                     = word_seq;
    req.esc.ctx.rob_idx                 = word_rob_idx;
    req.esc.ctx.ret_slot                = word_ret_slot;
    req.esc.syndromes                   = syndromes_t'(word_syndromes);
    req.esc.erasures                    = word_erasures;
    req.esc.flags                       = rec_flags_t'(word_flags);
    req.eta                             = word_eta;
    req.route                           = tp_route_e'(word_route);
    req.list_size                       = word_list_size;
    req.passes                          = word_passes;
  end

  assign start_req = req;

  // Retention store
  // The test writes ret_mem and ret_fault at slot * 256 + address. A read of
  // an address whose fault count is not 0 returns a parity error and counts
  // it down, so a count of 1 fails the first read only and 2 the first two.
  sym_llr_t ret_mem  [RET_WORDS];
  int       ret_fault[RET_WORDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_rd_valid <= 1'b0;
      ret_error    <= 1'b0;
    end else begin
      ret_rd_valid <= ret_rd_en;
      ret_error    <= ret_rd_en && ret_fault[{ret_rd_slot, ret_rd_addr}] != 0;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_rd_en) begin
      ret_rd_index <= {ret_rd_slot, ret_rd_addr};
      if (ret_fault[{ret_rd_slot, ret_rd_addr}] != 0)
        ret_fault[{ret_rd_slot, ret_rd_addr}] <= ret_fault[{ret_rd_slot, ret_rd_addr}] - 1;
    end
  end

  assign ret_read = ret_rd_valid;
  assign ret_data = ret_rd_valid ? ret_mem[ret_rd_index] : sym_llr_t'(ret_junk);

  // Result on plain ports
  assign done_tp_route    = result.tp_route;
  assign done_tp_found    = result.tp_found;
  assign done_rob_idx     = result.rob_idx;
  assign done_ret_slot    = result.ret_slot;
  assign done_status      = result.status;
  assign done_path        = result.path;
  assign done_flags       = result.flags;
  assign done_corrected   = result.corrected;
  assign done_list_size   = result.list_size;
  assign done_passes      = result.passes;
  assign done_erasures    = result.erasures;
  assign done_erase_limit = result.erase_limit;

  cbt_tp u_tp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_tp_start_valid  (start_valid),
      .tp_sched_start_ready  (start_ready),
      .sched_tp_start_req    (req),
      .tp_ret_rd_en          (ret_rd_en),
      .tp_ret_rd_slot        (ret_rd_slot),
      .tp_ret_rd_addr        (ret_rd_addr),
      .ret_tp_rd_valid       (ret_rd_valid),
      .ret_tp_rd_data        (ret_data),
      .ret_tp_rd_parity_error(ret_error),
      .tp_dma_valid          (dma_valid),
      .tp_dma_ready          (dma_ready),
      .tp_dma_byte           (dma_byte),
      .tp_dma_last           (dma_last),
      .tp_dma_seq            (dma_seq),
      .tp_dma_rob_idx        (dma_rob_idx),
      .tp_ext_valid          (ext_valid),
      .tp_ext_ready          (ext_ready),
      .tp_ext_data           (ext_data),
      .tp_ext_last           (ext_last),
      .tp_ext_seq            (ext_seq),
      .tp_ext_rob_idx        (ext_rob_idx),
      .tp_sched_done_valid   (done_valid),
      .tp_sched_done_ready   (done_ready),
      .tp_sched_done_result  (result),
      .screen_thr            (screen_thr),
      .flush_abort           (flush_abort),
      .word_ok               (word_ok),
      .word_screened         (word_screened),
      .word_failed           (word_failed),
      .parity_errors         (parity_errors)
  );

endmodule
