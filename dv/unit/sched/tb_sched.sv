// Testbench top for the escalation scheduler. The structs travel as flat
// vectors, and a few request fields are decoded here so the test can check
// its own bit layout against the package. The scheduler's reset is held
// until the test's reset has been seen at a clock edge, so a simulator that
// starts with a random clock and reset shows the checker no random state.
module tb_sched
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter  int unsigned ENGINES     = 2,
    parameter  int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned REQ_W       = $bits(esc_req_t),
    localparam int unsigned RESULT_W    = $bits(word_result_t),
    localparam int unsigned TP_REQ_W    = $bits(tp_req_t)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [                  23:0] watchdog,
    input  logic                          esc_valid,
    output logic                          esc_ready,
    input  logic [             REQ_W-1:0] esc_req,
    output logic [           ENGINES-1:0] start_valid,
    input  logic [           ENGINES-1:0] start_ready,
    output logic [     ENGINES*REQ_W-1:0] start_req,
    output logic [           ENGINES-1:0] engine_abort,
    input  logic [           ENGINES-1:0] pass_start,
    input  logic [           ENGINES-1:0] dma_fire,
    input  logic [           ENGINES-1:0] dma_last,
    input  logic                          flush_abort,
    input  logic [           ENGINES-1:0] done_valid,
    output logic [           ENGINES-1:0] done_ready,
    input  logic [  ENGINES*RESULT_W-1:0] done_result,
    output logic                          rob_valid,
    output logic [          RESULT_W-1:0] rob_result,
    output logic                          ret_free_valid,
    output logic [        RET_SLOT_W-1:0] ret_free_slot,
    output logic                          word_escalated,
    output logic                          word_timeout,
    // engine hand-over
    input  logic [           ENGINES-1:0] ask_valid,
    input  logic [  ENGINES*RESULT_W-1:0] ask_result,
    input  logic [     ENGINES*REQ_W-1:0] word_req,
    output logic [           ENGINES-1:0] ask_done,
    output logic [           ENGINES-1:0] ask_taken,
    // fallback
    output logic                          tp_start_valid,
    input  logic                          tp_start_ready,
    output logic [          TP_REQ_W-1:0] tp_start_req,
    input  logic                          tp_done_valid,
    output logic                          tp_done_ready,
    input  logic [          RESULT_W-1:0] tp_done_result,
    output logic                          tp_taken,
    output logic                          tp_turned_away,
    output logic [                  15:0] layout_tp_req_bits,
    // layout checks
    output logic [                  15:0] layout_req_bits,
    output logic [                  15:0] layout_result_bits,
    output logic [         ROB_IDX_W-1:0] layout_rob_idx,
    output logic [        RET_SLOT_W-1:0] layout_ret_slot,
    output logic [$bits(rec_flags_t)-1:0] layout_flags,
    output logic                          layout_overload,
    output logic [        PROF_IDX_W-1:0] layout_profile,
    output logic [       ERASE_CNT_W-1:0] layout_erasures
);

  esc_req_t                   req;
  esc_req_t     [ENGINES-1:0] engine_req;
  word_result_t [ENGINES-1:0] engine_result;
  word_result_t               result;
  word_result_t [ENGINES-1:0] engine_ask_result;
  esc_req_t     [ENGINES-1:0] engine_word_req;
  tp_req_t                    tp_req;
  logic                       reset_seen_q;
  logic                       dut_rst_n;

  initial reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  assign dut_rst_n          = rst_n && reset_seen_q;

  assign req                = esc_req_t'(esc_req);
  assign start_req          = engine_req;
  assign engine_result      = done_result;
  assign rob_result         = result;
  assign engine_ask_result  = ask_result;
  assign engine_word_req    = word_req;
  assign tp_start_req       = tp_req;
  assign layout_tp_req_bits = 16'(TP_REQ_W);

  assign layout_req_bits    = 16'(REQ_W);
  assign layout_result_bits = 16'(RESULT_W);
  assign layout_rob_idx     = req.ctx.rob_idx;
  assign layout_ret_slot    = req.ctx.ret_slot;
  assign layout_flags       = req.flags;
  assign layout_overload    = req.ctx.hdr.prof.user.overload;
  assign layout_profile     = req.ctx.hdr.prof.index;
  assign layout_erasures    = req.erasures;

  cbt_esc_sched #(
      .ENGINES    (ENGINES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (dut_rst_n),
      .watchdog                (watchdog),
      .correct_esc_valid       (esc_valid),
      .correct_esc_ready       (esc_ready),
      .correct_esc_req         (req),
      .sched_engine_start_valid(start_valid),
      .sched_engine_start_ready(start_ready),
      .sched_engine_start_req  (engine_req),
      .sched_engine_abort      (engine_abort),
      .engine_sched_pass_start (pass_start),
      .engine_sched_dma_fire   (dma_fire),
      .engine_sched_dma_last   (dma_last),
      .engine_sched_done_valid (done_valid),
      .engine_sched_done_ready (done_ready),
      .engine_sched_done_result(engine_result),
      .engine_sched_ask_valid  (ask_valid),
      .engine_sched_ask_result (engine_ask_result),
      .engine_sched_word_req   (engine_word_req),
      .sched_engine_ask_done   (ask_done),
      .sched_engine_ask_taken  (ask_taken),
      .sched_tp_start_valid    (tp_start_valid),
      .tp_sched_start_ready    (tp_start_ready),
      .sched_tp_start_req      (tp_req),
      .tp_sched_done_valid     (tp_done_valid),
      .tp_sched_done_ready     (tp_done_ready),
      .tp_sched_done_result    (word_result_t'(tp_done_result)),
      .soft_rob_valid          (rob_valid),
      .soft_rob_result         (result),
      .sched_ret_free_valid    (ret_free_valid),
      .sched_ret_free_slot     (ret_free_slot),
      .flush_abort             (flush_abort),
      .word_escalated          (word_escalated),
      .word_timeout            (word_timeout),
      .tp_taken                (tp_taken),
      .tp_turned_away          (tp_turned_away)
  );

endmodule
