// Testbench top: the release stage with the collector's lists and the copy as memories
module tb_tp_release
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    localparam int unsigned REQ_W  = $bits(tp_req_t),
    localparam int unsigned WORD_W = $bits(tp_word_t)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             flush_abort,
    input  logic [                REL_W-1:0] screen_thr,

    // Collector offer: a random request and word with the fields the stage reads
    input  logic                             in_valid,
    output logic                             in_ready,
    input  logic [                REQ_W-1:0] in_req_fill,
    input  logic [               WORD_W-1:0] in_word_fill,
    input  logic [                POS_W-1:0] prof_n,
    input  logic [                POS_W-1:0] prof_k,
    input  logic                             prof_ext_en,
    input  logic [               BETA_W-1:0] prof_beta,
    input  logic                             prof_erase_en,
    input  logic [                 NK_W-1:0] prof_nk,
    input  logic [     RED_CONSTS*SYM_W-1:0] prof_red,
    input  logic [         NK_MAX*SYM_W-1:0] prof_roots,
    input  logic [                SEQ_W-1:0] word_seq,
    input  logic [            ROB_IDX_W-1:0] word_rob_idx,
    input  logic [           RET_SLOT_W-1:0] word_ret_slot,
    input  logic [                      6:0] word_flags,
    input  logic [          ERASE_CNT_W-1:0] word_erasures,
    input  logic [                      1:0] word_route,
    input  logic [               LIST_W-1:0] word_list_size,
    input  logic [               PASS_W-1:0] word_passes,
    output logic [                REQ_W-1:0] in_req,
    input  logic [           TP_FOUND_W-1:0] sel_found,
    input  logic [           EXT_CAND_W-1:0] sel_kept,
    input  logic [TP_KEEP*EXT_METRIC_W-1:0] sel_metric,
    input  logic [    TP_KEEP*TP_PAT_W-1:0] sel_pattern,
    input  logic [   TP_KEEP*TP_DIFF_W-1:0] sel_length,
    input  logic                             sel_parity_error,

    // List reads, served from list_mem at cand * TP_DIFF_MAX + addr
    output logic                             list_rd_en,
    output logic [           EXT_CAND_W-1:0] list_rd_cand,
    output logic [            TP_DIFF_W-1:0] list_rd_addr,
    output logic                             list_done,
    input  logic [     POS_W+SYM_W-1:0]      list_junk,

    // Copy reads, served from copy_mem and copy_bad
    output logic                             copy_rd_en,
    output logic [                POS_W-1:0] copy_rd_addr,
    input  logic [            RET_SYM_W-1:0] copy_junk,

    // Streams
    output logic                             dma_valid,
    input  logic                             dma_ready,
    output logic [                SYM_W-1:0] dma_byte,
    output logic                             dma_last,
    output logic [                SEQ_W-1:0] dma_seq,
    output logic [            ROB_IDX_W-1:0] dma_rob_idx,
    output logic                             ext_valid,
    input  logic                             ext_ready,
    output logic [            EXT_SYM_W-1:0] ext_data,
    output logic                             ext_last,
    output logic [                SEQ_W-1:0] ext_seq,
    output logic [            ROB_IDX_W-1:0] ext_rob_idx,

    // Restart and result
    output logic                             restart_valid,
    input  logic                             restart_ready,
    output logic [                REQ_W-1:0] restart_req,
    output logic                             done_valid,
    input  logic                             done_ready,
    output logic [                      1:0] res_tp_route,
    output logic [           TP_FOUND_W-1:0] res_tp_found,
    output logic [            ROB_IDX_W-1:0] res_rob_idx,
    output logic [           RET_SLOT_W-1:0] res_ret_slot,
    output logic [                      1:0] res_status,
    output logic [                      1:0] res_path,
    output logic [                      6:0] res_flags,
    output logic [                SYM_W-1:0] res_corrected,
    output logic [               LIST_W-1:0] res_list_size,
    output logic [               PASS_W-1:0] res_passes,
    output logic [          ERASE_CNT_W-1:0] res_erasures,
    output logic                             res_erase_limit,
    output logic                             word_ok,
    output logic                             word_screened,
    output logic                             word_failed,
    output logic [                      1:0] parity_errors
);

  tp_req_t      req;
  tp_word_t     word;
  tp_select_t   select;
  tp_diff_t     list_data;
  sym_llr_t     copy_data;
  logic         copy_parity_error;
  tp_req_t      restart;
  word_result_t result;
  ext_sym_t     ext_sym;

  always_comb begin
    req                                = tp_req_t'(in_req_fill);
    req.esc.ctx.hdr.prof.user.n        = prof_n;
    req.esc.ctx.hdr.prof.user.k        = prof_k;
    req.esc.ctx.hdr.prof.user.ext_en   = prof_ext_en;
    req.esc.ctx.hdr.prof.user.beta     = prof_beta;
    req.esc.ctx.hdr.prof.user.erase_en = prof_erase_en;
    req.esc.ctx.hdr.prof.nk            = prof_nk;
    req.esc.ctx.hdr.prof.red           = gf_red_t'(prof_red);
    req.esc.ctx.hdr.prof.roots         = prof_roots;
    req.esc.ctx.seq                    = word_seq;
    req.esc.ctx.rob_idx                = word_rob_idx;
    req.esc.ctx.ret_slot               = word_ret_slot;
    req.esc.flags                      = rec_flags_t'(word_flags);
    req.esc.erasures                   = word_erasures;
    req.route                          = tp_route_e'(word_route);
    req.list_size                      = word_list_size;
    req.passes                         = word_passes;
    word                               = tp_word_t'(in_word_fill);
    select.found                       = sel_found;
    select.kept                        = sel_kept;
    select.metric                      = sel_metric;
    select.pattern                     = sel_pattern;
    select.length                      = sel_length;
    select.parity_error                = sel_parity_error;
  end

  assign in_req = req;

  // Lists of the collector's bank. Entries past a list's length and lists
  // past the number kept read as zero, as the collector gives them.
  // The bank keeps the selection of the word taken, whatever the offer shows next.
  logic [POS_W+SYM_W-1:0]      list_mem[TP_KEEP * TP_DIFF_MAX];
  logic [TP_DIFF_W-1:0]        list_length;
  logic [EXT_CAND_W-1:0]       bank_kept_q;
  logic [TP_KEEP*TP_DIFF_W-1:0] bank_length_q;
  tp_diff_t                    list_data_q;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      bank_kept_q   <= sel_kept;
      bank_length_q <= sel_length;
    end
  end

  always_comb begin
    list_length = '0;
    for (int unsigned cand = 0; cand < TP_KEEP; cand++) begin
      if (list_rd_cand == EXT_CAND_W'(cand)) list_length = bank_length_q[cand*TP_DIFF_W+:TP_DIFF_W];
    end
  end

  always_ff @(posedge clk) begin
    if (list_rd_en) begin
      list_data_q <= (list_rd_cand < bank_kept_q && list_rd_addr < list_length)
          ? tp_diff_t'(list_mem[32'(list_rd_cand) * TP_DIFF_MAX + 32'(list_rd_addr)]) : '0;
    end else begin
      list_data_q <= tp_diff_t'(list_junk);
    end
  end

  assign list_data = list_data_q;

  // Copy RAM with its parity marks, junk outside a read's answer
  sym_llr_t             copy_mem[1 << POS_W];
  logic                 copy_bad[1 << POS_W];
  logic                 copy_valid_q;
  logic [POS_W-1:0]     copy_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_valid_q <= 1'b0;
    else        copy_valid_q <= copy_rd_en;
  end

  always_ff @(posedge clk) begin
    if (copy_rd_en) copy_index_q <= copy_rd_addr;
  end

  assign copy_data         = copy_valid_q ? copy_mem[copy_index_q] : sym_llr_t'(copy_junk);
  assign copy_parity_error = copy_valid_q & copy_bad[copy_index_q];

  // Outputs on plain ports
  assign ext_data        = ext_sym;
  assign restart_req     = restart;
  assign res_tp_route    = result.tp_route;
  assign res_tp_found    = result.tp_found;
  assign res_rob_idx     = result.rob_idx;
  assign res_ret_slot    = result.ret_slot;
  assign res_status      = result.status;
  assign res_path        = result.path;
  assign res_flags       = result.flags;
  assign res_corrected   = result.corrected;
  assign res_list_size   = result.list_size;
  assign res_passes      = result.passes;
  assign res_erasures    = result.erasures;
  assign res_erase_limit = result.erase_limit;

  cbt_tp_release u_release (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .clear                       (clear),
      .flush_abort                 (flush_abort),
      .screen_thr                  (screen_thr),
      .collect_release_valid       (in_valid),
      .collect_release_ready       (in_ready),
      .collect_release_req         (req),
      .collect_release_word        (word),
      .collect_release_select      (select),
      .release_collect_rd_en       (list_rd_en),
      .release_collect_rd_cand     (list_rd_cand),
      .release_collect_rd_addr     (list_rd_addr),
      .collect_release_rd_data     (list_data),
      .release_collect_done        (list_done),
      .release_copy_rd_en          (copy_rd_en),
      .release_copy_rd_addr        (copy_rd_addr),
      .copy_release_rd_data        (copy_data),
      .copy_release_rd_parity_error(copy_parity_error),
      .release_dma_valid           (dma_valid),
      .release_dma_ready           (dma_ready),
      .release_dma_byte            (dma_byte),
      .release_dma_last            (dma_last),
      .release_dma_seq             (dma_seq),
      .release_dma_rob_idx         (dma_rob_idx),
      .release_ext_valid           (ext_valid),
      .release_ext_ready           (ext_ready),
      .release_ext_data            (ext_sym),
      .release_ext_last            (ext_last),
      .release_ext_seq             (ext_seq),
      .release_ext_rob_idx         (ext_rob_idx),
      .release_restart_valid       (restart_valid),
      .release_restart_ready       (restart_ready),
      .release_restart_req         (restart),
      .release_done_valid          (done_valid),
      .release_done_ready          (done_ready),
      .release_done_result         (result),
      .word_ok                     (word_ok),
      .word_screened               (word_screened),
      .word_failed                 (word_failed),
      .parity_errors               (parity_errors)
  );

endmodule
