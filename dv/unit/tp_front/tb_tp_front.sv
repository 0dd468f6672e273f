// Testbench top: cbt_tp_load feeding cbt_tp_delta, with a retention slot and copy RAM
module tb_tp_front
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    localparam int unsigned REQ_W   = $bits(tp_req_t),
    localparam int unsigned TEST_W  = TP_ETA_MAX * SYM_W,
    localparam int unsigned INDEX_W = TP_ETA_MAX * POS_W,
    localparam int unsigned POINT_W = ERASE_POINTS * SYM_W,
    localparam int unsigned DELTA_W = $bits(tp_deltas_t),
    localparam int unsigned ADDR_W  = RET_SLOT_W + POS_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,

    // Scheduler side: a random request with the fields the units read
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic [           REQ_W-1:0] in_req_fill,
    input  logic [           SYM_W-1:0] prof_poly,
    input  logic [           SYM_W-1:0] prof_fcr,
    input  logic [           POS_W-1:0] prof_n,
    input  logic [           POS_W-1:0] prof_k,
    input  logic                        prof_erase_en,
    input  logic [     ERASE_MAX_W-1:0] prof_erase_max,
    input  logic [RED_CONSTS*SYM_W-1:0] prof_red,
    input  logic [           SYM_W-1:0] prof_alpha_fcr,
    input  logic [           SYM_W-1:0] prof_alpha_1mfcr,
    input  logic [           SYM_W-1:0] prof_alpha_top,
    input  logic [            NK_W-1:0] prof_nk,
    input  logic [             T_W-1:0] prof_t,
    input  logic [    NK_MAX*SYM_W-1:0] prof_roots,
    input  logic [      RET_SLOT_W-1:0] word_ret_slot,
    input  logic [        TP_ETA_W-1:0] word_eta,
    output logic [           REQ_W-1:0] in_req,

    // Retention slot: reads as the load issues them, and what comes back
    input  logic [       RET_SYM_W-1:0] ret_junk,
    output logic                        ret_rd_en,
    output logic [      RET_SLOT_W-1:0] ret_rd_slot,
    output logic [           POS_W-1:0] ret_rd_addr,
    output logic                        ret_rd_valid,
    output logic [       RET_SYM_W-1:0] ret_rd_data,
    output logic                        ret_rd_parity_error,

    // Copy RAM: the load's writes and a read port for the test
    output logic                        copy_wr_en,
    output logic [           POS_W-1:0] copy_wr_addr,
    output logic [       RET_SYM_W-1:0] copy_wr_data,
    input  logic [           POS_W-1:0] copy_rd_addr,
    output logic [       RET_SYM_W-1:0] copy_rd_data,

    // Load to deltas
    output logic                        mid_valid,
    output logic                        mid_ready,
    output logic [           REQ_W-1:0] mid_req,
    output logic [        TP_ETA_W-1:0] mid_eta,
    output logic [         INDEX_W-1:0] mid_test_index,
    output logic [          TEST_W-1:0] mid_test_flip,
    output logic [          TEST_W-1:0] mid_test_point,
    output logic [          TEST_W-1:0] mid_test_hard,
    output logic [     ERASE_CNT_W-1:0] mid_erase_count,
    output logic [         POINT_W-1:0] mid_erase_points,
    output logic                        mid_parity_error,

    // Deltas to the pattern stage
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [           REQ_W-1:0] out_req,
    output logic [        TP_ETA_W-1:0] out_eta,
    output logic [         INDEX_W-1:0] out_test_index,
    output logic [          TEST_W-1:0] out_test_flip,
    output logic [          TEST_W-1:0] out_test_point,
    output logic [          TEST_W-1:0] out_test_hard,
    output logic [     ERASE_CNT_W-1:0] out_erase_count,
    output logic [         POINT_W-1:0] out_erase_points,
    output logic [         DELTA_W-1:0] out_deltas,
    output logic                        out_parity_error
);

  tp_req_t    req;
  tp_req_t    load_req;
  tp_req_t    delta_req;
  tp_word_t   load_word;
  tp_word_t   delta_word;
  tp_deltas_t deltas;
  sym_llr_t   rd_data;
  sym_llr_t   wr_data;

  // Random request with the fields the units read
  always_comb begin
    req                              = tp_req_t'(in_req_fill);
    req.esc.ctx.hdr.prof.user.poly   = prof_poly;
    req.esc.ctx.hdr.prof.user.fcr    = prof_fcr;
    req.esc.ctx.hdr.prof.user.n      = prof_n;
    req.esc.ctx.hdr.prof.user.k      = prof_k;
    req.esc.ctx.hdr.prof.user.erase_en  = prof_erase_en;
    req.esc.ctx.hdr.prof.user.erase_max = prof_erase_max;
    req.esc.ctx.hdr.prof.red         = gf_red_t'(prof_red);
    req.esc.ctx.hdr.prof.alpha_fcr   = prof_alpha_fcr;
    req.esc.ctx.hdr.prof.alpha_1mfcr = prof_alpha_1mfcr;
    req.esc.ctx.hdr.prof.alpha_top   = prof_alpha_top;
    req.esc.ctx.hdr.prof.nk          = prof_nk;
    req.esc.ctx.hdr.prof.t           = prof_t;
    req.esc.ctx.hdr.prof.roots       = prof_roots;
    req.esc.ctx.ret_slot             = word_ret_slot;
    req.eta                          = word_eta;
  end

  assign in_req = req;

  // Retention slot
  // The test writes ret_mem and ret_bad directly, at index slot * 256 + address.
  // Data outside a read cycle is the test's junk, so a stray use shows.
  sym_llr_t ret_mem[RET_SLOTS << POS_W];
  logic     ret_bad[RET_SLOTS << POS_W];
  logic [ADDR_W-1:0] ret_rd_index;
  sym_llr_t ret_rd_word;
  logic     ret_rd_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ret_rd_valid <= 1'b0;
    else        ret_rd_valid <= ret_rd_en;
  end

  always_ff @(posedge clk) begin
    if (ret_rd_en) ret_rd_index <= {ret_rd_slot, ret_rd_addr};
  end

  assign ret_rd_word         = ret_mem[ret_rd_index];
  assign ret_rd_bad          = ret_bad[ret_rd_index];
  assign rd_data             = ret_rd_valid ? ret_rd_word : sym_llr_t'(ret_junk);
  assign ret_rd_data         = rd_data;
  assign ret_rd_parity_error = ret_rd_valid & ret_rd_bad;

  // Copy RAM
  sym_llr_t copy_mem[1 << POS_W];

  always_ff @(posedge clk) begin
    if (copy_wr_en) copy_mem[copy_wr_addr] <= wr_data;
  end

  assign copy_wr_data = wr_data;
  assign copy_rd_data = copy_mem[copy_rd_addr];

  // Word fields on plain ports
  always_comb begin
    mid_eta = load_word.eta;
    out_eta = delta_word.eta;
    for (int i = 0; i < TP_ETA_MAX; i++) begin
      mid_test_index[i*POS_W+:POS_W] = load_word.test[i].index;
      mid_test_flip[i*SYM_W+:SYM_W]  = load_word.test[i].flip;
      mid_test_point[i*SYM_W+:SYM_W] = load_word.test[i].point;
      mid_test_hard[i*SYM_W+:SYM_W]  = load_word.test[i].hard;
      out_test_index[i*POS_W+:POS_W] = delta_word.test[i].index;
      out_test_flip[i*SYM_W+:SYM_W]  = delta_word.test[i].flip;
      out_test_point[i*SYM_W+:SYM_W] = delta_word.test[i].point;
      out_test_hard[i*SYM_W+:SYM_W]  = delta_word.test[i].hard;
    end
  end

  assign mid_erase_count  = load_word.erasures.count;
  assign mid_erase_points = load_word.erasures.point;
  assign out_erase_count  = delta_word.erasures.count;
  assign out_erase_points = delta_word.erasures.point;
  assign mid_req          = load_req;
  assign out_req          = delta_req;
  assign out_deltas       = deltas;

  cbt_tp_load u_load (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .clear                     (clear),
      .sched_load_valid          (in_valid),
      .sched_load_ready          (in_ready),
      .sched_load_req            (req),
      .load_ret_rd_en            (ret_rd_en),
      .load_ret_rd_slot          (ret_rd_slot),
      .load_ret_rd_addr          (ret_rd_addr),
      .ret_load_rd_valid         (ret_rd_valid),
      .ret_load_rd_data          (rd_data),
      .ret_load_rd_parity_error  (ret_rd_parity_error),
      .load_copy_wr_en           (copy_wr_en),
      .load_copy_wr_addr         (copy_wr_addr),
      .load_copy_wr_data         (wr_data),
      .load_patterns_valid       (mid_valid),
      .load_patterns_ready       (mid_ready),
      .load_patterns_req         (load_req),
      .load_patterns_word        (load_word),
      .load_patterns_parity_error(mid_parity_error)
  );

  cbt_tp_delta u_delta (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (clear),
      .load_delta_valid     (mid_valid),
      .load_delta_ready     (mid_ready),
      .load_delta_req       (load_req),
      .load_delta_word      (load_word),
      .load_delta_parity_error(mid_parity_error),
      .delta_patterns_valid (out_valid),
      .delta_patterns_ready (out_ready),
      .delta_patterns_req   (delta_req),
      .delta_patterns_word  (delta_word),
      .delta_patterns_deltas(deltas),
      .delta_patterns_parity_error(out_parity_error)
  );

endmodule
