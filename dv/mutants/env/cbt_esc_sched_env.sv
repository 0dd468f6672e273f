// Escalation scheduler at the block's parameters with its data outputs masked
// by their valids, for equivalence runs of the mutants
module cbt_esc_sched_env
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter int unsigned ENGINES = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] watchdog,

    input  logic     correct_esc_valid,
    output logic     correct_esc_ready,
    input  esc_req_t correct_esc_req,

    output logic         [ENGINES-1:0] sched_engine_start_valid,
    input  logic         [ENGINES-1:0] sched_engine_start_ready,
    output esc_req_t     [ENGINES-1:0] sched_engine_start_req,
    output logic         [ENGINES-1:0] sched_engine_abort,
    input  logic         [ENGINES-1:0] engine_sched_pass_start,
    input  logic         [ENGINES-1:0] engine_sched_dma_fire,
    input  logic         [ENGINES-1:0] engine_sched_dma_last,
    input  logic         [ENGINES-1:0] engine_sched_done_valid,
    output logic         [ENGINES-1:0] engine_sched_done_ready,
    input  word_result_t [ENGINES-1:0] engine_sched_done_result,

    input  logic         [ENGINES-1:0] engine_sched_ask_valid,
    input  word_result_t [ENGINES-1:0] engine_sched_ask_result,
    input  esc_req_t     [ENGINES-1:0] engine_sched_word_req,
    output logic         [ENGINES-1:0] sched_engine_ask_done,
    output logic         [ENGINES-1:0] sched_engine_ask_taken,

    output logic         sched_tp_start_valid,
    input  logic         tp_sched_start_ready,
    output tp_req_t      sched_tp_start_req,
    input  logic         tp_sched_done_valid,
    output logic         tp_sched_done_ready,
    input  word_result_t tp_sched_done_result,

    output logic         soft_rob_valid,
    output word_result_t soft_rob_result,

    output logic                  sched_ret_free_valid,
    output logic [RET_SLOT_W-1:0] sched_ret_free_slot,

    input logic flush_abort,

    output logic word_escalated,
    output logic word_timeout,
    output logic tp_taken,
    output logic tp_turned_away
);

  // The formal run starts in reset, as the block does after power-up. The
  // inputs are left free, so every input sequence is covered, the legal
  // ones among them.
  logic env_started_q = 1'b0;
  logic env_rst_n;

  esc_req_t     [ENGINES-1:0] dut_engine_start_req;
  tp_req_t                    dut_tp_start_req;
  word_result_t               dut_rob_result;
  logic [RET_SLOT_W-1:0]      dut_ret_free_slot;

  always_ff @(posedge clk) env_started_q <= 1'b1;
  assign env_rst_n = rst_n && env_started_q;

  cbt_esc_sched #(
      .ENGINES(ENGINES)
  ) u_sched (
      .clk                     (clk),
      .rst_n                   (env_rst_n),
      .watchdog                (watchdog),
      .correct_esc_valid       (correct_esc_valid),
      .correct_esc_ready       (correct_esc_ready),
      .correct_esc_req         (correct_esc_req),
      .sched_engine_start_valid(sched_engine_start_valid),
      .sched_engine_start_ready(sched_engine_start_ready),
      .sched_engine_start_req  (dut_engine_start_req),
      .sched_engine_abort      (sched_engine_abort),
      .engine_sched_pass_start (engine_sched_pass_start),
      .engine_sched_dma_fire   (engine_sched_dma_fire),
      .engine_sched_dma_last   (engine_sched_dma_last),
      .engine_sched_done_valid (engine_sched_done_valid),
      .engine_sched_done_ready (engine_sched_done_ready),
      .engine_sched_done_result(engine_sched_done_result),
      .engine_sched_ask_valid  (engine_sched_ask_valid),
      .engine_sched_ask_result (engine_sched_ask_result),
      .engine_sched_word_req   (engine_sched_word_req),
      .sched_engine_ask_done   (sched_engine_ask_done),
      .sched_engine_ask_taken  (sched_engine_ask_taken),
      .sched_tp_start_valid    (sched_tp_start_valid),
      .tp_sched_start_ready    (tp_sched_start_ready),
      .sched_tp_start_req      (dut_tp_start_req),
      .tp_sched_done_valid     (tp_sched_done_valid),
      .tp_sched_done_ready     (tp_sched_done_ready),
      .tp_sched_done_result    (tp_sched_done_result),
      .soft_rob_valid          (soft_rob_valid),
      .soft_rob_result         (dut_rob_result),
      .sched_ret_free_valid    (sched_ret_free_valid),
      .sched_ret_free_slot     (dut_ret_free_slot),
      .flush_abort             (flush_abort),
      .word_escalated          (word_escalated),
      .word_timeout            (word_timeout),
      .tp_taken                (tp_taken),
      .tp_turned_away          (tp_turned_away)
  );

  // Outputs as the consumers read them, with data only while it is valid
  for (genvar e = 0; e < ENGINES; e++) begin : g_start
    assign sched_engine_start_req[e] = sched_engine_start_valid[e] ? dut_engine_start_req[e] : '0;
  end
  assign sched_tp_start_req  = sched_tp_start_valid ? dut_tp_start_req : '0;
  assign soft_rob_result     = soft_rob_valid ? dut_rob_result : '0;
  assign sched_ret_free_slot = sched_ret_free_valid ? dut_ret_free_slot : '0;

endmodule
