// Proof harness for cbt_esc_sched with abstract soft engines and fallback
module cbt_esc_sched_formal
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter  int unsigned ENGINES      = 2,
    parameter  int unsigned QUEUE_DEPTH  = 2,
    parameter  int unsigned IDS          = 16,
    parameter  int unsigned WATCHDOG_MAX = 3,
    parameter  int unsigned ABORT_CYCLES = 16,
    localparam int unsigned SOURCES      = ENGINES + 2,
    localparam int unsigned TP_PTR_W     = $clog2(TP_QUEUE_DEPTH),
    localparam int unsigned ID_W         = $clog2(IDS),
    localparam int unsigned QUEUE_PTR_W  = $clog2(QUEUE_DEPTH),
    localparam int unsigned ORDER_W      = 4,
    localparam int unsigned AGE_W        = 6
) (
    input logic                       clk,
    input logic         [       23:0] watchdog,
    // correction stream
    input logic                       correct_esc_valid,
    input esc_req_t                   correct_esc_req,
    // engines
    input logic         [ENGINES-1:0] sched_engine_start_ready,
    input logic         [ENGINES-1:0] engine_sched_pass_start,
    input logic         [ENGINES-1:0] engine_sched_dma_fire,
    input logic         [ENGINES-1:0] engine_sched_dma_last,
    input logic         [ENGINES-1:0] engine_sched_done_valid,
    input word_result_t [ENGINES-1:0] engine_sched_done_result,
    // engine hand-over
    input logic         [ENGINES-1:0] engine_sched_ask_valid,
    input word_result_t [ENGINES-1:0] engine_sched_ask_result,
    input esc_req_t     [ENGINES-1:0] engine_sched_word_req,
    // fallback
    input logic                       tp_sched_start_ready,
    input logic                       tp_sched_done_valid,
    input word_result_t               tp_sched_done_result,
    input logic                       flush_abort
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

  logic                          correct_esc_ready;
  logic         [   ENGINES-1:0] sched_engine_start_valid;
  esc_req_t     [   ENGINES-1:0] sched_engine_start_req;
  logic         [   ENGINES-1:0] sched_engine_abort;
  logic         [   ENGINES-1:0] engine_sched_done_ready;
  logic                          soft_rob_valid;
  word_result_t                  soft_rob_result;
  logic                          sched_ret_free_valid;
  logic         [RET_SLOT_W-1:0] sched_ret_free_slot;
  logic                          word_escalated;
  logic                          word_timeout;
  logic                          sched_tp_start_valid;
  tp_req_t                       sched_tp_start_req;
  logic                          tp_sched_done_ready;
  logic         [   ENGINES-1:0] sched_engine_ask_done;
  logic         [   ENGINES-1:0] sched_engine_ask_taken;
  logic                          tp_taken;
  logic                          tp_turned_away;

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
      .soft_rob_valid          (soft_rob_valid),
      .soft_rob_result         (soft_rob_result),
      .sched_ret_free_valid    (sched_ret_free_valid),
      .sched_ret_free_slot     (sched_ret_free_slot),
      .flush_abort             (flush_abort),
      .word_escalated          (word_escalated),
      .word_timeout            (word_timeout),
      .tp_taken                (tp_taken),
      .tp_turned_away          (tp_turned_away)
  );

  // Handshakes

  logic               accept;
  logic               bypass;
  logic               queue_pop;
  logic [ENGINES-1:0] start_fire;
  logic [ENGINES-1:0] done_fire;
  logic [ENGINES-1:0] ask_taken;
  logic [   ID_W-1:0] accept_id;
  logic [   ID_W-1:0] result_id;
  logic [   ID_W-1:0] head_id;

  logic               queue_push;
  logic               tp_stream_push;
  logic               tp_pop;
  logic               tp_start_fire;
  logic               tp_done_fire;
  logic [   ID_W-1:0] tp_push_id;
  logic [   ID_W-1:0] tp_head_id;
  logic [   ID_W-1:0] tp_done_id;

  assign accept     = correct_esc_valid && correct_esc_ready;
  assign queue_push = accept && ((correct_esc_req.ctx.hdr.prof.user.max_list != '0) || flush_abort) &&
                      (u_sched.queue_count_q != QUEUE_DEPTH);
  // an engine's word may enter the fallback queue beside an accept
  assign tp_stream_push = accept && u_sched.stream_sel && u_sched.tp_push;
  assign bypass     = accept && !queue_push && !tp_stream_push;
  assign tp_start_fire = sched_tp_start_valid && tp_sched_start_ready;
  assign tp_done_fire = tp_sched_done_valid && tp_sched_done_ready;
  assign tp_pop     = tp_start_fire || u_sched.tp_flush_pop;
  assign tp_push_id = ID_W'(u_sched.tp_push_req.esc.ctx.rob_idx);
  assign tp_head_id = ID_W'(u_sched.tp_head.esc.ctx.rob_idx);
  assign tp_done_id = ID_W'(tp_sched_done_result.rob_idx);
  assign queue_pop  = (start_fire != '0) || u_sched.flush_pop;
  assign start_fire = sched_engine_start_valid & sched_engine_start_ready;
  assign done_fire  = engine_sched_done_valid & engine_sched_done_ready;
  assign ask_taken  = engine_sched_ask_valid & sched_engine_ask_done & sched_engine_ask_taken;
  assign accept_id  = ID_W'(correct_esc_req.ctx.rob_idx);
  assign result_id  = ID_W'(soft_rob_result.rob_idx);
  assign head_id    = ID_W'(u_sched.queue_head.ctx.rob_idx);

  // Abstract engines
  // An engine is busy from its start handshake to its done handshake, to an
  // ask the scheduler takes or, after an abort pulse, to its first
  // start_ready. Pass starts, data bytes, asks and done beats come only while
  // it runs, a done beat or an ask is held until answered, and start_ready
  // comes at most ABORT_CYCLES cycles after the pulse. The top level masks
  // the byte stream in the abort cycle. From its first start, the word
  // request the engine shows is the one it was last started with, except
  // for its flags.

  logic [ENGINES-1:0]            busy_q;
  logic [ENGINES-1:0][ ID_W-1:0] busy_id_q;
  logic [ENGINES-1:0]            aborting_q;
  logic [ENGINES-1:0][AGE_W-1:0] abort_age_q;
  logic [ENGINES-1:0]            abort_end;
  logic [ENGINES-1:0]            running;
  logic [ENGINES-1:0]            done_wait_q;
  logic [ENGINES-1:0]            ready_q;
  logic [ENGINES-1:0]            ask_wait_q;
  logic [ENGINES-1:0]            ask_answered_q;
  word_result_t [ENGINES-1:0]    ask_result_q;
  esc_req_t [ENGINES-1:0]        word_q;
  logic [ENGINES-1:0]            word_shown_q;
  logic [ENGINES-1:0]            wdog_aborted_q;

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
        word_q[e]      <= '0;
        word_shown_q[e] <= 1'b0;
        wdog_aborted_q[e] <= 1'b0;
        ask_wait_q[e]  <= 1'b0;
        ask_answered_q[e] <= 1'b0;
        aborting_q[e]  <= 1'b0;
        abort_age_q[e] <= '0;
        done_wait_q[e] <= 1'b0;
        pass_open_q[e] <= 1'b0;
        pass_age_q[e]  <= '0;
      end else begin
        if (start_fire[e]) begin
          busy_q[e]    <= 1'b1;
          busy_id_q[e] <= ID_W'(sched_engine_start_req[e].ctx.rob_idx);
        end else if (done_fire[e] || ask_taken[e] || abort_end[e]) begin
          busy_q[e] <= 1'b0;
        end
        if (start_fire[e]) begin
          word_q[e]       <= sched_engine_start_req[e];
          word_shown_q[e] <= 1'b1;
        end

        // a watchdog abort, not a flush
        if (start_fire[e]) begin
          wdog_aborted_q[e] <= 1'b0;
        end else if (sched_engine_abort[e]) begin
          wdog_aborted_q[e] <= pass_open_q[e] && (pass_age_q[e] == 25'(watchdog) + 1'b1);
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
        ask_wait_q[e] <= engine_sched_ask_valid[e] && !sched_engine_ask_done[e] &&
            !sched_engine_abort[e];
        ask_answered_q[e] <= engine_sched_ask_valid[e] && sched_engine_ask_done[e];
        ask_result_q[e] <= engine_sched_ask_result[e];

        if (start_fire[e] || done_fire[e] || sched_engine_abort[e]) begin
          pass_open_q[e] <= 1'b0;
        end else if (engine_sched_pass_start[e] && running[e] && !sched_engine_abort[e]) begin
          pass_open_q[e] <= 1'b1;
          pass_age_q[e]  <= 25'd1;
        end else if (engine_sched_dma_fire[e] || engine_sched_done_valid[e] ||
                     engine_sched_ask_valid[e]) begin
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

    // an ask comes alone, from a running engine, and is held until answered
    a_ask_running :
    assume property (@(posedge clk) !rst_n || !engine_sched_ask_valid[e] ||
                     (running[e] && !engine_sched_pass_start[e] && !engine_sched_dma_fire[e] &&
                      !engine_sched_done_valid[e]));

    a_ask_hold :
    assume property (@(posedge clk) !rst_n || !ask_wait_q[e] ||
                     (engine_sched_ask_valid[e] && (engine_sched_ask_result[e] == ask_result_q[e])));

    a_ask_answered :
    assume property (@(posedge clk) !rst_n || !ask_answered_q[e] || !engine_sched_ask_valid[e]);

    a_word_req :
    assume property (@(posedge clk) !rst_n || !word_shown_q[e] ||
                     ((engine_sched_word_req[e].ctx == word_q[e].ctx) &&
                      (engine_sched_word_req[e].syndromes == word_q[e].syndromes) &&
                      (engine_sched_word_req[e].reason == word_q[e].reason) &&
                      (engine_sched_word_req[e].corrected == word_q[e].corrected) &&
                      (engine_sched_word_req[e].erasures == word_q[e].erasures)));
  end

  // Correction stream
  // A request names a word and a retention slot that no word held here
  // uses, from a window of IDS words, and the watchdog setting is held.

  logic [    IDS-1:0]                 held_q;
  logic [    IDS-1:0][RET_SLOT_W-1:0] slot_q;
  logic [    IDS-1:0]                 bypassed_q;
  logic [    IDS-1:0][   ORDER_W-1:0] order_q;
  logic [ORDER_W-1:0]                 queued_count_q;
  logic [ORDER_W-1:0]                 popped_count_q;
  logic [    IDS-1:0][   ORDER_W-1:0] tp_order_q;
  logic [ORDER_W-1:0]                 tp_queued_count_q;
  logic [ORDER_W-1:0]                 tp_popped_count_q;
  logic [    IDS-1:0]                 tp_held_q;
  logic [    IDS-1:0]                 tp_entered_q;
  logic                               slot_in_use;
  logic [(1 << RET_SLOT_W)-1:0]       slot_owned_q;
  logic [(1 << RET_SLOT_W)-1:0][ID_W-1:0] slot_word_q;

  always_comb begin
    slot_in_use = 1'b0;
    for (int i = 0; i < IDS; i++) begin
      if (held_q[i] && (slot_q[i] == correct_esc_req.ctx.ret_slot)) slot_in_use = 1'b1;
    end
  end

  a_req_window :
  assume property (@(posedge clk) !correct_esc_valid || (32'(correct_esc_req.ctx.rob_idx) < IDS));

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
  // word's result. The order fields number the words of each queue in entry
  // order. A retention slot is owned from the accept to its release.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q         <= '0;
      bypassed_q     <= '0;
      queued_count_q <= '0;
      popped_count_q <= '0;
      tp_queued_count_q <= '0;
      tp_popped_count_q <= '0;
      tp_held_q      <= '0;
      tp_entered_q   <= '0;
      slot_owned_q   <= '0;
    end else begin
      if (sched_ret_free_valid) slot_owned_q[sched_ret_free_slot] <= 1'b0;
      if (accept) begin
        slot_owned_q[correct_esc_req.ctx.ret_slot] <= 1'b1;
        slot_word_q[correct_esc_req.ctx.ret_slot]  <= accept_id;
      end

      if (soft_rob_valid) begin
        held_q[result_id] <= 1'b0;
      end

      if (accept) begin
        held_q[accept_id]     <= 1'b1;
        slot_q[accept_id]     <= correct_esc_req.ctx.ret_slot;
        bypassed_q[accept_id] <= bypass;
        order_q[accept_id]    <= queued_count_q;
        tp_entered_q[accept_id] <= tp_stream_push;
        if (queue_push) queued_count_q <= queued_count_q + 1'b1;
      end
      if (queue_pop) popped_count_q <= popped_count_q + 1'b1;
      if (u_sched.tp_push) begin
        tp_entered_q[tp_push_id] <= 1'b1;
        tp_order_q[tp_push_id] <= tp_queued_count_q;
        tp_queued_count_q      <= tp_queued_count_q + 1'b1;
      end
      if (tp_pop) tp_popped_count_q <= tp_popped_count_q + 1'b1;
      if (tp_done_fire) tp_held_q[tp_done_id] <= 1'b0;
      if (tp_start_fire) tp_held_q[tp_head_id] <= 1'b1;
    end
  end

  // Abstract fallback: a result names a word it was given, with its slot,
  // on the soft path with a route, and is held until taken
  logic tp_done_wait_q;
  word_result_t tp_done_result_q;

  always_ff @(posedge clk) begin
    tp_done_wait_q   <= rst_n && tp_sched_done_valid && !tp_done_fire;
    tp_done_result_q <= tp_sched_done_result;
  end

  a_tp_done_word :
  assume property (@(posedge clk) !rst_n || !tp_sched_done_valid ||
                   (tp_held_q[tp_done_id] && (32'(tp_sched_done_result.rob_idx) < IDS) &&
                    (tp_sched_done_result.ret_slot == slot_q[tp_done_id]) &&
                    (tp_sched_done_result.path == PATH_SOFT) &&
                    (tp_sched_done_result.tp_route != TP_ROUTE_NONE)));

  a_tp_done_hold :
  assume property (@(posedge clk) !rst_n || !tp_done_wait_q ||
                   (tp_sched_done_valid && (tp_sched_done_result == tp_done_result_q)));

  // Places that hold a word in the scheduler
  localparam int unsigned TP_BASE = QUEUE_DEPTH + ENGINES + SOURCES + 1;
  localparam int unsigned PLACES = TP_BASE + TP_QUEUE_DEPTH;

  logic [     PLACES-1:0]                 place_valid;
  logic [     PLACES-1:0][ ROB_IDX_W-1:0] place_rob;
  logic [     PLACES-1:0][RET_SLOT_W-1:0] place_slot;
  logic [QUEUE_DEPTH-1:0][   ORDER_W-1:0] place_rank;
  logic [TP_QUEUE_DEPTH-1:0][ORDER_W-1:0] tp_rank;

  // the queue depth is a power of two here, so the offset wraps by itself
  always_comb begin
    logic [QUEUE_PTR_W-1:0] offset;
    logic [TP_PTR_W-1:0] tp_offset;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      offset = QUEUE_PTR_W'(q) - u_sched.queue_rd_ptr_q;
      place_valid[q] = ORDER_W'(offset) < ORDER_W'(u_sched.queue_count_q);
      place_rob[q] = u_sched.queue_q[q].ctx.rob_idx;
      place_slot[q] = u_sched.queue_q[q].ctx.ret_slot;
      place_rank[q] = ORDER_W'(offset);
    end
    for (int e = 0; e < ENGINES; e++) begin
      place_valid[QUEUE_DEPTH+e] = (u_sched.eng_state_q[e] != 2'd0);
      place_rob[QUEUE_DEPTH+e]   = u_sched.eng_ctx_q[e].rob_idx;
      place_slot[QUEUE_DEPTH+e]  = u_sched.eng_ctx_q[e].ret_slot;
    end
    for (int s = 0; s < SOURCES; s++) begin
      place_valid[QUEUE_DEPTH+ENGINES+s] = u_sched.comp_valid_q[s];
      place_rob[QUEUE_DEPTH+ENGINES+s]   = u_sched.comp_result_q[s].rob_idx;
      place_slot[QUEUE_DEPTH+ENGINES+s]  = u_sched.comp_result_q[s].ret_slot;
    end
    place_valid[TP_BASE-1] = u_sched.rob_valid_q;
    place_rob[TP_BASE-1]   = u_sched.rob_result_q.rob_idx;
    place_slot[TP_BASE-1]  = u_sched.rob_result_q.ret_slot;
    for (int q = 0; q < TP_QUEUE_DEPTH; q++) begin
      tp_offset = TP_PTR_W'(q) - u_sched.tp_rd_ptr_q;
      place_valid[TP_BASE+q] = ORDER_W'(tp_offset) < ORDER_W'(u_sched.tp_count_q);
      place_rob[TP_BASE+q]   = u_sched.tp_queue_q[q].esc.ctx.rob_idx;
      place_slot[TP_BASE+q]  = u_sched.tp_queue_q[q].esc.ctx.ret_slot;
      tp_rank[q]             = ORDER_W'(tp_offset);
    end
  end

  // Each word held here sits in exactly one place (the fallback counts as
  // one), and every place holds a held word with its own slot
  logic [IDS-1:0] located_once;
  logic [IDS-1:0] located_twice;
  logic           place_ok;

  always_comb begin
    located_once  = tp_held_q;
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

  // Owners of the retention slots: the places above and the fallback's
  // words. Every owner's slot is owned and names the owner's word in the
  // slot table, and every owned slot names a held word that carries it. With
  // p_located, which puts every held word in exactly one place, each owned
  // slot then has exactly one owner. With a count of owners per slot the
  // induction step had no result after 15 minutes.
  localparam int unsigned OWNERS = PLACES + IDS;
  localparam int unsigned SLOTS = 1 << RET_SLOT_W;

  logic [OWNERS-1:0]                 owner_valid;
  logic [OWNERS-1:0][RET_SLOT_W-1:0] owner_slot;
  logic [OWNERS-1:0][      ID_W-1:0] owner_word;
  logic                              slot_owner_ok;

  always_comb begin
    for (int p = 0; p < PLACES; p++) begin
      owner_valid[p] = place_valid[p];
      owner_slot[p]  = place_slot[p];
      owner_word[p]  = ID_W'(place_rob[p]);
    end
    for (int i = 0; i < IDS; i++) begin
      owner_valid[PLACES+i] = tp_held_q[i];
      owner_slot[PLACES+i]  = slot_q[i];
      owner_word[PLACES+i]  = ID_W'(i);
    end
    slot_owner_ok = 1'b1;
    for (int o = 0; o < OWNERS; o++) begin
      if (owner_valid[o] && !(slot_owned_q[owner_slot[o]] &&
                              (slot_word_q[owner_slot[o]] == owner_word[o]))) begin
        slot_owner_ok = 1'b0;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_owned_q[slot] && !(held_q[slot_word_q[slot]] &&
                                  (slot_q[slot_word_q[slot]] == RET_SLOT_W'(slot)))) begin
        slot_owner_ok = 1'b0;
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

  // The fallback and the flush drain take the fallback queue in entry order
  p_tp_order :
  assert property (@(posedge clk) !rst_n || !tp_pop || (tp_order_q[tp_head_id] == tp_popped_count_q));

  p_tp_fresh :
  assert property (@(posedge clk) !rst_n || !tp_start_fire || !tp_held_q[tp_head_id]);

  // A fallback result carries its route, and only a word that entered the
  // fallback queue carries one
  p_tp_route :
  assert property (@(posedge clk) !rst_n || !soft_rob_valid ||
                   (tp_entered_q[result_id] == (soft_rob_result.tp_route != TP_ROUTE_NONE)));

  // With p_located, a retention slot has exactly one owner from the accept
  // to its release, and none after it
  p_slot_owner :
  assert property (@(posedge clk) !rst_n || slot_owner_ok);

  // A word enters the fallback queue from the stream on its bypass or
  // list-size-0 route, or from its engine on the engine route with TP_ETA
  // 1 or more, when the scheduler takes its ask or after a watchdog abort
  // (never a flush abort)
  logic [ENGINES-1:0] engine_entry;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      engine_entry[e] = (u_sched.eng_state_q[e] != 2'd0) && (busy_id_q[e] == tp_push_id) &&
          (ask_taken[e] || (wdog_aborted_q[e] && (abort_end[e] || !busy_q[e])));
    end
  end

  p_tp_entry :
  assert property (@(posedge clk) !rst_n || !u_sched.tp_push ||
                   (tp_stream_push ? ((tp_push_id == accept_id) &&
                                      (u_sched.tp_push_req.route inside {TP_ROUTE_BYPASS, TP_ROUTE_LIST0})) :
                                     ((engine_entry != '0) && (u_sched.tp_push_req.eta != '0) &&
                                      (u_sched.tp_push_req.route == TP_ROUTE_ENGINE))));

  // A taken ask moves the engine's word into the fallback queue
  p_ask_entry :
  assert property (@(posedge clk) !rst_n || (ask_taken == '0) ||
                   (u_sched.tp_push && !tp_stream_push && ((ask_taken & engine_entry) != '0)));

  // Nothing enters the fallback queue or starts in the fallback during a flush
  p_tp_flush :
  assert property (@(posedge clk) !rst_n || !flush_abort || (!u_sched.tp_push && !sched_tp_start_valid));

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
  // most ABORT_CYCLES + ENGINES - 1 cycles after the pulse. With the grant
  // wait above and the output register, a result follows a done handshake or
  // a bypass accept within SOURCES + 1 cycles and an abort pulse within
  // ABORT_CYCLES + ENGINES + SOURCES cycles.
  logic [ENGINES-1:0]            done_fire_q;
  logic [ENGINES-1:0][ ID_W-1:0] done_id_q;
  logic                          bypass_q;
  logic [   ID_W-1:0]            bypass_id_q;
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
  assert property (@(posedge clk) !rst_n || !bypass_q || (u_sched.comp_valid_q[ENGINES+1] &&
                   (32'(u_sched.comp_result_q[ENGINES+1].rob_idx) == 32'(bypass_id_q))));

  for (genvar e = 0; e < ENGINES; e++) begin : g_complete
    p_done_register :
    assert property (@(posedge clk) !rst_n || !done_fire_q[e] || (u_sched.comp_valid_q[e] &&
                     (32'(u_sched.comp_result_q[e].rob_idx) == 32'(done_id_q[e]))));

    // An engine whose abort ends beside a lower engine's can wait a cycle
    // per lower engine for its hand-over
    p_abort_leave :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] != 2'd2) ||
                     u_sched.abort_q[e] || (abort_span_q[e] < AGE_W'(ABORT_CYCLES + ENGINES - 1)));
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
                      (abort_span_q[e] < ABORT_READY + AGE_W'(ENGINES - 1))));

    h_engine_word :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] == 2'd0) ||
                     (32'(u_sched.eng_ctx_q[e].rob_idx) == 32'(busy_id_q[e])));

    h_word_copy :
    assert property (@(posedge clk) !rst_n || ((32'(word_q[e].ctx.rob_idx) == 32'(busy_id_q[e])) &&
                     ((u_sched.eng_state_q[e] == 2'd0) ||
                      (word_shown_q[e] && (word_q[e].ctx.ret_slot == u_sched.eng_ctx_q[e].ret_slot)))));

    h_busy_word :
    assert property (@(posedge clk) !rst_n || !busy_q[e] ||
                     (32'(u_sched.eng_ctx_q[e].rob_idx) == 32'(busy_id_q[e])));

    h_pass :
    assert property (@(posedge clk) !rst_n || !pass_open_q[e] || u_sched.abort_q[e] ||
                     (busy_q[e] && !aborting_q[e] && u_sched.wdog_armed_q[e] &&
                      ((u_sched.eng_state_q[e] == 2'd1) ?
                       (25'(u_sched.wdog_count_q[e]) == pass_age_q[e]) :
                       (25'(u_sched.wdog_count_q[e]) + 1'b1 == pass_age_q[e]))));

    // a word is handed over after a watchdog abort and completed here after a flush
    h_flushed :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] == 2'd0) ||
                     ((u_sched.eng_state_q[e] == 2'd1) ? !u_sched.flushed_q[e] :
                      u_sched.flushed_q[e] == (u_sched.abort_q[e] ?
                      !(pass_open_q[e] && (pass_age_q[e] == 25'(watchdog) + 1'b1)) :
                      !wdog_aborted_q[e])));

    h_wdog_count :
    assert property (@(posedge clk) !rst_n || (u_sched.eng_state_q[e] != 2'd1) ||
                     !u_sched.wdog_armed_q[e] || (u_sched.wdog_count_q[e] <= watchdog));

  end

  // Round robin: each cycle a full register is passed over, the grant
  // pointer moves at least one source closer to it
  for (genvar src = 0; src < SOURCES; src++) begin : g_rr
    logic [31:0] rr_distance;

    assign rr_distance = (src >= 32'(u_sched.rr_next_q)) ? src - 32'(u_sched.rr_next_q) :
        src + SOURCES - 32'(u_sched.rr_next_q);

    h_grant_order :
    assert property (@(posedge clk) !rst_n || !u_sched.comp_valid_q[src] ||
                     (32'(comp_wait_q[src]) + rr_distance < SOURCES));
  end

  // Completion registers and the output keep the bypass mark in the path
  for (genvar p = QUEUE_DEPTH + ENGINES; p < TP_BASE; p++) begin : g_path
    word_result_t place_result;

    if (p == TP_BASE - 1) begin : g_out
      assign place_result = u_sched.rob_result_q;
    end else begin : g_comp
      assign place_result = u_sched.comp_result_q[p-QUEUE_DEPTH-ENGINES];
    end

    h_path :
    assert property (@(posedge clk) !rst_n || !place_valid[p] ||
                     (bypassed_q[ID_W'(place_rob[p])] == (place_result.path == PATH_BYPASS)));

    h_route :
    assert property (@(posedge clk) !rst_n || !place_valid[p] ||
                     (tp_entered_q[ID_W'(place_rob[p])] == (place_result.tp_route != TP_ROUTE_NONE)));
  end

  // Fallback queue entries and the fallback's words entered by the stream
  for (genvar q = 0; q < TP_QUEUE_DEPTH; q++) begin : g_tp_queue
    h_tp_queue_order :
    assert property (@(posedge clk) !rst_n || !place_valid[TP_BASE+q] ||
                     ((tp_order_q[ID_W'(place_rob[TP_BASE+q])] == tp_popped_count_q + tp_rank[q]) &&
                      !bypassed_q[ID_W'(place_rob[TP_BASE+q])] &&
                      tp_entered_q[ID_W'(place_rob[TP_BASE+q])] &&
                      (u_sched.tp_queue_q[q].route != TP_ROUTE_NONE)));
  end

  h_tp_held :
  assert property (@(posedge clk) !rst_n || (((tp_held_q & ~held_q) == '0) &&
                   ((tp_held_q & bypassed_q) == '0) && ((tp_held_q & ~tp_entered_q) == '0)));

  // Every held word's slot is owned and names the word
  logic held_slots_ok;

  always_comb begin
    held_slots_ok = 1'b1;
    for (int i = 0; i < IDS; i++) begin
      if (held_q[i] && !(slot_owned_q[slot_q[i]] && (slot_word_q[slot_q[i]] == ID_W'(i)))) begin
        held_slots_ok = 1'b0;
      end
    end
  end

  h_slots :
  assert property (@(posedge clk) !rst_n || held_slots_ok);

  h_tp_count :
  assert property (@(posedge clk) !rst_n || (u_sched.tp_count_q <= TP_QUEUE_DEPTH));

  h_tp_ptrs :
  assert property (@(posedge clk) !rst_n || (u_sched.tp_wr_ptr_q ==
                   u_sched.tp_rd_ptr_q + TP_PTR_W'(u_sched.tp_count_q)));

  h_tp_seq :
  assert property (@(posedge clk) !rst_n ||
                   (tp_queued_count_q == tp_popped_count_q + ORDER_W'(u_sched.tp_count_q)));


  // Queued words carry consecutive order numbers from the next one to pop
  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_queue
    h_queue_order :
    assert property (@(posedge clk) !rst_n || !place_valid[q] ||
                     ((order_q[ID_W'(place_rob[q])] == popped_count_q + place_rank[q]) &&
                      !bypassed_q[ID_W'(place_rob[q])] && !tp_entered_q[ID_W'(place_rob[q])]));
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_path
    h_engine_path :
    assert property (@(posedge clk) !rst_n || !place_valid[QUEUE_DEPTH+e] ||
                     (!bypassed_q[ID_W'(place_rob[QUEUE_DEPTH+e])] &&
                      !tp_entered_q[ID_W'(place_rob[QUEUE_DEPTH+e])]));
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
  cover property (@(posedge clk) rst_n && soft_rob_valid && (soft_rob_result.tp_route != TP_ROUTE_NONE) &&
                  (soft_rob_result.status != STATUS_ABORTED));
  cover property (@(posedge clk) rst_n && soft_rob_valid && (soft_rob_result.tp_route != TP_ROUTE_NONE) &&
                  (soft_rob_result.status == STATUS_ABORTED) && (soft_rob_result.path == PATH_HARD));
  cover property (@(posedge clk) rst_n && tp_turned_away);
  cover property (@(posedge clk) rst_n && (ask_taken != '0));
  cover property (@(posedge clk) rst_n && ((engine_entry & ~ask_taken) != '0) && u_sched.tp_push);
  cover property (@(posedge clk) rst_n && soft_rob_valid && (soft_rob_result.tp_route == TP_ROUTE_ENGINE));

endmodule
