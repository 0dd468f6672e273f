// Testbench top: cbt_tp with a retention store model and flat result fields
module tb_tp_smoke
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    localparam int unsigned REQ_W  = $bits(tp_req_t),
    localparam int unsigned ADDR_W = RET_SLOT_W + POS_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush_abort,
    input  logic [           REL_W-1:0] screen_thr,

    // Scheduler side: random fill under the fields the fallback reads
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic [           REQ_W-1:0] in_req_fill,
    input  logic [           SYM_W-1:0] prof_poly,
    input  logic [           SYM_W-1:0] prof_fcr,
    input  logic [           POS_W-1:0] prof_n,
    input  logic [           POS_W-1:0] prof_k,
    input  logic                        prof_erase_en,
    input  logic [     ERASE_MAX_W-1:0] prof_erase_max,
    input  logic                        prof_ext_en,
    input  logic [          BETA_W-1:0] prof_beta,
    input  logic [RED_CONSTS*SYM_W-1:0] prof_red,
    input  logic [           SYM_W-1:0] prof_alpha_fcr,
    input  logic [           SYM_W-1:0] prof_alpha_1mfcr,
    input  logic [           SYM_W-1:0] prof_alpha_top,
    input  logic [            NK_W-1:0] prof_nk,
    input  logic [             T_W-1:0] prof_t,
    input  logic [    NK_MAX*SYM_W-1:0] prof_roots,
    input  logic [      RET_SLOT_W-1:0] word_ret_slot,
    input  logic [    NK_MAX*SYM_W-1:0] word_syndromes,
    input  logic [     ERASE_CNT_W-1:0] word_erasures,
    input  logic [        TP_ETA_W-1:0] word_eta,
    input  logic [                 1:0] word_route,
    input  logic [       ROB_IDX_W-1:0] word_rob_idx,
    input  logic [           SEQ_W-1:0] word_seq,
    input  logic [                 6:0] word_flags,
    input  logic [          LIST_W-1:0] word_list_size,
    input  logic [          PASS_W-1:0] word_passes,

    // Output DMA sinks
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

    // Results
    output logic                        done_valid,
    input  logic                        done_ready,
    output logic [                 1:0] res_status,
    output logic [                 1:0] res_path,
    output logic [                 1:0] res_route,
    output logic [      TP_FOUND_W-1:0] res_found,
    output logic [       ROB_IDX_W-1:0] res_rob_idx,
    output logic [      RET_SLOT_W-1:0] res_ret_slot,
    output logic [                 6:0] res_flags,
    output logic [           SYM_W-1:0] res_corrected,
    output logic [          LIST_W-1:0] res_list_size,
    output logic [          PASS_W-1:0] res_passes,
    output logic [     ERASE_CNT_W-1:0] res_erasures,
    output logic                        res_erase_limit,
    output logic                        word_ok,
    output logic                        word_screened,
    output logic                        word_failed,
    output logic [                 2:0] parity_errors,

    // Inside the fallback, for the timing log
    output logic                        take,
    output logic                        offer,
    output logic                        handoff,
    output logic                        stage_clear,
    output logic                        restart_valid,
    output logic                        restart_ready
);

  tp_req_t       req;
  word_result_t  result;
  sym_llr_t      ret_data;
  ext_sym_t      ext_sym;
  logic          ret_rd_en;
  logic          ret_rd_valid;
  logic          ret_rd_parity_error;
  logic [RET_SLOT_W-1:0] ret_rd_slot;
  logic [     POS_W-1:0] ret_rd_addr;

  always_comb begin
    req                                 = tp_req_t'(in_req_fill);
    req.esc.ctx.hdr.prof.user.poly      = prof_poly;
    req.esc.ctx.hdr.prof.user.fcr       = prof_fcr;
    req.esc.ctx.hdr.prof.user.n         = prof_n;
    req.esc.ctx.hdr.prof.user.k         = prof_k;
    req.esc.ctx.hdr.prof.user.erase_en  = prof_erase_en;
    req.esc.ctx.hdr.prof.user.erase_max = prof_erase_max;
    req.esc.ctx.hdr.prof.user.ext_en    = prof_ext_en;
    req.esc.ctx.hdr.prof.user.beta      = prof_beta;
    req.esc.ctx.hdr.prof.user.tp_eta    = word_eta;
    req.esc.ctx.hdr.prof.red            = gf_red_t'(prof_red);
    req.esc.ctx.hdr.prof.alpha_fcr      = prof_alpha_fcr;
    req.esc.ctx.hdr.prof.alpha_1mfcr    = prof_alpha_1mfcr;
    req.esc.ctx.hdr.prof.alpha_top      = prof_alpha_top;
    req.esc.ctx.hdr.prof.nk             = prof_nk;
    req.esc.ctx.hdr.prof.t              = prof_t;
    req.esc.ctx.hdr.prof.roots          = prof_roots;
    req.esc.ctx.ret_slot                = word_ret_slot;
    req.esc.ctx.rob_idx                 = word_rob_idx;
    req.esc.ctx.seq                     = word_seq;
    req.esc.syndromes                   = syndromes_t'(word_syndromes);
    req.esc.erasures                    = word_erasures;
    req.esc.flags                       = rec_flags_t'(word_flags);
    req.eta                             = word_eta;
    req.route                           = tp_route_e'(word_route);
    req.list_size                       = word_list_size;
    req.passes                          = word_passes;
  end

  // Retention store
  // The test writes ret_mem and ret_bad at slot * 256 + address; ret_bad
  // answers that read with a parity error.
  sym_llr_t          ret_mem[RET_SLOTS << POS_W];
  logic              ret_bad[RET_SLOTS << POS_W];
  logic [ADDR_W-1:0] ret_rd_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ret_rd_valid <= 1'b0;
    else        ret_rd_valid <= ret_rd_en;
  end

  always_ff @(posedge clk) begin
    if (ret_rd_en) ret_rd_index <= {ret_rd_slot, ret_rd_addr};
  end

  assign ret_data            = ret_rd_valid ? ret_mem[ret_rd_index] : '0;
  assign ret_rd_parity_error = ret_rd_valid & ret_bad[ret_rd_index];

  // Flat result fields
  assign res_status      = result.status;
  assign res_path        = result.path;
  assign res_route       = result.tp_route;
  assign res_found       = result.tp_found;
  assign res_rob_idx     = result.rob_idx;
  assign res_ret_slot    = result.ret_slot;
  assign res_flags       = result.flags;
  assign res_corrected   = result.corrected;
  assign res_list_size   = result.list_size;
  assign res_passes      = result.passes;
  assign res_erasures    = result.erasures;
  assign res_erase_limit = result.erase_limit;
  assign ext_data        = ext_sym;

  assign take        = u_tp.take;
  assign offer       = u_tp.collect_release_valid;
  assign handoff     = u_tp.release_take;
  assign stage_clear = u_tp.clear_q;
  assign restart_valid = u_tp.release_restart_valid;
  assign restart_ready = u_tp.release_restart_ready;

  cbt_tp u_tp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush_abort           (flush_abort),
      .screen_thr            (screen_thr),
      .sched_tp_start_valid  (in_valid),
      .tp_sched_start_ready  (in_ready),
      .sched_tp_start_req    (req),
      .tp_ret_rd_en          (ret_rd_en),
      .tp_ret_rd_slot        (ret_rd_slot),
      .tp_ret_rd_addr        (ret_rd_addr),
      .ret_tp_rd_valid       (ret_rd_valid),
      .ret_tp_rd_data        (ret_data),
      .ret_tp_rd_parity_error(ret_rd_parity_error),
      .tp_dma_valid          (dma_valid),
      .tp_dma_ready          (dma_ready),
      .tp_dma_byte           (dma_byte),
      .tp_dma_last           (dma_last),
      .tp_dma_seq            (dma_seq),
      .tp_dma_rob_idx        (dma_rob_idx),
      .tp_ext_valid          (ext_valid),
      .tp_ext_ready          (ext_ready),
      .tp_ext_data           (ext_sym),
      .tp_ext_last           (ext_last),
      .tp_ext_seq            (ext_seq),
      .tp_ext_rob_idx        (ext_rob_idx),
      .tp_sched_done_valid   (done_valid),
      .tp_sched_done_ready   (done_ready),
      .tp_sched_done_result  (result),
      .word_ok               (word_ok),
      .word_screened         (word_screened),
      .word_failed           (word_failed),
      .parity_errors         (parity_errors)
  );

endmodule
