// Testbench top for the soft engine. A register file with one-cycle reads
// stands in for the retention store; a planted fault flags parity on the next
// reads of one address. The request is built from plain ports.
module tb_engine
  import cbt_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Retention store writes and fault
    input  logic                            tb_ret_wr_en,
    input  logic [          RET_SLOT_W-1:0] tb_ret_wr_slot,
    input  logic [               POS_W-1:0] tb_ret_wr_addr,
    input  logic [           RET_SYM_W-1:0] tb_ret_wr_data,
    input  logic                            tb_fault_en,
    input  logic [               POS_W-1:0] tb_fault_addr,
    input  logic [                     3:0] tb_fault_count,
    // Request
    input  logic                            start_valid,
    output logic                            start_ready,
    input  logic [               SYM_W-1:0] req_poly,
    input  logic [               SYM_W-1:0] req_fcr,
    input  logic [               POS_W-1:0] req_n,
    input  logic [               POS_W-1:0] req_k,
    input  logic [            BUDGET_W-1:0] req_budget,
    input  logic [              LIST_W-1:0] req_max_list,
    input  logic                            req_stop_rule,
    input  logic                            req_erase_en,
    input  logic [         ERASE_CNT_W-1:0] req_erasures,
    input  logic                            req_ext_en,
    input  logic [              BETA_W-1:0] req_beta,
    input  logic [            NK_MAX*8-1:0] req_roots,
    input  logic [            NK_MAX*8-1:0] req_syndromes,
    input  logic [          RET_SLOT_W-1:0] req_ret_slot,
    input  logic [               SEQ_W-1:0] req_seq,
    input  logic [           ROB_IDX_W-1:0] req_rob_idx,
    input  logic [                     6:0] req_flags,
    input  logic                            tb_abort,
    output logic                            pass_start,
    // Output
    output logic                            dma_valid,
    input  logic                            dma_ready,
    output logic [               SYM_W-1:0] dma_byte,
    output logic                            dma_last,
    output logic [               SEQ_W-1:0] dma_seq,
    output logic [           ROB_IDX_W-1:0] dma_rob_idx,
    output logic                            ext_valid,
    input  logic                            ext_ready,
    output logic [           EXT_SYM_W-1:0] ext_data,
    output logic                            ext_last,
    output logic [               SEQ_W-1:0] ext_seq,
    output logic [           ROB_IDX_W-1:0] ext_rob_idx,
    output logic                            release_fire,
    output logic                            release_last,
    output logic                            done_valid,
    input  logic                            done_ready,
    output logic [$bits(word_result_t)-1:0] done_result,
    output logic [     ENGINE_PARITY_W-1:0] parity_errors,
    // hand-over
    output logic                            ask_valid,
    output logic [$bits(word_result_t)-1:0] ask_result,
    input  logic                            ask_done,
    input  logic                            ask_taken,
    output logic [                     6:0] word_req_flags,
    output logic [           ROB_IDX_W-1:0] word_req_rob_idx,
    // Any output event the bench samples
    output logic                            tb_watch
);

  esc_req_t                      req;
  word_result_t                  result;
  word_result_t                  engine_ask_result;
  esc_req_t                      word_req;
  logic                          ret_rd_en;
  logic         [RET_SLOT_W-1:0] ret_rd_slot;
  logic         [     POS_W-1:0] ret_rd_addr;
  logic                          ret_rd_valid;
  sym_llr_t                      ret_rd_data;
  logic                          ret_rd_parity_error;
  sym_llr_t                      ret_q               [RET_SLOTS][N_MAX+1];
  logic         [     POS_W-1:0] fault_addr_q;
  logic         [           3:0] fault_count_q;

  always_comb begin
    req                             = '0;
    req.ctx.hdr.prof.user.poly      = req_poly;
    req.ctx.hdr.prof.user.fcr       = req_fcr;
    req.ctx.hdr.prof.user.n         = req_n;
    req.ctx.hdr.prof.user.k         = req_k;
    req.ctx.hdr.prof.user.budget    = req_budget;
    req.ctx.hdr.prof.user.max_list  = req_max_list;
    req.ctx.hdr.prof.user.stop_rule = req_stop_rule;
    req.ctx.hdr.prof.user.ext_en    = req_ext_en;
    req.ctx.hdr.prof.user.beta      = req_beta;
    req.ctx.hdr.prof.user.erase_en  = req_erase_en;
    req.ctx.hdr.prof.red            = cbt_gf_pkg::gf_red_from_poly(req_poly);
    req.ctx.hdr.prof.nk             = NK_W'(req_n - req_k);
    req.ctx.hdr.prof.t              = T_W'((req_n - req_k) >> 1);
    req.ctx.hdr.prof.roots          = req_roots;
    req.ctx.seq                     = req_seq;
    req.ctx.rob_idx                 = req_rob_idx;
    req.ctx.ret_slot                = req_ret_slot;
    req.syndromes                   = req_syndromes;
    req.flags                       = rec_flags_t'(req_flags);
    req.erasures                    = req_erasures;
  end

  always_ff @(posedge clk) begin
    if (tb_ret_wr_en) begin
      ret_q[tb_ret_wr_slot][tb_ret_wr_addr] <= sym_llr_t'(tb_ret_wr_data);
    end
    if (ret_rd_en) begin
      ret_rd_data <= ret_q[ret_rd_slot][ret_rd_addr];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_rd_valid        <= 1'b0;
      ret_rd_parity_error <= 1'b0;
      fault_count_q       <= '0;
      fault_addr_q        <= '0;
    end else begin
      ret_rd_valid        <= ret_rd_en;
      ret_rd_parity_error <= ret_rd_en && fault_count_q != '0 && ret_rd_addr == fault_addr_q;
      if (tb_fault_en) begin
        fault_addr_q  <= tb_fault_addr;
        fault_count_q <= tb_fault_count;
      end else if (ret_rd_en && fault_count_q != '0 && ret_rd_addr == fault_addr_q) begin
        fault_count_q <= fault_count_q - 1'b1;
      end
    end
  end

  cbt_soft_engine u_engine (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_engine_start_valid  (start_valid),
      .sched_engine_start_ready  (start_ready),
      .sched_engine_start_req    (req),
      .sched_engine_abort        (tb_abort),
      .engine_sched_pass_start   (pass_start),
      .engine_ret_rd_en          (ret_rd_en),
      .engine_ret_rd_slot        (ret_rd_slot),
      .engine_ret_rd_addr        (ret_rd_addr),
      .ret_engine_rd_valid       (ret_rd_valid),
      .ret_engine_rd_data        (ret_rd_data),
      .ret_engine_rd_parity_error(ret_rd_parity_error),
      .engine_dma_valid          (dma_valid),
      .engine_dma_ready          (dma_ready),
      .engine_dma_byte           (dma_byte),
      .engine_dma_last           (dma_last),
      .engine_dma_seq            (dma_seq),
      .engine_dma_rob_idx        (dma_rob_idx),
      .engine_ext_valid          (ext_valid),
      .engine_ext_ready          (ext_ready),
      .engine_ext_data           (ext_data),
      .engine_ext_last           (ext_last),
      .engine_ext_seq            (ext_seq),
      .engine_ext_rob_idx        (ext_rob_idx),
      .engine_sched_release_fire (release_fire),
      .engine_sched_release_last (release_last),
      .engine_sched_done_valid   (done_valid),
      .engine_sched_done_ready   (done_ready),
      .engine_sched_done_result  (result),
      .engine_sched_ask_valid    (ask_valid),
      .engine_sched_ask_result   (engine_ask_result),
      .engine_sched_word_req     (word_req),
      .sched_engine_ask_done     (ask_done),
      .sched_engine_ask_taken    (ask_taken),
      .parity_errors             (parity_errors)
  );

  assign done_result = result;
  assign ask_result = engine_ask_result;
  assign word_req_flags = word_req.flags;
  assign word_req_rob_idx = word_req.ctx.rob_idx;

  // The bench sleeps through the quiet cycles of a pass until this rises
  assign tb_watch = dma_valid || ext_valid || done_valid || ask_valid || release_fire || release_last ||
                    pass_start || u_engine.pass_result_accept;

endmodule
