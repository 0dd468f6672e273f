// Lockstep miter of the escalation scheduler against its mutant, with the
// invariants that make it provable by induction
module cbt_esc_sched_lockstep
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    // The block's engine count
    localparam int unsigned ENGINES = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] watchdog,

    input logic     correct_esc_valid,
    input esc_req_t correct_esc_req,

    input logic         [ENGINES-1:0] sched_engine_start_ready,
    input logic         [ENGINES-1:0] engine_sched_pass_start,
    input logic         [ENGINES-1:0] engine_sched_dma_fire,
    input logic         [ENGINES-1:0] engine_sched_dma_last,
    input logic         [ENGINES-1:0] engine_sched_done_valid,
    input word_result_t [ENGINES-1:0] engine_sched_done_result,
    input logic         [ENGINES-1:0] engine_sched_ask_valid,
    input word_result_t [ENGINES-1:0] engine_sched_ask_result,
    input esc_req_t     [ENGINES-1:0] engine_sched_word_req,

    input logic         tp_sched_start_ready,
    input logic         tp_sched_done_valid,
    input word_result_t tp_sched_done_result,

    input logic flush_abort
);

  // The scheduler's default queue depth, which the block keeps
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned SOURCES = ENGINES + 2;
  localparam int unsigned TP_SRC = ENGINES;

  typedef struct packed {
    logic                              correct_esc_ready;
    logic         [ENGINES-1:0]        sched_engine_start_valid;
    esc_req_t     [ENGINES-1:0]        sched_engine_start_req;
    logic         [ENGINES-1:0]        sched_engine_abort;
    logic         [ENGINES-1:0]        engine_sched_done_ready;
    logic         [ENGINES-1:0]        sched_engine_ask_done;
    logic         [ENGINES-1:0]        sched_engine_ask_taken;
    logic                              sched_tp_start_valid;
    tp_req_t                           sched_tp_start_req;
    logic                              tp_sched_done_ready;
    logic                              soft_rob_valid;
    word_result_t                      soft_rob_result;
    logic                              sched_ret_free_valid;
    logic         [RET_SLOT_W-1:0]     sched_ret_free_slot;
    logic                              word_escalated;
    logic                              word_timeout;
    logic                              tp_taken;
    logic                              tp_turned_away;
  } sched_outputs_t;

  sched_outputs_t gold_out;
  sched_outputs_t gate_out;

  // Both copies
  cbt_esc_sched_env #(
      .ENGINES(ENGINES)
  ) gold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .watchdog                (watchdog),
      .correct_esc_valid       (correct_esc_valid),
      .correct_esc_ready       (gold_out.correct_esc_ready),
      .correct_esc_req         (correct_esc_req),
      .sched_engine_start_valid(gold_out.sched_engine_start_valid),
      .sched_engine_start_ready(sched_engine_start_ready),
      .sched_engine_start_req  (gold_out.sched_engine_start_req),
      .sched_engine_abort      (gold_out.sched_engine_abort),
      .engine_sched_pass_start (engine_sched_pass_start),
      .engine_sched_dma_fire   (engine_sched_dma_fire),
      .engine_sched_dma_last   (engine_sched_dma_last),
      .engine_sched_done_valid (engine_sched_done_valid),
      .engine_sched_done_ready (gold_out.engine_sched_done_ready),
      .engine_sched_done_result(engine_sched_done_result),
      .engine_sched_ask_valid  (engine_sched_ask_valid),
      .engine_sched_ask_result (engine_sched_ask_result),
      .engine_sched_word_req   (engine_sched_word_req),
      .sched_engine_ask_done   (gold_out.sched_engine_ask_done),
      .sched_engine_ask_taken  (gold_out.sched_engine_ask_taken),
      .sched_tp_start_valid    (gold_out.sched_tp_start_valid),
      .tp_sched_start_ready    (tp_sched_start_ready),
      .sched_tp_start_req      (gold_out.sched_tp_start_req),
      .tp_sched_done_valid     (tp_sched_done_valid),
      .tp_sched_done_ready     (gold_out.tp_sched_done_ready),
      .tp_sched_done_result    (tp_sched_done_result),
      .soft_rob_valid          (gold_out.soft_rob_valid),
      .soft_rob_result         (gold_out.soft_rob_result),
      .sched_ret_free_valid    (gold_out.sched_ret_free_valid),
      .sched_ret_free_slot     (gold_out.sched_ret_free_slot),
      .flush_abort             (flush_abort),
      .word_escalated          (gold_out.word_escalated),
      .word_timeout            (gold_out.word_timeout),
      .tp_taken                (gold_out.tp_taken),
      .tp_turned_away          (gold_out.tp_turned_away)
  );

  cbt_esc_sched_env_gate #(
      .ENGINES(ENGINES)
  ) gate (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .watchdog                (watchdog),
      .correct_esc_valid       (correct_esc_valid),
      .correct_esc_ready       (gate_out.correct_esc_ready),
      .correct_esc_req         (correct_esc_req),
      .sched_engine_start_valid(gate_out.sched_engine_start_valid),
      .sched_engine_start_ready(sched_engine_start_ready),
      .sched_engine_start_req  (gate_out.sched_engine_start_req),
      .sched_engine_abort      (gate_out.sched_engine_abort),
      .engine_sched_pass_start (engine_sched_pass_start),
      .engine_sched_dma_fire   (engine_sched_dma_fire),
      .engine_sched_dma_last   (engine_sched_dma_last),
      .engine_sched_done_valid (engine_sched_done_valid),
      .engine_sched_done_ready (gate_out.engine_sched_done_ready),
      .engine_sched_done_result(engine_sched_done_result),
      .engine_sched_ask_valid  (engine_sched_ask_valid),
      .engine_sched_ask_result (engine_sched_ask_result),
      .engine_sched_word_req   (engine_sched_word_req),
      .sched_engine_ask_done   (gate_out.sched_engine_ask_done),
      .sched_engine_ask_taken  (gate_out.sched_engine_ask_taken),
      .sched_tp_start_valid    (gate_out.sched_tp_start_valid),
      .tp_sched_start_ready    (tp_sched_start_ready),
      .sched_tp_start_req      (gate_out.sched_tp_start_req),
      .tp_sched_done_valid     (tp_sched_done_valid),
      .tp_sched_done_ready     (gate_out.tp_sched_done_ready),
      .tp_sched_done_result    (tp_sched_done_result),
      .soft_rob_valid          (gate_out.soft_rob_valid),
      .soft_rob_result         (gate_out.soft_rob_result),
      .sched_ret_free_valid    (gate_out.sched_ret_free_valid),
      .sched_ret_free_slot     (gate_out.sched_ret_free_slot),
      .flush_abort             (flush_abort),
      .word_escalated          (gate_out.word_escalated),
      .word_timeout            (gate_out.word_timeout),
      .tp_taken                (gate_out.tp_taken),
      .tp_turned_away          (gate_out.tp_turned_away)
  );

  // Occupied entries of a queue, counted from its read pointer
  function automatic logic occupied(int unsigned entry, int unsigned read_ptr, int unsigned count,
                                    int unsigned depth);
    return ((entry + depth - read_ptr) % depth) < count;
  endfunction

  always_comb begin
    // What the miter is for
    assert (gold_out == gate_out);

    // Control state in step
    assert (gold.env_started_q == gate.env_started_q);
    assert (gold.u_sched.accept_en_q == gate.u_sched.accept_en_q);
    assert (gold.u_sched.queue_wr_ptr_q == gate.u_sched.queue_wr_ptr_q);
    assert (gold.u_sched.queue_rd_ptr_q == gate.u_sched.queue_rd_ptr_q);
    assert (gold.u_sched.queue_count_q == gate.u_sched.queue_count_q);
    assert (gold.u_sched.tp_wr_ptr_q == gate.u_sched.tp_wr_ptr_q);
    assert (gold.u_sched.tp_rd_ptr_q == gate.u_sched.tp_rd_ptr_q);
    assert (gold.u_sched.tp_count_q == gate.u_sched.tp_count_q);
    assert (gold.u_sched.eng_state_q == gate.u_sched.eng_state_q);
    assert (gold.u_sched.eng_ctx_q == gate.u_sched.eng_ctx_q);
    assert (gold.u_sched.eng_passes_q == gate.u_sched.eng_passes_q);
    assert (gold.u_sched.wdog_armed_q == gate.u_sched.wdog_armed_q);
    assert (gold.u_sched.wdog_count_q == gate.u_sched.wdog_count_q);
    assert (gold.u_sched.abort_q == gate.u_sched.abort_q);
    assert (gold.u_sched.flushed_q == gate.u_sched.flushed_q);
    assert (gold.u_sched.mid_word_q == gate.u_sched.mid_word_q);
    assert (gold.u_sched.comp_valid_q == gate.u_sched.comp_valid_q);
    assert (gold.u_sched.comp_timeout_q == gate.u_sched.comp_timeout_q);
    assert (gold.u_sched.rr_next_q == gate.u_sched.rr_next_q);
    assert (gold.u_sched.rob_valid_q == gate.u_sched.rob_valid_q);
    assert (gold.u_sched.rob_result_q == gate.u_sched.rob_result_q);
    assert (gold.u_sched.rob_timeout_q == gate.u_sched.rob_timeout_q);
    assert (gold.u_sched.escalated_q == gate.u_sched.escalated_q);
    assert (gold.u_sched.tp_taken_q == gate.u_sched.tp_taken_q);
    assert (gold.u_sched.turned_away_q == gate.u_sched.turned_away_q);

    // Each queue's own pointer arithmetic
    assert (gold.u_sched.queue_count_q <= QUEUE_DEPTH);
    assert (gold.u_sched.queue_wr_ptr_q ==
            (gold.u_sched.queue_rd_ptr_q + gold.u_sched.queue_count_q) % QUEUE_DEPTH);
    assert (gold.u_sched.tp_count_q <= TP_QUEUE_DEPTH);
    assert (gold.u_sched.tp_wr_ptr_q ==
            (gold.u_sched.tp_rd_ptr_q + gold.u_sched.tp_count_q) % TP_QUEUE_DEPTH);

    // Completion registers. The fallback's may differ only while it is
    // empty, which is the claim of the proof.
    for (int unsigned src = 0; src < SOURCES; src++) begin
      if (src != TP_SRC) begin
        assert (gold.u_sched.comp_result_q[src] == gate.u_sched.comp_result_q[src]);
      end
    end
    if (gold.u_sched.comp_valid_q[TP_SRC]) begin
      assert (gold.u_sched.comp_result_q[TP_SRC] == gate.u_sched.comp_result_q[TP_SRC]);
    end

    // Queued requests in step wherever they are held
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (occupied(
              entry, gold.u_sched.queue_rd_ptr_q, gold.u_sched.queue_count_q, QUEUE_DEPTH
          )) begin
        assert (gold.u_sched.queue_q[entry] == gate.u_sched.queue_q[entry]);
      end
    end
    for (int unsigned entry = 0; entry < TP_QUEUE_DEPTH; entry++) begin
      if (occupied(
              entry, gold.u_sched.tp_rd_ptr_q, gold.u_sched.tp_count_q, TP_QUEUE_DEPTH
          )) begin
        assert (gold.u_sched.tp_queue_q[entry] == gate.u_sched.tp_queue_q[entry]);
      end
    end
  end

endmodule
