// Checks for cbt_esc_sched. The checker keeps its own model of both queues'
// order, the words in flight, the held retention slots, the engines and
// each pass's age, and holds the scheduler, the engines and the fallback to it.

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_esc_sched_sva
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter  int unsigned ENGINES             = 2,
    parameter  int unsigned QUEUE_DEPTH         = 8,
    // the engine is idle within this many cycles of an abort pulse
    parameter  int unsigned ENGINE_ABORT_CYCLES = 16,
    localparam int unsigned QUEUE_COUNT_W       = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned QUEUE_PTR_W         = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1,
    localparam int unsigned AGE_W               = 25,
    localparam int unsigned ABORT_AGE_W         = $clog2(ENGINE_ABORT_CYCLES + 2),
    localparam int unsigned SRC_W               = $clog2(ENGINES + 2),
    localparam int unsigned TP_COUNT_W          = $clog2(TP_QUEUE_DEPTH + 1),
    localparam int unsigned TP_PTR_W            = $clog2(TP_QUEUE_DEPTH)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic         [             23:0]      watchdog,
    input logic                                  correct_esc_valid,
    input logic                                  correct_esc_ready,
    input esc_req_t                              correct_esc_req,
    input logic         [      ENGINES-1:0]      sched_engine_start_valid,
    input logic         [      ENGINES-1:0]      sched_engine_start_ready,
    input esc_req_t     [      ENGINES-1:0]      sched_engine_start_req,
    input logic         [      ENGINES-1:0]      sched_engine_abort,
    input logic         [      ENGINES-1:0]      engine_sched_pass_start,
    input logic         [      ENGINES-1:0]      engine_sched_done_valid,
    input logic         [      ENGINES-1:0]      engine_sched_done_ready,
    input word_result_t [      ENGINES-1:0]      engine_sched_done_result,
    input logic         [      ENGINES-1:0]      engine_sched_ask_valid,
    input word_result_t [      ENGINES-1:0]      engine_sched_ask_result,
    input esc_req_t     [      ENGINES-1:0]      engine_sched_word_req,
    input logic         [      ENGINES-1:0]      sched_engine_ask_done,
    input logic         [      ENGINES-1:0]      sched_engine_ask_taken,
    // the checker reads only the names and routes of these
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                  sched_tp_start_valid,
    input logic                                  tp_sched_start_ready,
    input tp_req_t                               sched_tp_start_req,
    input logic                                  tp_sched_done_valid,
    input logic                                  tp_sched_done_ready,
    input word_result_t                          tp_sched_done_result,
    input logic                                  tp_taken,
    input logic                                  tp_turned_away,
    input logic                                  tp_push,
    input tp_req_t                               tp_push_req,
    input logic                                  tp_flush_pop,
    input logic         [   TP_COUNT_W-1:0]      tp_count_q,
    input logic         [      ENGINES-1:0]      handover_fire,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  soft_rob_valid,
    input word_result_t                          soft_rob_result,
    input logic                                  sched_ret_free_valid,
    input logic         [   RET_SLOT_W-1:0]      sched_ret_free_slot,
    input logic                                  flush_abort,
    input logic                                  flush_pop,
    input logic         [      ENGINES-1:0]      engine_sched_dma_fire,
    input logic         [      ENGINES-1:0]      engine_sched_dma_last,
    input logic                                  word_escalated,
    input logic                                  word_timeout,
    input logic         [QUEUE_COUNT_W-1:0]      queue_count_q,
    input esc_req_t     [  QUEUE_DEPTH-1:0]      queue_q,
    input logic         [  QUEUE_PTR_W-1:0]      queue_rd_ptr_q,
    input tp_req_t      [TP_QUEUE_DEPTH-1:0]     tp_queue_q,
    input logic         [     TP_PTR_W-1:0]      tp_rd_ptr_q,
    input logic         [      ENGINES-1:0][1:0] eng_state_q,
    input logic         [      ENGINES-1:0]      abort_q,
    input logic         [      ENGINES+1:0]      comp_valid_q,
    input logic         [      ENGINES+1:0]      comp_grant,
    input word_result_t [      ENGINES+1:0]      comp_result_q,
    input logic         [        SRC_W-1:0]      rr_next_q,
    input logic         [        SRC_W-1:0]      grant_src,
    input logic                                  grant_any,
    input logic                                  rob_valid_q
);

  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);
  localparam logic [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_PTR_W'(QUEUE_DEPTH - 1);
  localparam logic [ABORT_AGE_W-1:0] ABORT_BOUND = ABORT_AGE_W'(ENGINE_ABORT_CYCLES);
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_ABORT = 2'd2;
  localparam int unsigned SOURCES = ENGINES + 2;
  localparam int unsigned BYPASS_SRC = ENGINES + 1;
  localparam logic [TP_COUNT_W-1:0] TP_FULL = TP_COUNT_W'(TP_QUEUE_DEPTH);
  localparam logic [TP_PTR_W-1:0] TP_LAST = TP_PTR_W'(TP_QUEUE_DEPTH - 1);
  localparam int unsigned WAIT_W = $clog2(SOURCES + 1);
  localparam int unsigned HELD_W = $clog2(ROB_DEPTH + 1);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic                                      accept;
  logic                                      accept_full;
  logic                                      req_list0;
  logic                                      engine_route;
  logic                                      queue_push;
  logic                                      stream_tp_push;
  logic                                      accept_bypass;
  logic                                      tp_start_fire;
  logic                                      tp_done_fire;
  logic                                      tp_pop;
  logic [      ENGINES-1:0]                  ask_taken;
  logic [      ENGINES-1:0]                  ask_fire;
  logic                                      start_any;
  logic                                      queue_pop;
  logic [      ENGINES-1:0]                  start_fire;
  logic [      ENGINES-1:0]                  done_fire;
  logic [      ENGINES-1:0]                  free_here;

  // queue order model
  logic [    ROB_IDX_W-1:0]                  order_rob_q   [QUEUE_DEPTH];
  logic [   RET_SLOT_W-1:0]                  order_slot_q  [QUEUE_DEPTH];
  logic [  QUEUE_PTR_W-1:0]                  order_wr_q;
  logic [  QUEUE_PTR_W-1:0]                  order_rd_q;
  logic [QUEUE_COUNT_W-1:0]                  order_count_q;

  // fallback queue order model and the words the fallback holds
  logic [    ROB_IDX_W-1:0]                  tp_order_rob_q[TP_QUEUE_DEPTH];
  logic [   RET_SLOT_W-1:0]                  tp_order_slot_q[TP_QUEUE_DEPTH];
  logic [     TP_PTR_W-1:0]                  tp_order_wr_q;
  logic [     TP_PTR_W-1:0]                  tp_order_rd_q;
  logic [   TP_COUNT_W-1:0]                  tp_order_count_q;
  logic [    ROB_DEPTH-1:0]                  tp_word_q;
  logic [    ROB_DEPTH-1:0]                  tp_out_q;
  logic [    ROB_DEPTH-1:0][RET_SLOT_W-1:0]  slot_of_q;

  // words and slots held here
  logic [    ROB_DEPTH-1:0]                  in_flight_q;
  logic [    ROB_DEPTH-1:0]                  bypassed_q;
  logic [    RET_SLOTS-1:0]                  slot_held_q;

  // engines
  logic [      ENGINES-1:0]                  busy_q;
  logic [      ENGINES-1:0][  ROB_IDX_W-1:0] busy_rob_q;
  logic [      ENGINES-1:0][ RET_SLOT_W-1:0] busy_slot_q;
  logic [      ENGINES-1:0]                  aborting_q;
  logic [      ENGINES-1:0][ABORT_AGE_W-1:0] abort_age_q;
  logic [      ENGINES-1:0]                  pass_open_q;
  logic [      ENGINES-1:0][      AGE_W-1:0] pass_age_q;
  logic [      ENGINES-1:0]                  pass_due;
  logic [      ENGINES-1:0]                  abort_end;
  logic [      ENGINES-1:0]                  mid_word_q;
  logic [    ROB_DEPTH-1:0]                  flushed_q;
  logic [      ENGINES-1:0]                  pass_due_q;
  logic [      ENGINES-1:0]                  wdog_aborted_q;

  assign accept      = correct_esc_valid && correct_esc_ready;
  assign accept_full = (order_count_q == QUEUE_FULL);
  // A list-size-0 word goes to the engine queue only during a flush
  assign req_list0   = (correct_esc_req.ctx.hdr.prof.user.max_list == '0);
  assign engine_route = !req_list0 || flush_abort;
  assign queue_push  = accept && engine_route && !accept_full;
  assign stream_tp_push = accept && !queue_push && tp_push &&
      (tp_push_req.route inside {TP_ROUTE_BYPASS, TP_ROUTE_LIST0});
  assign accept_bypass = accept && !queue_push && !stream_tp_push;
  assign ask_fire    = sched_engine_ask_done & engine_sched_ask_valid;
  assign ask_taken   = ask_fire & sched_engine_ask_taken;
  assign tp_start_fire = sched_tp_start_valid && tp_sched_start_ready;
  assign tp_done_fire = tp_sched_done_valid && tp_sched_done_ready;
  assign tp_pop      = tp_start_fire || tp_flush_pop;
  assign start_fire  = sched_engine_start_valid & sched_engine_start_ready;
  assign done_fire   = engine_sched_done_valid & engine_sched_done_ready;
  assign start_any   = (start_fire != '0);
  assign queue_pop   = start_any || flush_pop;

  // Queue order: the rob index and slot of each queued word, in accept order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
    end else begin
      if (queue_push) begin
        order_rob_q[order_wr_q]  <= correct_esc_req.ctx.rob_idx;
        order_slot_q[order_wr_q] <= correct_esc_req.ctx.ret_slot;
        order_wr_q               <= (order_wr_q == QUEUE_LAST) ? '0 : order_wr_q + 1'b1;
      end
      if (queue_pop) begin
        order_rd_q <= (order_rd_q == QUEUE_LAST) ? '0 : order_rd_q + 1'b1;
      end
      if (queue_push != queue_pop) begin
        order_count_q <= queue_pop ? order_count_q - 1'b1 : order_count_q + 1'b1;
      end
    end
  end

  // Fallback queue order: the rob index and slot of each entry, in entry order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_order_wr_q    <= '0;
      tp_order_rd_q    <= '0;
      tp_order_count_q <= '0;
    end else begin
      if (tp_push) begin
        tp_order_rob_q[tp_order_wr_q]  <= tp_push_req.esc.ctx.rob_idx;
        tp_order_slot_q[tp_order_wr_q] <= tp_push_req.esc.ctx.ret_slot;
        tp_order_wr_q                  <= (tp_order_wr_q == TP_LAST) ? '0 : tp_order_wr_q + 1'b1;
      end
      if (tp_pop) begin
        tp_order_rd_q <= (tp_order_rd_q == TP_LAST) ? '0 : tp_order_rd_q + 1'b1;
      end
      if (tp_push != tp_pop) begin
        tp_order_count_q <= tp_pop ? tp_order_count_q - 1'b1 : tp_order_count_q + 1'b1;
      end
    end
  end

  // Words that entered the fallback queue, and those the fallback holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_word_q <= '0;
      tp_out_q  <= '0;
    end else begin
      if (soft_rob_valid) tp_word_q[soft_rob_result.rob_idx] <= 1'b0;
      if (tp_done_fire) tp_out_q[tp_sched_done_result.rob_idx] <= 1'b0;
      if (tp_push) tp_word_q[tp_push_req.esc.ctx.rob_idx] <= 1'b1;
      if (tp_start_fire) tp_out_q[sched_tp_start_req.esc.ctx.rob_idx] <= 1'b1;
    end
  end
  // Words in flight here, bypassed words and held retention slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      bypassed_q  <= '0;
      slot_held_q <= '0;
    end else begin
      if (soft_rob_valid) in_flight_q[soft_rob_result.rob_idx] <= 1'b0;
      if (sched_ret_free_valid) slot_held_q[sched_ret_free_slot] <= 1'b0;
      if (accept) begin
        in_flight_q[correct_esc_req.ctx.rob_idx]  <= 1'b1;
        bypassed_q[correct_esc_req.ctx.rob_idx]   <= accept_bypass;
        slot_held_q[correct_esc_req.ctx.ret_slot] <= 1'b1;
        slot_of_q[correct_esc_req.ctx.rob_idx]    <= correct_esc_req.ctx.ret_slot;
      end
    end
  end

  // Engines as the ports show them
  for (genvar e = 0; e < ENGINES; e++) begin : g_model
    assign free_here[e] = (eng_state_q[e] == STATE_IDLE) && sched_engine_start_ready[e];
    assign abort_end[e] = aborting_q[e] && sched_engine_start_ready[e];
    // the pass is longer than WATCHDOG cycles
    assign pass_due[e] = pass_open_q[e] && !engine_sched_pass_start[e] &&
        !engine_sched_done_valid[e] && !engine_sched_ask_valid[e] && !engine_sched_dma_fire[e] &&
        (pass_age_q[e] >= AGE_W'(watchdog));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[e]      <= 1'b0;
        mid_word_q[e]  <= 1'b0;
        busy_rob_q[e]  <= '0;
        busy_slot_q[e] <= '0;
        aborting_q[e]  <= 1'b0;
        abort_age_q[e] <= '0;
        pass_open_q[e] <= 1'b0;
        pass_age_q[e]  <= '0;
      end else begin
        // the top level masks the byte stream of an engine in its abort cycle
        if (sched_engine_abort[e]) begin
          mid_word_q[e] <= 1'b0;
        end else if (engine_sched_dma_fire[e]) begin
          mid_word_q[e] <= !engine_sched_dma_last[e];
        end
        if (start_fire[e]) begin
          busy_q[e]      <= 1'b1;
          busy_rob_q[e]  <= sched_engine_start_req[e].ctx.rob_idx;
          busy_slot_q[e] <= sched_engine_start_req[e].ctx.ret_slot;
        end else if (done_fire[e] || ask_taken[e] || abort_end[e]) begin
          busy_q[e] <= 1'b0;
        end
        if (sched_engine_abort[e]) begin
          aborting_q[e]  <= 1'b1;
          abort_age_q[e] <= ABORT_AGE_W'(1);
        end else if (abort_end[e]) begin
          aborting_q[e] <= 1'b0;
        end else if (aborting_q[e] && (abort_age_q[e] <= ABORT_BOUND)) begin
          abort_age_q[e] <= abort_age_q[e] + 1'b1;
        end
        if (start_fire[e] || sched_engine_abort[e]) begin
          pass_open_q[e] <= 1'b0;
        end else if (engine_sched_pass_start[e] && busy_q[e] && !aborting_q[e] &&
                     !sched_engine_abort[e]) begin
          pass_open_q[e] <= 1'b1;
          pass_age_q[e]  <= AGE_W'(1);
        end else if (pass_open_q[e] && (engine_sched_done_valid[e] || engine_sched_ask_valid[e] ||
                     engine_sched_dma_fire[e] || pass_due[e])) begin
          pass_open_q[e] <= 1'b0;
        end else if (pass_open_q[e] && (pass_age_q[e] != '1)) begin
          pass_age_q[e] <= pass_age_q[e] + 1'b1;
        end
      end
    end
  end

  // Reset, from the second edge in reset
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |->
    !correct_esc_ready && (sched_engine_start_valid == '0) && (sched_engine_abort == '0) &&
    (engine_sched_done_ready == '0) && !soft_rob_valid && !sched_ret_free_valid &&
    !word_escalated && !word_timeout && !sched_tp_start_valid && (sched_engine_ask_done == '0) &&
    !tp_taken && !tp_turned_away);

  // Words that a flush took from the queue or from an engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q      <= '0;
      pass_due_q     <= '0;
      wdog_aborted_q <= '0;
    end else begin
      pass_due_q <= pass_due;
      for (int e = 0; e < ENGINES; e++) begin
        if (start_fire[e]) begin
          wdog_aborted_q[e] <= 1'b0;
        end else if (sched_engine_abort[e]) begin
          wdog_aborted_q[e] <= pass_due_q[e];
        end
      end
      if (soft_rob_valid) flushed_q[soft_rob_result.rob_idx] <= 1'b0;
      if (flush_pop) flushed_q[order_rob_q[order_rd_q]] <= 1'b1;
      if (tp_flush_pop) flushed_q[tp_order_rob_q[tp_order_rd_q]] <= 1'b1;
      for (int e = 0; e < ENGINES; e++) begin
        if (sched_engine_abort[e] && !pass_due_q[e]) flushed_q[busy_rob_q[e]] <= 1'b1;
      end
    end
  end

  // Flush: no dispatch, the queue drains only while flushing, and every word
  // taken by the flush completes ABORTED with nothing reached
  a_flush_no_dispatch :
  assert property (flush_abort |-> sched_engine_start_valid == '0);

  a_flush_pop_only :
  assert property (flush_pop |-> flush_abort && (order_count_q != '0));

  a_flush_result :
  assert property (soft_rob_valid && flushed_q[soft_rob_result.rob_idx] |->
    (soft_rob_result.status == STATUS_ABORTED) && (soft_rob_result.corrected == '0) &&
    (soft_rob_result.list_size == '0) && !soft_rob_result.flags.timeout);

  // The fallback aborts its own words in a flush
  a_aborted_only_flushed :
  assert property (soft_rob_valid && (soft_rob_result.status == STATUS_ABORTED) |->
    flushed_q[soft_rob_result.rob_idx] || tp_word_q[soft_rob_result.rob_idx]);

  // Correction stream holds a refused request
  a_esc_hold :
  assert property (correct_esc_valid && !correct_esc_ready |=> correct_esc_valid && $stable(
      correct_esc_req
  ));

  // Queue never over its depth, and the scheduler agrees with the model
  a_queue_bound :
  assert property (queue_count_q <= QUEUE_FULL);

  a_queue_model :
  assert property (queue_count_q == order_count_q);

  // Overload policy: a full queue takes only bypass words, and a queue with
  // room always takes the request (after the first cycle out of reset)
  a_full_stall :
  assert property (correct_esc_valid && accept_full && engine_route &&
    !correct_esc_req.ctx.hdr.prof.user.overload |-> !correct_esc_ready);

  a_room_ready :
  assert property (correct_esc_valid && engine_route && !accept_full && $past(rst_n) |->
    correct_esc_ready);

  // One dispatch at a time, from a non-empty queue
  a_dispatch_single :
  assert property ((sched_engine_start_valid & (sched_engine_start_valid - 1'b1)) == '0);

  a_dispatch_nonempty :
  assert property (start_any |-> order_count_q != '0);

  // Work conserving: a queued word and an idle engine never wait together
  a_dispatch_eager :
  assert property ((order_count_q != '0) && (free_here != '0) && !flush_abort |-> start_any);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    // In queue order, to the lowest free engine, never to a busy one
    a_dispatch_order :
    assert property (start_fire[e] |->
      (sched_engine_start_req[e].ctx.rob_idx == order_rob_q[order_rd_q]) &&
      (sched_engine_start_req[e].ctx.ret_slot == order_slot_q[order_rd_q]));

    a_dispatch_lowest :
    assert property (sched_engine_start_valid[e] |->
      sched_engine_start_ready[e] && ((free_here & ((1 << e) - 1)) == '0));

    a_dispatch_idle :
    assert property (sched_engine_start_valid[e] |-> !busy_q[e] && !aborting_q[e]);

    // Done beats: only from a running engine, held while refused, naming the
    // word the engine was given
    a_done_ready_running :
    assert property (engine_sched_done_ready[e] |->
      busy_q[e] && !aborting_q[e] && !sched_engine_abort[e]);

    a_done_hold :
    assert property (engine_sched_done_valid[e] && !engine_sched_done_ready[e] &&
      !sched_engine_abort[e] |=> engine_sched_done_valid[e] &&
      $stable(
        engine_sched_done_result[e]
    ));

    a_done_word :
    assert property (done_fire[e] |->
      (engine_sched_done_result[e].rob_idx == busy_rob_q[e]) &&
      (engine_sched_done_result[e].ret_slot == busy_slot_q[e]));

    a_pass_while_busy :
    assert property (engine_sched_pass_start[e] |-> busy_q[e]);

    // Watchdog: the abort follows exactly one cycle after the pass is known
    // to be longer than WATCHDOG cycles, and never otherwise
    a_abort_due :
    assert property (pass_due[e] |=> sched_engine_abort[e]);

    a_abort_only_due :
    assert property (sched_engine_abort[e] |-> $past(pass_due[e] || flush_abort));

    // No abort, by flush or watchdog, cuts a word of the engine's data output
    a_abort_between_words :
    assert property (sched_engine_abort[e] |-> !mid_word_q[e]);

    a_abort_busy :
    assert property (sched_engine_abort[e] |-> busy_q[e]);

    a_abort_pulse :
    assert property (sched_engine_abort[e] |=> !sched_engine_abort[e]);

    // Engine promise after an abort: idle within the bound, and no done beat
    a_abort_idle_bound :
    assert property (aborting_q[e] && (abort_age_q[e] == ABORT_BOUND) |->
      sched_engine_start_ready[e]);

    a_abort_no_done :
    assert property (aborting_q[e] |-> !engine_sched_done_valid[e]);
  end

  // Each word ends here once: a result only for a word in flight here, and
  // no word accepted twice
  a_accept_new :
  assert property (accept |-> !in_flight_q[correct_esc_req.ctx.rob_idx]);

  a_result_once :
  assert property (soft_rob_valid |-> in_flight_q[soft_rob_result.rob_idx]);

  // A word that entered the fallback queue carries its route, and no other
  // word carries one
  a_result_route :
  assert property (soft_rob_valid |->
    (tp_word_q[soft_rob_result.rob_idx] == (soft_rob_result.tp_route != TP_ROUTE_NONE)));

  a_result_found :
  assert property (soft_rob_valid && !tp_word_q[soft_rob_result.rob_idx] |->
    (soft_rob_result.tp_found == '0));

  // Every result carries the slot its word came with
  a_result_slot :
  assert property (soft_rob_valid |-> soft_rob_result.ret_slot == slot_of_q[soft_rob_result.rob_idx]);

  // Fallback queue: bounded, agrees with the model, strictly in entry order,
  // one entry per cycle at most and none during a flush
  a_tp_queue_bound :
  assert property (tp_count_q <= TP_FULL);

  a_tp_queue_model :
  assert property (tp_count_q == tp_order_count_q);

  a_tp_order :
  assert property (tp_pop |-> (tp_order_count_q != '0) &&
    (sched_tp_start_req.esc.ctx.rob_idx == tp_order_rob_q[tp_order_rd_q]) &&
    (sched_tp_start_req.esc.ctx.ret_slot == tp_order_slot_q[tp_order_rd_q]));

  a_tp_push_room :
  assert property (tp_push |-> (tp_order_count_q != TP_FULL) && !flush_abort);

  a_tp_push_word :
  assert property (tp_push |-> in_flight_q[tp_push_req.esc.ctx.rob_idx] || accept &&
    (tp_push_req.esc.ctx.rob_idx == correct_esc_req.ctx.rob_idx));

  a_tp_no_start_flush :
  assert property (flush_abort |-> !sched_tp_start_valid);

  a_tp_flush_pop :
  assert property (tp_flush_pop |-> flush_abort && (order_count_q == '0));

  a_tp_start_new :
  assert property (tp_start_fire |-> !tp_out_q[sched_tp_start_req.esc.ctx.rob_idx]);

  a_tp_done_held :
  assert property (tp_done_fire |-> tp_out_q[tp_sched_done_result.rob_idx]);

  a_tp_taken_pulse :
  assert property (tp_push |=> tp_taken);

  a_tp_taken_only :
  assert property (tp_taken |-> $past(tp_push));

  // Only the winner of the cycle's fallback entry is turned away
  a_turned_away_single :
  assert property (tp_turned_away |-> !$past(tp_push) && $past(tp_order_count_q == TP_FULL));

  // The fallback queue and the engine queue name no word twice
  a_entry_new :
  assert property (tp_push && !stream_tp_push |-> !tp_word_q[tp_push_req.esc.ctx.rob_idx]);

  for (genvar e = 0; e < ENGINES; e++) begin : g_ask
    // Asks: only from a running engine, held until answered, answered at once
    // when the fallback is off or flushing, and taken only into room
    a_ask_running :
    assert property (engine_sched_ask_valid[e] |-> busy_q[e]);

    a_ask_hold :
    assert property (engine_sched_ask_valid[e] && !sched_engine_ask_done[e] &&
      !sched_engine_abort[e] |=> engine_sched_ask_valid[e] && $stable(
        engine_sched_ask_result[e]
    ));

    a_ask_done_valid :
    assert property (sched_engine_ask_done[e] |-> engine_sched_ask_valid[e]);

    a_ask_taken_done :
    assert property (sched_engine_ask_taken[e] |-> sched_engine_ask_done[e]);

    a_ask_off :
    assert property (engine_sched_ask_valid[e] && !aborting_q[e] && !sched_engine_abort[e] &&
      (flush_abort || (engine_sched_word_req[e].ctx.hdr.prof.user.tp_eta == '0)) |->
      sched_engine_ask_done[e] && !sched_engine_ask_taken[e]);

    a_ask_taken_push :
    assert property (ask_taken[e] |-> tp_push &&
      (tp_push_req.esc.ctx.rob_idx == busy_rob_q[e]) && (tp_push_req.route == TP_ROUTE_ENGINE) &&
      !tp_push_req.esc.flags.timeout);

    a_ask_word :
    assert property (engine_sched_ask_valid[e] |->
      (engine_sched_word_req[e].ctx.rob_idx == busy_rob_q[e]) &&
      (engine_sched_word_req[e].ctx.ret_slot == busy_slot_q[e]));

    // A watchdog hand-over moves the engine's word, never a flushed one
    a_handover_push :
    assert property (handover_fire[e] |-> tp_push && (eng_state_q[e] == STATE_ABORT) && !flush_abort &&
      !flushed_q[busy_rob_q[e]] &&
      (tp_push_req.esc.ctx.rob_idx == busy_rob_q[e]) && (tp_push_req.route == TP_ROUTE_ENGINE) &&
      (tp_push_req.list_size == '0) && !tp_push_req.esc.flags.timeout);
  end

  // What the proof assumes of an engine: an ask comes alone and never after
  // the abort pulse, and the word request is the one started, flags aside
  esc_req_t [ENGINES-1:0] started_req_q;
  logic     [ENGINES-1:0] started_q;

  for (genvar e = 0; e < ENGINES; e++) begin : g_word
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q[e] <= 1'b0;
      end else if (start_fire[e]) begin
        started_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (start_fire[e]) started_req_q[e] <= sched_engine_start_req[e];
    end

    a_ask_alone :
    assert property (engine_sched_ask_valid[e] |-> !aborting_q[e] && !engine_sched_pass_start[e] &&
      !engine_sched_dma_fire[e] && !engine_sched_done_valid[e]);

    a_word_req :
    assert property (started_q[e] |->
      (engine_sched_word_req[e].ctx == started_req_q[e].ctx) &&
      (engine_sched_word_req[e].syndromes == started_req_q[e].syndromes) &&
      (engine_sched_word_req[e].reason == started_req_q[e].reason) &&
      (engine_sched_word_req[e].corrected == started_req_q[e].corrected) &&
      (engine_sched_word_req[e].erasures == started_req_q[e].erasures));
  end

  // Retention: one release with every result, of a slot held here
  a_accept_slot_new :
  assert property (accept |-> !slot_held_q[correct_esc_req.ctx.ret_slot]);

  a_tp_done_slot :
  assert property (tp_done_fire |-> slot_held_q[tp_sched_done_result.ret_slot] &&
    (tp_sched_done_result.ret_slot == slot_of_q[tp_sched_done_result.rob_idx]));

  a_release_with_result :
  assert property (soft_rob_valid |-> sched_ret_free_valid &&
    (sched_ret_free_slot == soft_rob_result.ret_slot));

  a_release_only_result :
  assert property (sched_ret_free_valid |-> soft_rob_valid);

  a_release_held :
  assert property (sched_ret_free_valid |-> slot_held_q[sched_ret_free_slot]);

  // Bypass exactly for the words taken into a full queue
  a_bypass_path :
  assert property (soft_rob_valid |->
    bypassed_q[soft_rob_result.rob_idx] == (soft_rob_result.path == PATH_BYPASS));

  a_bypass_result :
  assert property (soft_rob_valid && (soft_rob_result.path == PATH_BYPASS) |->
    (soft_rob_result.status == STATUS_FAILED) && (soft_rob_result.corrected == '0) &&
    (soft_rob_result.list_size == '0) && (soft_rob_result.passes == '0));

  a_timeout_result :
  assert property (word_timeout |-> soft_rob_valid &&
    (soft_rob_result.status == STATUS_FAILED) && (soft_rob_result.path == PATH_SOFT) &&
    soft_rob_result.flags.timeout && (soft_rob_result.corrected == '0));

  // Nothing lost inside: every word held here sits in a queue, an engine,
  // the fallback, a completion register or the output register
  logic [HELD_W-1:0] held_count;
  logic [HELD_W-1:0] place_count;

  always_comb begin
    held_count = HELD_W'($countones(in_flight_q));
    place_count = HELD_W'(queue_count_q) + HELD_W'(tp_count_q) + HELD_W'($countones(tp_out_q)) +
        HELD_W'($countones(comp_valid_q)) + HELD_W'(rob_valid_q);
    for (int e = 0; e < ENGINES; e++) begin
      if (eng_state_q[e] != STATE_IDLE) place_count = place_count + 1'b1;
    end
  end

  a_located :
  assert property (held_count == place_count);

  // The same by name: every word held here is in exactly one place, and so
  // is every retention slot held here. The queues are read from the design.
  logic [ROB_DEPTH-1:0] word_once;
  logic [ROB_DEPTH-1:0] word_twice;
  logic [RET_SLOTS-1:0] slot_once;
  logic [RET_SLOTS-1:0] slot_twice;

  localparam int unsigned OUT_PLACE = QUEUE_DEPTH + ENGINES + SOURCES;
  localparam int unsigned TP_PLACE = OUT_PLACE + 1;
  localparam int unsigned HELD_PLACE = TP_PLACE + TP_QUEUE_DEPTH;

  always_comb begin
    int unsigned           offset;
    logic                  used;
    logic [ROB_IDX_W-1:0]  rob;
    logic [RET_SLOT_W-1:0] slot;
    word_once  = '0;
    word_twice = '0;
    slot_once  = '0;
    slot_twice = '0;
    for (int unsigned place = 0; place < HELD_PLACE + ROB_DEPTH; place++) begin
      offset = 0;
      used = 1'b0;
      rob  = '0;
      slot = '0;
      if (place < QUEUE_DEPTH) begin
        offset = (place >= 32'(queue_rd_ptr_q)) ? place - 32'(queue_rd_ptr_q) :
            place + QUEUE_DEPTH - 32'(queue_rd_ptr_q);
        used = (offset < 32'(queue_count_q));
        rob  = queue_q[place].ctx.rob_idx;
        slot = queue_q[place].ctx.ret_slot;
      end else if (place < QUEUE_DEPTH + ENGINES) begin
        used = (eng_state_q[place-QUEUE_DEPTH] != STATE_IDLE);
        rob  = busy_rob_q[place-QUEUE_DEPTH];
        slot = busy_slot_q[place-QUEUE_DEPTH];
      end else if (place < QUEUE_DEPTH + ENGINES + SOURCES) begin
        used = comp_valid_q[place-QUEUE_DEPTH-ENGINES];
        rob  = comp_result_q[place-QUEUE_DEPTH-ENGINES].rob_idx;
        slot = comp_result_q[place-QUEUE_DEPTH-ENGINES].ret_slot;
      end else if (place == OUT_PLACE) begin
        used = rob_valid_q;
        rob  = soft_rob_result.rob_idx;
        slot = soft_rob_result.ret_slot;
      end else if (place < HELD_PLACE) begin
        offset = place - TP_PLACE;
        offset = (offset >= 32'(tp_rd_ptr_q)) ? offset - 32'(tp_rd_ptr_q) :
            offset + TP_QUEUE_DEPTH - 32'(tp_rd_ptr_q);
        used = (offset < 32'(tp_count_q));
        rob  = tp_queue_q[place-TP_PLACE].esc.ctx.rob_idx;
        slot = tp_queue_q[place-TP_PLACE].esc.ctx.ret_slot;
      end else begin
        // words the fallback holds
        used = tp_out_q[place-HELD_PLACE];
        rob  = ROB_IDX_W'(place - HELD_PLACE);
        slot = slot_of_q[rob];
      end
      if (used) begin
        if (word_once[rob]) word_twice[rob] = 1'b1;
        word_once[rob] = 1'b1;
        if (32'(slot) < RET_SLOTS) begin
          if (slot_once[slot]) slot_twice[slot] = 1'b1;
          slot_once[slot] = 1'b1;
        end else begin
          slot_twice = '1;
        end
      end
    end
  end

  a_word_located :
  assert property ((word_once == in_flight_q) && (word_twice == '0));

  a_slot_owner :
  assert property ((slot_once == slot_held_q) && (slot_twice == '0));

  // A word enters the fallback queue from the stream on its bypass or
  // list-size-0 route, or from its engine on the engine route with TP_ETA 1
  // or more, when its ask is taken or after a watchdog abort, never after a
  // flush abort
  logic [ENGINES-1:0] engine_entry;

  for (genvar e = 0; e < ENGINES; e++) begin : g_entry
    assign engine_entry[e] = (eng_state_q[e] != STATE_IDLE) &&
        (busy_rob_q[e] == tp_push_req.esc.ctx.rob_idx) &&
        (ask_taken[e] || (wdog_aborted_q[e] && (abort_end[e] || !busy_q[e])));
  end

  a_tp_entry :
  assert property (tp_push |-> (tp_push_req.route == TP_ROUTE_ENGINE) ?
    ((engine_entry != '0) && (tp_push_req.eta != '0)) :
    (accept && !queue_push && (tp_push_req.esc.ctx.rob_idx == correct_esc_req.ctx.rob_idx) &&
     (tp_push_req.route inside {TP_ROUTE_BYPASS, TP_ROUTE_LIST0})));

  a_ask_entry :
  assert property ((ask_taken != '0) |-> tp_push && ((ask_taken & engine_entry) != '0));

  // The flush drain also takes the queue in order
  a_flush_order :
  assert property (flush_pop |->
    (sched_engine_start_req[0].ctx.rob_idx == order_rob_q[order_rd_q]) &&
    (sched_engine_start_req[0].ctx.ret_slot == order_slot_q[order_rd_q]));

  // Completion paths: a bypass word and a done beat are in their registers
  // in the next cycle, a full register waits at most SOURCES - 1 cycles for
  // its grant, and an aborted word leaves its engine at most
  // ENGINE_ABORT_CYCLES + ENGINES - 1 cycles after the pulse
  logic [WAIT_W-1:0] comp_wait_q[SOURCES];
  logic [ENGINES-1:0][ABORT_AGE_W-1:0] abort_span_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int src = 0; src < SOURCES; src++) comp_wait_q[src] <= '0;
      abort_span_q <= '0;
    end else begin
      for (int src = 0; src < SOURCES; src++) begin
        if (!comp_valid_q[src] || comp_grant[src]) begin
          comp_wait_q[src] <= '0;
        end else if (comp_wait_q[src] != '1) begin
          comp_wait_q[src] <= comp_wait_q[src] + 1'b1;
        end
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (sched_engine_abort[e]) begin
          abort_span_q[e] <= '0;
        end else if ((eng_state_q[e] == STATE_ABORT) && (abort_span_q[e] != '1)) begin
          abort_span_q[e] <= abort_span_q[e] + 1'b1;
        end
      end
    end
  end

  // Arbiter indexes stay among the sources
  a_round_robin_range :
  assert property (32'(rr_next_q) < SOURCES);

  a_grant_range :
  assert property (grant_any |-> 32'(grant_src) < SOURCES);

  for (genvar src = 0; src < SOURCES; src++) begin : g_source
    a_grant_wait :
    assert property (32'(comp_wait_q[src]) < SOURCES);
  end

  a_bypass_register :
  assert property (accept_bypass |=> comp_valid_q[BYPASS_SRC] &&
    (comp_result_q[BYPASS_SRC].rob_idx == $past(
      correct_esc_req.ctx.rob_idx
  )));

  for (genvar e = 0; e < ENGINES; e++) begin : g_complete
    a_done_register :
    assert property (done_fire[e] |=> comp_valid_q[e] && (comp_result_q[e].rob_idx == $past(
        busy_rob_q[e]
    )));

    // one more cycle per lower engine whose hand-over goes first
    a_abort_leave :
    assert property ((eng_state_q[e] == STATE_ABORT) && !abort_q[e] |->
      32'(abort_span_q[e]) < ENGINE_ABORT_CYCLES + ENGINES - 1);
  end

  // Statistics
  a_escalated_pulse :
  assert property (start_any |=> word_escalated);

  a_escalated_only :
  assert property (word_escalated |-> $past(start_any));

  // The soft path never reports the erasure limit, and an aborted word no count
  a_soft_erase_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_rob_valid && !tp_word_q[soft_rob_result.rob_idx] |-> !soft_rob_result.erase_limit);

  a_aborted_erasures :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_rob_valid && (soft_rob_result.status == STATUS_ABORTED) && flushed_q[soft_rob_result.rob_idx] |->
    soft_rob_result.erasures == '0);

endmodule

bind cbt_esc_sched cbt_esc_sched_sva #(
    .ENGINES    (ENGINES),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_cbt_esc_sched_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .watchdog                (watchdog),
    .correct_esc_valid       (correct_esc_valid),
    .correct_esc_ready       (correct_esc_ready),
    .correct_esc_req         (correct_esc_req),
    .sched_engine_start_valid(sched_engine_start_valid),
    .sched_engine_start_ready(sched_engine_start_ready),
    .sched_engine_start_req  (sched_engine_start_req),
    .sched_engine_abort      (sched_engine_abort),
    .engine_sched_pass_start (engine_sched_pass_start),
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
    .sched_tp_start_req      (sched_tp_start_req),
    .tp_sched_done_valid     (tp_sched_done_valid),
    .tp_sched_done_ready     (tp_sched_done_ready),
    .tp_sched_done_result    (tp_sched_done_result),
    .tp_taken                (tp_taken),
    .tp_turned_away          (tp_turned_away),
    .tp_push                 (tp_push),
    .tp_push_req             (tp_push_req),
    .tp_flush_pop            (tp_flush_pop),
    .tp_count_q              (tp_count_q),
    .handover_fire           (handover_fire),
    .soft_rob_valid          (soft_rob_valid),
    .soft_rob_result         (soft_rob_result),
    .sched_ret_free_valid    (sched_ret_free_valid),
    .sched_ret_free_slot     (sched_ret_free_slot),
    .flush_abort             (flush_abort),
    .flush_pop               (flush_pop),
    .engine_sched_dma_fire   (engine_sched_dma_fire),
    .engine_sched_dma_last   (engine_sched_dma_last),
    .word_escalated          (word_escalated),
    .word_timeout            (word_timeout),
    .queue_count_q           (queue_count_q),
    .queue_q                 (queue_q),
    .queue_rd_ptr_q          (queue_rd_ptr_q),
    .tp_queue_q              (tp_queue_q),
    .tp_rd_ptr_q             (tp_rd_ptr_q),
    .eng_state_q             (eng_state_q),
    .abort_q                 (abort_q),
    .comp_valid_q            (comp_valid_q),
    .comp_grant              (comp_grant),
    .comp_result_q           (comp_result_q),
    .rr_next_q               (rr_next_q),
    .grant_src               (grant_src),
    .grant_any               (grant_any),
    .rob_valid_q             (rob_valid_q)
);

/* verilator lint_on SYNCASYNCNET */
