// Proof harness for cbt_esc_sched with abstract soft engines
module cbt_esc_sched_formal
  import cbt_pkg::*;
#(
    parameter  int unsigned ENGINES       = 2,
    parameter  int unsigned QUEUE_DEPTH   = 2,
    parameter  int unsigned IDS           = 16,
    parameter  int unsigned WATCHDOG_MAX  = 3,
    parameter  int unsigned ABORT_CYCLES  = 16,
    localparam int unsigned SOURCES       = ENGINES + 1,
    localparam int unsigned ID_W          = $clog2(IDS),
    localparam int unsigned QUEUE_PTR_W   = $clog2(QUEUE_DEPTH),
    localparam int unsigned ORDER_W       = 4,
    localparam int unsigned AGE_W         = 6
) (
    input logic                             clk,
    input logic         [             23:0] watchdog,
    // correction stream
    input logic                             correct_esc_valid,
    input esc_req_t                         correct_esc_req,
    // engines
    input logic         [      ENGINES-1:0] sched_engine_start_ready,
    input logic         [      ENGINES-1:0] engine_sched_pass_start,
    input logic         [      ENGINES-1:0] engine_sched_dma_fire,
    input logic         [      ENGINES-1:0] engine_sched_dma_last,
    input logic         [      ENGINES-1:0] engine_sched_done_valid,
    input word_result_t [      ENGINES-1:0] engine_sched_done_result,
    input logic                             flush_abort
);

  localparam logic [AGE_W-1:0] ABORT_READY = AGE_W'(ABORT_CYCLES);

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under proof

  logic                                   correct_esc_ready;
  logic         [          ENGINES-1:0]   sched_engine_start_valid;
  esc_req_t     [          ENGINES-1:0]   sched_engine_start_req;
  logic         [          ENGINES-1:0]   sched_engine_abort;
  logic         [          ENGINES-1:0]   engine_sched_done_ready;
  logic                                   soft_rob_valid;
  word_result_t                           soft_rob_result;
  logic                                   sched_ret_free_valid;
  logic         [       RET_SLOT_W-1:0]   sched_ret_free_slot;
  logic                                   word_escalated;
  logic                                   word_timeout;

  cbt_esc_sched #(
      .ENGINES    (ENGINES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_sched (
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
      .engine_sched_dma_fire   (engine_sched_dma_fire),
      .engine_sched_dma_last   (engine_sched_dma_last),
      .engine_sched_done_valid (engine_sched_done_valid),
      .engine_sched_done_ready (engine_sched_done_ready),
      .engine_sched_done_result(engine_sched_done_result),
      .soft_rob_valid          (soft_rob_valid),
      .soft_rob_result         (soft_rob_result),
      .sched_ret_free_valid    (sched_ret_free_valid),
      .sched_ret_free_slot     (sched_ret_free_slot),
      .flush_abort             (flush_abort),
      .word_escalated          (word_escalated),
      .word_timeout            (word_timeout)
  );

  // Handshakes

  logic                 accept;
  logic                 bypass;
  logic                 queue_pop;
  logic [ ENGINES-1:0]  start_fire;
  logic [ ENGINES-1:0]  done_fire;
  logic [    ID_W-1:0]  accept_id;
  logic [    ID_W-1:0]  result_id;
  logic [    ID_W-1:0]  head_id;

  assign accept     = correct_esc_valid && correct_esc_ready;
  assign bypass     = accept && (u_sched.queue_count_q == QUEUE_DEPTH);
  assign queue_pop  = (start_fire != '0) || u_sched.flush_pop;
  assign start_fire = sched_engine_start_valid & sched_engine_start_ready;
  assign done_fire  = engine_sched_done_valid & engine_sched_done_ready;
  assign accept_id  = ID_W'(correct_esc_req.ctx.rob_idx);
  assign result_id  = ID_W'(soft_rob_result.rob_idx);
  assign head_id    = ID_W'(u_sched.queue_head.ctx.rob_idx);

  // Abstract engines
  // An engine is busy from its start handshake to its done handshake or,
  // after an abort pulse, to its first start_ready. Pass starts, data bytes
  // and done beats come only while it runs, a done beat is held until taken,
  // and start_ready comes at most ABORT_CYCLES cycles after the pulse. The
  // top level masks the byte stream in the abort cycle.

  logic [ENGINES-1:0]            busy_q;
  logic [ENGINES-1:0][ID_W-1:0]  busy_id_q;
  logic [ENGINES-1:0]            aborting_q;
  logic [ENGINES-1:0][AGE_W-1:0] abort_age_q;
  logic [ENGINES-1:0]            abort_end;
  logic [ENGINES-1:0]            running;
  logic [ENGINES-1:0]            done_wait_q;
  logic [ENGINES-1:0]            ready_q;

  // Watchdog view: a pass open since its start with no byte or done beat
  logic [ENGINES-1:0]            pass_open_q;
  logic [ENGINES-1:0][     24:0] pass_age_q;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign abort_end[e] = aborting_q[e] && sched_engine_start_ready[e];
    assign running[e]   = busy_q[e] && !aborting_q[e];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[e]      <= 1'b0;
        busy_id_q[e]   <= '0;
        aborting_q[e]  <= 1'b0;
        abort_age_q[e] <= '0;
        done_wait_q[e] <= 1'b0;
        pass_open_q[e] <= 1'b0;
        pass_age_q[e]  <= '0;
      end else begin
        if (start_fire[e]) begin
          busy_q[e]    <= 1'b1;
          busy_id_q[e] <= ID_W'(sched_engine_start_req[e].ctx.rob_idx);
        end else if (done_fire[e] || abort_end[e]) begin
          busy_q[e] <= 1'b0;
        end

        if (sched_engine_abort[e]) begin
          aborting_q[e]  <= 1'b1;
          abort_age_q[e] <= AGE_W'(1);
        end else if (abort_end[e]) begin
          aborting_q[e] <= 1'b0;
        end else if (aborting_q[e] && (abort_age_q[e] != '1)) begin
          abort_age_q[e] <= abort_age_q[e] + 1'b1;
        end

        done_wait_q[e] <= engine_sched_done_valid[e] && !done_fire[e] && !sched_engine_abort[e];

        if (start_fire[e] || done_fire[e] || sched_engine_abort[e]) begin
          pass_open_q[e] <= 1'b0;
        end else if (engine_sched_pass_start[e] && running[e] && !sched_engine_abort[e]) begin
          pass_open_q[e] <= 1'b1;
          pass_age_q[e]  <= 25'd1;
        end else if (engine_sched_dma_fire[e] || engine_sched_done_valid[e]) begin
          pass_open_q[e] <= 1'b0;
        end else if (pass_open_q[e] && (pass_age_q[e] != '1)) begin
          pass_age_q[e] <= pass_age_q[e] + 1'b1;
        end
      end
    end

    a_pass_running :
    assume property (@(posedge clk) !rst_n || !engine_sched_pass_start[e] || running[e]);

    a_done_running :
    assume property (@(posedge clk) !rst_n || !engine_sched_done_valid[e] || running[e]);

    a_done_hold :
    assume property (@(posedge clk) !rst_n || !done_wait_q[e] || engine_sched_done_valid[e] ||
                     sched_engine_abort[e]);

    a_dma_running :
    assume property (@(posedge clk) !rst_n || !engine_sched_dma_fire[e] ||
                     (running[e] && !sched_engine_abort[e]));

    a_dma_last :
    assume property (@(posedge clk) !engine_sched_dma_last[e] || engine_sched_dma_fire[e]);

    // an idle engine keeps start_ready until it is started
    always_ff @(posedge clk) begin
      ready_q[e] <= sched_engine_start_ready[e] && !start_fire[e] && (!busy_q[e] || abort_end[e]);
    end

    a_ready_hold :
    assume property (@(posedge clk) !rst_n || !ready_q[e] || sched_engine_start_ready[e]);

    a_done_soft :
    assume property (@(posedge clk) !engine_sched_done_valid[e] ||
                     ((engine_sched_done_result[e].path == PATH_SOFT) &&
                      (engine_sched_done_result[e].status != STATUS_ABORTED)));

    a_abort_idle :
    assume property (@(posedge clk) !rst_n || !aborting_q[e] ||
                     (abort_age_q[e] < ABORT_READY) || sched_engine_start_ready[e]);
  end

  // Correction stream
  // A request names a word and a retention slot that no word held here
  // uses, from a window of IDS words, and the watchdog setting is held.

  logic [IDS-1:0]                 held_q;
  logic [IDS-1:0][RET_SLOT_W-1:0] slot_q;
  logic [IDS-1:0]                 bypassed_q;
  logic [IDS-1:0][ORDER_W-1:0]    order_q;
  logic [ORDER_W-1:0]             queued_count_q;
  logic [ORDER_W-1:0]             popped_count_q;
  logic                           slot_in_use;

  always_comb begin
    slot_in_use = 1'b0;
    for (int i = 0; i < IDS; i++) begin
      if (held_q[i] && (slot_q[i] == correct_esc_req.ctx.ret_slot)) slot_in_use = 1'b1;
    end
  end

  a_req_window :
  assume property (@(posedge clk) !correct_esc_valid ||
                   (32'(correct_esc_req.ctx.rob_idx) < IDS));

  a_req_new :
  assume property (@(posedge clk) !correct_esc_valid || (!held_q[accept_id] && !slot_in_use));

  logic [23:0] watchdog_q;

  always_ff @(posedge clk) begin
    watchdog_q <= watchdog;
  end

  a_watchdog :
  assume property (@(posedge clk) (watchdog != '0) && (32'(watchdog) <= WATCHDOG_MAX) &&
                   (!started_q || (watchdog == watchdog_q)));

  // Scoreboard
  // One row per word name. A row is set at the accept and cleared by the
  // word's result. The order field numbers the queued words in accept order.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q         <= '0;
      bypassed_q     <= '0;
      queued_count_q <= '0;
      popped_count_q <= '0;
    end else begin
      if (soft_rob_valid) begin
        held_q[result_id] <= 1'b0;
      end

      if (accept) begin
        held_q[accept_id]     <= 1'b1;
        slot_q[accept_id]     <= correct_esc_req.ctx.ret_slot;
        bypassed_q[accept_id] <= bypass;
        order_q[accept_id]    <= queued_count_q;
        if (!bypass) queued_count_q <= queued_count_q + 1'b1;
      end
      if (queue_pop) popped_count_q <= popped_count_q + 1'b1;
    end
  end

  // Places that hold a word in the scheduler
  localparam int unsigned PLACES = QUEUE_DEPTH + ENGINES + SOURCES + 1;

  logic [PLACES-1:0]                 place_valid;
  logic [PLACES-1:0][ROB_IDX_W-1:0]  place_rob;
  logic [PLACES-1:0][RET_SLOT_W-1:0] place_slot;
  logic [QUEUE_DEPTH-1:0][ORDER_W-1:0] place_rank;

  // the queue depth is a power of two here, so the offset wraps by itself
  always_comb begin
    logic [QUEUE_PTR_W-1:0] offset;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      offset = QUEUE_PTR_W'(q) - u_sched.queue_rd_ptr_q;
      place_valid[q] = ORDER_W'(offset) < ORDER_W'(u_sched.queue_count_q);
      place_rob[q] = u_sched.queue_q[q].ctx.rob_idx;
      place_slot[q] = u_sched.queue_q[q].ctx.ret_slot;
      place_rank[q] = ORDER_W'(offset);
    end
    for (int e = 0; e < ENGINES; e++) begin
      place_valid[QUEUE_DEPTH+e] = (u_sched.eng_state_q[e] != 2'd0);
      place_rob[QUEUE_DEPTH+e] = u_sched.eng_ctx_q[e].rob_idx;
      place_slot[QUEUE_DEPTH+e] = u_sched.eng_ctx_q[e].ret_slot;
    end
    for (int s = 0; s < SOURCES; s++) begin
      place_valid[QUEUE_DEPTH+ENGINES+s] = u_sched.comp_valid_q[s];
      place_rob[QUEUE_DEPTH+ENGINES+s] = u_sched.comp_result_q[s].rob_idx;
      place_slot[QUEUE_DEPTH+ENGINES+s] = u_sched.comp_result_q[s].ret_slot;
    end
    place_valid[PLACES-1] = u_sched.rob_valid_q;
    place_rob[PLACES-1] = u_sched.rob_result_q.rob_idx;
    place_slot[PLACES-1] = u_sched.rob_result_q.ret_slot;
  end

  // Each word held here sits in exactly one place, and every place holds a
  // held word with its own slot
  logic [IDS-1:0] located_once;
  logic [IDS-1:0] located_twice;
  logic           place_ok;

  always_comb begin
    located_once  = '0;
    located_twice = '0;
    place_ok      = 1'b1;
    for (int p = 0; p < PLACES; p++) begin
      if (place_valid[p]) begin
        if (32'(place_rob[p]) >= IDS) begin
          place_ok = 1'b0;
        end else begin
          if (located_once[ID_W'(place_rob[p])]) located_twice[ID_W'(place_rob[p])] = 1'b1;
          located_once[ID_W'(place_rob[p])] = 1'b1;
          if (place_slot[p] != slot_q[ID_W'(place_rob[p])]) place_ok = 1'b0;
        end
      end
    end
  end

  // Properties

  // Nothing lost or duplicated inside
  p_located :
  assert property (@(posedge clk) !rst_n || ((located_once == held_q) && (located_twice == '0)));

  p_place_fields :
  assert property (@(posedge clk) !rst_n || place_ok);

  // Every result is of a held word, so each accepted word completes once
  p_result_once :
  assert property (@(posedge clk) !rst_n || !soft_rob_valid ||
                   ((32'(soft_rob_result.rob_idx) < IDS) && held_q[result_id]));

  p_release :
  assert property (@(posedge clk) !rst_n || (sched_ret_free_valid == soft_rob_valid) &&
                   (!soft_rob_valid || (sched_ret_free_slot == slot_q[result_id])));

  // Bypass exactly for the words taken into a full queue
  p_bypass_path :
  assert property (@(posedge clk) !rst_n || !soft_rob_valid ||
                   (bypassed_q[result_id] == (soft_rob_result.path == PATH_BYPASS)));

  // Dispatch and the flush drain take the queue in accept order
  p_order :
  assert property (@(posedge clk) !rst_n || !queue_pop || (order_q[head_id] == popped_count_q));

  logic flush_q;

  always_ff @(posedge clk) begin
    flush_q <= flush_abort;
  end

  // Watchdog: the abort pulse comes exactly one cycle after a pass has run
  // WATCHDOG cycles with no pass start, byte or done beat
  // A word goes only to an engine that is idle in the engines' own view
  p_dispatch_idle :
  assert property (@(posedge clk) !rst_n || ((sched_engine_start_valid & busy_q) == '0));

  for (genvar e = 0; e < ENGINES; e++) begin : g_bound
    p_watchdog_due :
    assert property (@(posedge clk) !rst_n || !pass_open_q[e] ||
                     (pass_age_q[e] != 25'(watchdog) + 1'b1) || sched_engine_abort[e]);

    p_watchdog_only :
    assert property (@(posedge clk) !rst_n || !sched_engine_abort[e] || flush_q ||
                     (pass_open_q[e] && (pass_age_q[e] == 25'(watchdog) + 1'b1)));
  end

  // Round robin: a full completion register waits at most SOURCES - 1
  // cycles for its grant
  logic [SOURCES-1:0][AGE_W-1:0] comp_wait_q;

  always_ff @(posedge clk) begin
    for (int src = 0; src < SOURCES; src++) begin
      if (!rst_n || !u_sched.comp_valid_q[src] || u_sched.comp_grant[src]) begin
        comp_wait_q[src] <= '0;
      end else if (comp_wait_q[src] != '1) begin
        comp_wait_q[src] <= comp_wait_q[src] + 1'b1;
      end
    end
  end

  for (genvar src = 0; src < SOURCES; src++) begin : g_fair
    p_grant_wait :
    assert property (@(posedge clk) !rst_n || (comp_wait_q[src] < AGE_W'(SOURCES)));
  end

  // Completion paths. A done beat or a bypass word is in its completion
  // register in the next cycle, and an aborted word leaves its engine at
  // most ABORT_CYCLES cycles after the pulse. With the grant wait above and
  // the output register, a result follows a done handshake or a bypass
  // accept within SOURCES + 1 cycles and an abort pulse within
  // ABORT_CYCLES + SOURCES + 1 cycles.
  logic [ENGINES-1:0]           done_fire_q;
  logic [ENGINES-1:0][ID_W-1:0] done_id_q;
  logic                         bypass_q;
  logic [ID_W-1:0]              bypass_id_q;
  logic [ENGINES-1:0][AGE_W-1:0] abort_span_q;

  always_ff @(posedge clk) begin
    done_fire_q <= rst_n ? done_fire : '0;
    bypass_q    <= rst_n && bypass;
    bypass_id_q <= accept_id;
    for (int e = 0; e < ENGINES; e++) begin
      done_id_q[e] <= busy_id_q[e];
      if (!rst_n || sched_engine_abort[e]) begin
        abort_span_q[e] <= '0;
      end else if ((u_sched.eng_state_q[e] == 2'd2) && (abort_span_q[e] != '1)) begin
        abort_span_q[e] <= abort_span_q[e] + 1'b1;
      end
    end
  end

  p_bypass_register :
  assert property (@(posedge clk) !rst_n || !bypass_q || (u_sched.comp_valid_q[ENGINES] &&
                   (32'(u_sched.comp_result_q[ENGINES].rob_idx) == 32'(bypass_id_q))));

  for (genvar e = 0; e < ENGINES; e++) begin : g_complete
    p_done_register :
    assert property (@(posedge clk) !rst_n || !done_fire_q[e] || (u_sched.comp_valid_q[e] &&
                     (32'(u_sched.comp_result_q[e].rob_idx) == 32'(done_id_q[e]))));

    p_abort_leave :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] != 2'd2) ||
                     u_sched.abort_q[e] || (abort_span_q[e] < AGE_W'(ABORT_CYCLES)));
  end

`ifndef CBT_FORMAL_NO_HELPERS

  // Induction helpers
  // These tie the scheduler's engine states, watchdogs and queue to the
  // harness so that k-induction closes at a small depth. Each one is
  // proved like the rest.

  for (genvar e = 0; e < ENGINES; e++) begin : g_helper
    h_idle :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] != 2'd0) || !busy_q[e]);

    h_run :
    assert property (@(posedge clk) !rst_n || ((u_sched.eng_state_q[e] == 2'd1) ==
                     (busy_q[e] && !aborting_q[e] && !u_sched.abort_q[e])));

    h_state :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] != 2'd3));

    h_abort_pulse :
    assert property (@(posedge clk) !rst_n || !u_sched.abort_q[e] ||
                     ((u_sched.eng_state_q[e] == 2'd2) && busy_q[e] && !aborting_q[e]));

    h_aborting :
    assert property (@(posedge clk) !rst_n || !aborting_q[e] ||
                     ((u_sched.eng_state_q[e] == 2'd2) && busy_q[e] && (abort_age_q[e] != '0) &&
                      (abort_age_q[e] <= ABORT_READY) && (abort_span_q[e] + 1'b1 == abort_age_q[e])));

    h_abort_wait :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] != 2'd2) || busy_q[e] ||
                     (ready_q[e] && !u_sched.comp_valid_q[e] && (abort_span_q[e] != '0) &&
                      (abort_span_q[e] < ABORT_READY)));

    h_busy_word :
    assert property (@(posedge clk) !rst_n || !busy_q[e] ||
                     (32'(u_sched.eng_ctx_q[e].rob_idx) == 32'(busy_id_q[e])));

    h_pass :
    assert property (@(posedge clk) !rst_n || !pass_open_q[e] || u_sched.abort_q[e] ||
                     (busy_q[e] && !aborting_q[e] && u_sched.wdog_armed_q[e] &&
                      ((u_sched.eng_state_q[e] == 2'd1) ?
                       (25'(u_sched.wdog_count_q[e]) == pass_age_q[e]) :
                       (25'(u_sched.wdog_count_q[e]) + 1'b1 == pass_age_q[e]))));

    h_wdog_count :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] != 2'd1) ||
                     !u_sched.wdog_armed_q[e] || (u_sched.wdog_count_q[e] <= watchdog));

  end

  // Completion registers and the output keep the bypass mark in the path
  for (genvar p = QUEUE_DEPTH + ENGINES; p < PLACES; p++) begin : g_path
    word_result_t place_result;

    if (p == PLACES - 1) begin : g_out
      assign place_result = u_sched.rob_result_q;
    end else begin : g_comp
      assign place_result = u_sched.comp_result_q[p-QUEUE_DEPTH-ENGINES];
    end

    h_path :
    assert property (@(posedge clk) !rst_n || !place_valid[p] ||
                     (bypassed_q[ID_W'(place_rob[p])] == (place_result.path == PATH_BYPASS)));
  end


  // Queued words carry consecutive order numbers from the next one to pop
  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_queue
    h_queue_order :
    assert property (@(posedge clk) !rst_n || !place_valid[q] ||
                     ((order_q[ID_W'(place_rob[q])] == popped_count_q + place_rank[q]) &&
                      !bypassed_q[ID_W'(place_rob[q])]));
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_path
    h_engine_path :
    assert property (@(posedge clk) !rst_n || !place_valid[QUEUE_DEPTH+e] ||
                     !bypassed_q[ID_W'(place_rob[QUEUE_DEPTH+e])]);
  end

  h_queue_count :
  assert property (@(posedge clk) !rst_n || (u_sched.queue_count_q <= QUEUE_DEPTH));

  h_queue_ptrs :
  assert property (@(posedge clk) !rst_n || (u_sched.queue_wr_ptr_q ==
                   u_sched.queue_rd_ptr_q + QUEUE_PTR_W'(u_sched.queue_count_q)));

  h_queue_seq :
  assert property (@(posedge clk) !rst_n ||
                   (queued_count_q == popped_count_q + ORDER_W'(u_sched.queue_count_q)));

`endif

  // Reachability of the interesting cases
  cover property (@(posedge clk) rst_n && soft_rob_valid && (soft_rob_result.path == PATH_BYPASS));
  cover property (@(posedge clk) rst_n && word_timeout);
  cover property (@(posedge clk) rst_n && soft_rob_valid &&
                  (soft_rob_result.status == STATUS_ABORTED) &&
                  (soft_rob_result.path == PATH_SOFT));
  cover property (@(posedge clk) rst_n && soft_rob_valid &&
                  (soft_rob_result.status == STATUS_ABORTED) &&
                  (soft_rob_result.path == PATH_HARD));
  cover property (@(posedge clk) rst_n && (u_sched.comp_valid_q == '1));

endmodule
