// Escalation scheduler. Requests from the correction stream wait in a flop
// queue and leave strictly in order, each to the lowest-indexed free soft
// engine. A watchdog per engine aborts a pass longer than WATCHDOG cycles and,
// once the engine is idle again, completes the word FAILED with the timeout
// flag. A full queue stalls the stream or, when the word's profile asks for
// bypass, completes the word at once. A second flop queue feeds the
// test-pattern fallback with bypassed words, list-size-0 words and words the
// engines give up on, one entry per cycle. Done, timeout, fallback and bypass
// completions wait in one register per source and leave one per cycle in
// round-robin order, each with the release of the word's retention slot.
// During a flush nothing is dispatched or handed over: both queues drain
// through the bypass register and running words are aborted, all ABORTED.
module cbt_esc_sched
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter int unsigned ENGINES     = 2,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] watchdog,

    // from the correction stream
    input  logic     correct_esc_valid,
    output logic     correct_esc_ready,
    input  esc_req_t correct_esc_req,

    // engines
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

    // engine hand-over
    input  logic         [ENGINES-1:0] engine_sched_ask_valid,
    input  word_result_t [ENGINES-1:0] engine_sched_ask_result,
    input  esc_req_t     [ENGINES-1:0] engine_sched_word_req,
    output logic         [ENGINES-1:0] sched_engine_ask_done,
    output logic         [ENGINES-1:0] sched_engine_ask_taken,

    // test-pattern fallback
    output logic         sched_tp_start_valid,
    input  logic         tp_sched_start_ready,
    output tp_req_t      sched_tp_start_req,
    input  logic         tp_sched_done_valid,
    output logic         tp_sched_done_ready,
    input  word_result_t tp_sched_done_result,

    // final results to the reorder buffer
    output logic         soft_rob_valid,
    output word_result_t soft_rob_result,

    // retention slot release
    output logic                  sched_ret_free_valid,
    output logic [RET_SLOT_W-1:0] sched_ret_free_slot,

    input logic flush_abort,

    // statistics
    output logic word_escalated,
    output logic word_timeout,
    output logic tp_taken,
    output logic tp_turned_away
);

  localparam int unsigned QUEUE_PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WDOG_W = 24;
  localparam int unsigned TP_PTR_W = $clog2(TP_QUEUE_DEPTH);
  localparam int unsigned TP_COUNT_W = $clog2(TP_QUEUE_DEPTH + 1);
  // completion sources: the engines, the fallback, then the bypass register
  localparam int unsigned SOURCES = ENGINES + 2;
  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned TP_SRC = ENGINES;
  localparam int unsigned BYPASS_SRC = ENGINES + 1;

  localparam logic [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_PTR_W'(QUEUE_DEPTH - 1);
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);
  localparam logic [TP_PTR_W-1:0] TP_LAST = TP_PTR_W'(TP_QUEUE_DEPTH - 1);
  localparam logic [TP_COUNT_W-1:0] TP_FULL = TP_COUNT_W'(TP_QUEUE_DEPTH);
  localparam logic [SRC_W-1:0] SRC_LAST = SRC_W'(SOURCES - 1);
  localparam logic [PASS_W-1:0] PASS_MAX = '1;

  typedef enum logic [1:0] {
    ENG_IDLE  = 2'd0,
    ENG_RUN   = 2'd1,
    ENG_ABORT = 2'd2
  } eng_state_e;

  // what the scheduler keeps of a running word
  typedef struct packed {
    logic [ROB_IDX_W-1:0]  rob_idx;
    logic [RET_SLOT_W-1:0] ret_slot;
    rec_flags_t            flags;
    logic [ERASE_CNT_W-1:0] erasures;
  } eng_ctx_t;

  // request side
  logic                                         accept_en_q;
  logic                                         queue_full;
  logic                                         req_overload;
  logic                                         req_list0;
  logic                                         req_tp_on;
  logic                                         req_engine_route;
  logic                                         req_push;
  logic                                         req_bypass;
  logic                                         flush_pop;
  esc_req_t     [  QUEUE_DEPTH-1:0]             queue_q;
  logic         [  QUEUE_PTR_W-1:0]             queue_wr_ptr_q;
  logic         [  QUEUE_PTR_W-1:0]             queue_rd_ptr_q;
  logic         [QUEUE_COUNT_W-1:0]             queue_count_q;
  logic                                         queue_head_valid;
  esc_req_t                                     queue_head;

  // fallback queue and its single entry per cycle
  tp_req_t      [TP_QUEUE_DEPTH-1:0]            tp_queue_q;
  logic         [     TP_PTR_W-1:0]             tp_wr_ptr_q;
  logic         [     TP_PTR_W-1:0]             tp_rd_ptr_q;
  logic         [   TP_COUNT_W-1:0]             tp_count_q;
  logic                                         tp_full;
  logic                                         tp_head_valid;
  tp_req_t                                      tp_head;
  logic                                         tp_start_fire;
  logic                                         tp_flush_pop;
  logic         [      ENGINES-1:0]             handover_want;
  logic         [      ENGINES-1:0]             ask_want;
  logic                                         stream_want;
  logic         [      ENGINES-1:0]             handover_sel;
  logic         [      ENGINES-1:0]             ask_sel;
  logic                                         stream_sel;
  logic                                         tp_push;
  tp_req_t                                      tp_push_req;
  logic                                         turned_away;
  logic                                         tp_taken_q;
  logic                                         turned_away_q;

  // dispatch
  logic         [      ENGINES-1:0]             eng_free;
  logic         [      ENGINES-1:0]             dispatch_sel;
  logic                                         dispatch;

  // engines
  eng_state_e   [      ENGINES-1:0]             eng_state_q;
  eng_state_e   [      ENGINES-1:0]             eng_state_d;
  eng_ctx_t     [      ENGINES-1:0]             eng_ctx_q;
  logic         [      ENGINES-1:0][PASS_W-1:0] eng_passes_q;
  logic         [      ENGINES-1:0]             wdog_armed_q;
  logic         [      ENGINES-1:0][WDOG_W-1:0] wdog_count_q;
  logic         [      ENGINES-1:0]             wdog_expire;
  logic         [      ENGINES-1:0]             abort_q;
  logic         [      ENGINES-1:0]             flush_kill;
  logic         [      ENGINES-1:0]             flushed_q;
  logic         [      ENGINES-1:0]             mid_word_q;
  logic         [      ENGINES-1:0]             mid_word_next;
  logic         [      ENGINES-1:0]             pass_seen;
  logic         [      ENGINES-1:0]             done_fire;
  logic         [      ENGINES-1:0]             timeout_fire;
  logic         [      ENGINES-1:0]             abort_end;
  logic         [      ENGINES-1:0]             handover_fire;
  logic         [      ENGINES-1:0]             ask_fire;
  logic         [      ENGINES-1:0]             ask_taken;
  logic         [      ENGINES-1:0]             engine_tp_on;

  // completion registers and arbiter
  logic         [      SOURCES-1:0]             comp_valid_q;
  word_result_t [      SOURCES-1:0]             comp_result_q;
  logic         [      SOURCES-1:0]             comp_timeout_q;
  logic         [      SOURCES-1:0]             comp_grant;
  logic         [      SOURCES-1:0]             comp_free;
  logic         [        SRC_W-1:0]             rr_next_q;
  logic         [        SRC_W-1:0]             grant_src;
  logic                                         grant_any;
  word_result_t                                 grant_result;
  logic                                         grant_timeout;

  // outputs
  logic                                         rob_valid_q;
  word_result_t                                 rob_result_q;
  logic                                         rob_timeout_q;
  logic                                         escalated_q;

  logic                                         unused_inputs;

  // Request side. Full is each queue's own state, so the stall, bypass or
  // fallback choice never waits for a dispatch in the same cycle.
  assign queue_full = (queue_count_q == QUEUE_FULL);
  assign tp_full = (tp_count_q == TP_FULL);
  assign req_overload = correct_esc_req.ctx.hdr.prof.user.overload;
  assign req_list0 = (correct_esc_req.ctx.hdr.prof.user.max_list == '0);
  assign req_tp_on = (correct_esc_req.ctx.hdr.prof.user.tp_eta != '0);

  // A list-size-0 word uses the engine queue only during a flush, where it
  // drains ABORTED with the rest
  assign req_engine_route = !req_list0 || flush_abort;
  assign stream_want = correct_esc_valid && accept_en_q && !flush_abort &&
      (req_list0 || (queue_full && req_overload && req_tp_on));

  // A flush keeps the bypass register for the queue drain, so a request
  // that meets a full queue then waits
  assign req_push = correct_esc_valid && accept_en_q && req_engine_route && !queue_full;
  assign req_bypass = correct_esc_valid && accept_en_q && !flush_abort && req_overload &&
      comp_free[BYPASS_SRC] &&
      (stream_want ? (stream_sel && tp_full) : (req_engine_route && queue_full));
  assign correct_esc_ready = req_push || req_bypass || (stream_sel && !tp_full);

  // Flush drain, the engine queue first, then the fallback queue
  assign flush_pop = flush_abort && queue_head_valid && comp_free[BYPASS_SRC];
  assign tp_flush_pop = flush_abort && !queue_head_valid && tp_head_valid && comp_free[BYPASS_SRC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
    end else if (!accept_en_q) begin
      accept_en_q <= 1'b1;
    end
  end

  // Queue pointers and occupancy
  assign queue_head_valid = (queue_count_q != '0);
  assign queue_head = queue_q[queue_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
    end else begin
      if (req_push) begin
        queue_wr_ptr_q <= (queue_wr_ptr_q == QUEUE_LAST) ? '0 : queue_wr_ptr_q + 1'b1;
      end
      if (dispatch || flush_pop) begin
        queue_rd_ptr_q <= (queue_rd_ptr_q == QUEUE_LAST) ? '0 : queue_rd_ptr_q + 1'b1;
      end
      if (req_push != (dispatch || flush_pop)) begin
        queue_count_q <= req_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  // Queue storage
  always_ff @(posedge clk) begin
    if (req_push) begin
      queue_q[queue_wr_ptr_q] <= correct_esc_req;
    end
  end

  // Fallback entry. One word per cycle, a watchdog hand-over first, then an
  // engine's ask, then the correction stream, lower engines first. The winner
  // enters when the queue has room and is turned away otherwise. The others
  // wait a cycle.
  always_comb begin
    handover_sel = '0;
    ask_sel = '0;
    stream_sel = 1'b0;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (ask_want[e]) begin
        ask_sel = '0;
        ask_sel[e] = 1'b1;
      end
    end
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (handover_want[e]) begin
        handover_sel = '0;
        handover_sel[e] = 1'b1;
      end
    end
    if (handover_want != '0) ask_sel = '0;
    stream_sel = stream_want && (handover_want == '0) && (ask_want == '0);
  end

  assign tp_push = !tp_full && ((handover_sel != '0) || (ask_sel != '0) || stream_sel);

  always_comb begin
    tp_push_req = '{
        esc: correct_esc_req,
        eta: correct_esc_req.ctx.hdr.prof.user.tp_eta,
        route: req_list0 ? TP_ROUTE_LIST0 : TP_ROUTE_BYPASS,
        list_size: '0,
        passes: '0
    };
    for (int e = 0; e < ENGINES; e++) begin
      if (ask_sel[e]) begin
        tp_push_req.esc = engine_sched_word_req[e];
        tp_push_req.esc.flags = engine_sched_word_req[e].flags | engine_sched_ask_result[e].flags;
        tp_push_req.list_size = engine_sched_ask_result[e].list_size;
        tp_push_req.passes = engine_sched_ask_result[e].passes;
      end
      if (handover_sel[e]) begin
        tp_push_req.esc = engine_sched_word_req[e];
        tp_push_req.esc.flags = engine_sched_word_req[e].flags | eng_ctx_q[e].flags;
        tp_push_req.list_size = '0;
        tp_push_req.passes = eng_passes_q[e];
      end
    end
    if ((ask_sel != '0) || (handover_sel != '0)) begin
      tp_push_req.eta = tp_push_req.esc.ctx.hdr.prof.user.tp_eta;
      tp_push_req.route = TP_ROUTE_ENGINE;
      tp_push_req.esc.flags.timeout = 1'b0;
    end
  end

  // Turned away: the winner found the queue full and ends without the fallback
  assign turned_away = tp_full && (((handover_sel & timeout_fire) != '0) ||
      ((ask_sel & ask_fire) != '0) || (stream_sel && req_tp_on && req_bypass));

  // Fallback queue pointers, occupancy and storage
  assign tp_head_valid = (tp_count_q != '0);
  assign tp_head = tp_queue_q[tp_rd_ptr_q];
  assign sched_tp_start_valid = tp_head_valid && !flush_abort;
  assign sched_tp_start_req = tp_head;
  assign tp_start_fire = sched_tp_start_valid && tp_sched_start_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_wr_ptr_q <= '0;
      tp_rd_ptr_q <= '0;
      tp_count_q  <= '0;
    end else begin
      if (tp_push) begin
        tp_wr_ptr_q <= (tp_wr_ptr_q == TP_LAST) ? '0 : tp_wr_ptr_q + 1'b1;
      end
      if (tp_start_fire || tp_flush_pop) begin
        tp_rd_ptr_q <= (tp_rd_ptr_q == TP_LAST) ? '0 : tp_rd_ptr_q + 1'b1;
      end
      if (tp_push != (tp_start_fire || tp_flush_pop)) begin
        tp_count_q <= tp_push ? tp_count_q + 1'b1 : tp_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tp_push) begin
      tp_queue_q[tp_wr_ptr_q] <= tp_push_req;
    end
  end

  // Dispatch: the head goes to the lowest-indexed engine that is idle here
  // and ready there
  always_comb begin
    dispatch_sel = '0;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      eng_free[e] = (eng_state_q[e] == ENG_IDLE) && sched_engine_start_ready[e];
      if (eng_free[e]) begin
        dispatch_sel = '0;
        dispatch_sel[e] = 1'b1;
      end
    end
  end

  assign dispatch = queue_head_valid && !flush_abort && (eng_free != '0);
  assign sched_engine_start_valid = (queue_head_valid && !flush_abort) ? dispatch_sel : '0;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign sched_engine_start_req[e] = queue_head;

    // Engine events
    assign engine_tp_on[e] = (engine_sched_word_req[e].ctx.hdr.prof.user.tp_eta != '0);
    assign pass_seen[e] = (eng_state_q[e] == ENG_RUN) && engine_sched_pass_start[e];
    assign engine_sched_done_ready[e] = (eng_state_q[e] == ENG_RUN) && comp_free[e];
    assign done_fire[e] = engine_sched_done_valid[e] && engine_sched_done_ready[e];
    // A pass ends at the next pass start, at the done beat or at the ask,
    // and the watchdog is disarmed by the first byte of the released word, so
    // a slow consumer can never make it cut a word in the output DMA's packer
    assign wdog_expire[e] = (eng_state_q[e] == ENG_RUN) && wdog_armed_q[e] &&
        !engine_sched_pass_start[e] && !engine_sched_done_valid[e] &&
        !engine_sched_ask_valid[e] &&
        !engine_sched_dma_fire[e] && (wdog_count_q[e] >= watchdog);
    // A flush aborts a running engine only between words of its data
    // output. The abort pulse masks the engine's byte stream at the top, so
    // no partial word is left in the output DMA's packer.
    assign mid_word_next[e] = engine_sched_dma_fire[e] ? !engine_sched_dma_last[e] : mid_word_q[e];
    assign flush_kill[e] = flush_abort && (eng_state_q[e] == ENG_RUN) && !done_fire[e] &&
        !wdog_expire[e] && !mid_word_next[e];

    // Ask of a word without a candidate. It is answered at once when the
    // fallback is off or flushing, and otherwise when it wins the entry.
    assign ask_want[e] = engine_sched_ask_valid[e] && (eng_state_q[e] == ENG_RUN) &&
        engine_tp_on[e] && !flush_abort;
    assign ask_fire[e] = engine_sched_ask_valid[e] && (eng_state_q[e] == ENG_RUN) &&
        (!ask_want[e] || ask_sel[e]);
    assign ask_taken[e] = ask_sel[e] && !tp_full;
    assign sched_engine_ask_done[e] = ask_fire[e];
    assign sched_engine_ask_taken[e] = ask_taken[e];

    // After the abort pulse, the word ends when the engine is idle again:
    // handed to the fallback after a watchdog abort, or completed here
    assign abort_end[e] = (eng_state_q[e] == ENG_ABORT) && !abort_q[e] &&
        sched_engine_start_ready[e];
    assign handover_want[e] = abort_end[e] && !flushed_q[e] && engine_tp_on[e] && !flush_abort;
    assign handover_fire[e] = handover_sel[e] && !tp_full;
    assign timeout_fire[e] = abort_end[e] && comp_free[e] && (!handover_want[e] ||
        (handover_sel[e] && tp_full));

    always_comb begin
      eng_state_d[e] = eng_state_q[e];
      case (eng_state_q[e])
        ENG_IDLE:  if (sched_engine_start_valid[e]) eng_state_d[e] = ENG_RUN;
        ENG_RUN: begin
          if (done_fire[e] || ask_taken[e]) eng_state_d[e] = ENG_IDLE;
          else if (wdog_expire[e] || flush_kill[e]) eng_state_d[e] = ENG_ABORT;
        end
        ENG_ABORT: if (timeout_fire[e] || handover_fire[e]) eng_state_d[e] = ENG_IDLE;
        default:   eng_state_d[e] = ENG_IDLE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eng_state_q[e] <= ENG_IDLE;
      end else if (eng_state_d[e] != eng_state_q[e]) begin
        eng_state_q[e] <= eng_state_d[e];
      end
    end

    // Word context, taken at dispatch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eng_ctx_q[e] <= '0;
      end else if (sched_engine_start_valid[e]) begin
        eng_ctx_q[e] <= '{
            rob_idx: queue_head.ctx.rob_idx,
            ret_slot: queue_head.ctx.ret_slot,
            flags: queue_head.flags,
            erasures: queue_head.erasures
        };
      end
    end

    // Passes started, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eng_passes_q[e] <= '0;
      end else if (sched_engine_start_valid[e]) begin
        eng_passes_q[e] <= '0;
      end else if (pass_seen[e] && (eng_passes_q[e] != PASS_MAX)) begin
        eng_passes_q[e] <= eng_passes_q[e] + 1'b1;
      end
    end

    // Watchdog: cycles since the last pass start, held while the done beat
    // waits. It stops at the expiry, so it never passes WATCHDOG.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wdog_armed_q[e] <= 1'b0;
      end else if (sched_engine_start_valid[e] || pass_seen[e] || engine_sched_dma_fire[e] ||
                   ask_fire[e]) begin
        wdog_armed_q[e] <= pass_seen[e];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wdog_count_q[e] <= '0;
      end else if (pass_seen[e]) begin
        wdog_count_q[e] <= WDOG_W'(1);
      end else if ((eng_state_q[e] == ENG_RUN) && wdog_armed_q[e] && !engine_sched_done_valid[e] &&
                   !engine_sched_ask_valid[e] && !wdog_expire[e]) begin
        wdog_count_q[e] <= wdog_count_q[e] + 1'b1;
      end
    end

    // Abort pulse, one cycle after the expiry or the flush decision
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_q[e] <= 1'b0;
      end else if (abort_q[e] || wdog_expire[e] || flush_kill[e]) begin
        abort_q[e] <= wdog_expire[e] || flush_kill[e];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flushed_q[e] <= 1'b0;
      end else if (sched_engine_start_valid[e] || flush_kill[e]) begin
        flushed_q[e] <= flush_kill[e];
      end
    end

    // Data output of the running word. A watchdog abort can cut a word, so
    // the pulse clears the state.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mid_word_q[e] <= 1'b0;
      end else if (abort_q[e]) begin
        mid_word_q[e] <= 1'b0;
      end else if (engine_sched_dma_fire[e]) begin
        mid_word_q[e] <= !engine_sched_dma_last[e];
      end
    end

    // Completion register of the engine: its done beat or its timeout
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        comp_valid_q[e] <= 1'b0;
      end else if (done_fire[e] || timeout_fire[e] || comp_grant[e]) begin
        comp_valid_q[e] <= done_fire[e] || timeout_fire[e];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        comp_result_q[e]  <= '0;
        comp_timeout_q[e] <= 1'b0;
      end else if (done_fire[e]) begin
        comp_result_q[e] <= '{
            tp_route: TP_ROUTE_NONE,
            tp_found: '0,
            rob_idx: eng_ctx_q[e].rob_idx,
            ret_slot: eng_ctx_q[e].ret_slot,
            status: engine_sched_done_result[e].status,
            path: engine_sched_done_result[e].path,
            flags: engine_sched_done_result[e].flags | eng_ctx_q[e].flags,
            corrected: engine_sched_done_result[e].corrected,
            list_size: engine_sched_done_result[e].list_size,
            passes: engine_sched_done_result[e].passes,
            erasures: engine_sched_done_result[e].erasures,
            erase_limit: 1'b0
        };
        comp_timeout_q[e] <= 1'b0;
      end else if (timeout_fire[e] && flushed_q[e]) begin
        comp_result_q[e] <= '{
            tp_route: TP_ROUTE_NONE,
            tp_found: '0,
            rob_idx: eng_ctx_q[e].rob_idx,
            ret_slot: eng_ctx_q[e].ret_slot,
            status: STATUS_ABORTED,
            path: PATH_SOFT,
            flags: eng_ctx_q[e].flags,
            corrected: '0,
            list_size: '0,
            passes: eng_passes_q[e],
            erasures: '0,
            erase_limit: 1'b0
        };
        comp_timeout_q[e] <= 1'b0;
      end else if (timeout_fire[e]) begin
        comp_result_q[e] <= '{
            tp_route: TP_ROUTE_NONE,
            tp_found: '0,
            rob_idx: eng_ctx_q[e].rob_idx,
            ret_slot: eng_ctx_q[e].ret_slot,
            status: STATUS_FAILED,
            path: PATH_SOFT,
            flags: eng_ctx_q[e].flags | rec_flags_t'{timeout: 1'b1, default: 1'b0},
            corrected: '0,
            list_size: '0,
            passes: eng_passes_q[e],
            erasures: eng_ctx_q[e].erasures,
            erase_limit: 1'b0
        };
        comp_timeout_q[e] <= 1'b1;
      end
    end
  end

  assign sched_engine_abort = abort_q;

  // Fallback completion register
  assign tp_sched_done_ready = comp_free[TP_SRC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_valid_q[TP_SRC] <= 1'b0;
    end else if ((tp_sched_done_valid && tp_sched_done_ready) || comp_grant[TP_SRC]) begin
      comp_valid_q[TP_SRC] <= tp_sched_done_valid && tp_sched_done_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_result_q[TP_SRC]  <= '0;
      comp_timeout_q[TP_SRC] <= 1'b0;
    end else if (tp_sched_done_valid && tp_sched_done_ready) begin
      comp_result_q[TP_SRC]  <= tp_sched_done_result;
      comp_timeout_q[TP_SRC] <= 1'b0;
    end
  end

  // Bypass completion register, also the exit of the flush drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_valid_q[BYPASS_SRC] <= 1'b0;
    end else if (req_bypass || flush_pop || tp_flush_pop || comp_grant[BYPASS_SRC]) begin
      comp_valid_q[BYPASS_SRC] <= req_bypass || flush_pop || tp_flush_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_result_q[BYPASS_SRC]  <= '0;
      comp_timeout_q[BYPASS_SRC] <= 1'b0;
    end else if (req_bypass) begin
      comp_result_q[BYPASS_SRC] <= '{
          tp_route: TP_ROUTE_NONE,
          tp_found: '0,
          rob_idx: correct_esc_req.ctx.rob_idx,
          ret_slot: correct_esc_req.ctx.ret_slot,
          status: STATUS_FAILED,
          path: PATH_BYPASS,
          flags: correct_esc_req.flags,
          corrected: '0,
          list_size: '0,
          passes: '0,
          erasures: correct_esc_req.erasures,
          erase_limit: 1'b0
      };
      comp_timeout_q[BYPASS_SRC] <= 1'b0;
    end else if (flush_pop) begin
      comp_result_q[BYPASS_SRC] <= '{
          tp_route: TP_ROUTE_NONE,
          tp_found: '0,
          rob_idx: queue_head.ctx.rob_idx,
          ret_slot: queue_head.ctx.ret_slot,
          status: STATUS_ABORTED,
          path: PATH_HARD,
          flags: queue_head.flags,
          corrected: '0,
          list_size: '0,
          passes: '0,
          erasures: '0,
          erase_limit: 1'b0
      };
      comp_timeout_q[BYPASS_SRC] <= 1'b0;
    end else if (tp_flush_pop) begin
      comp_result_q[BYPASS_SRC] <= '{
          tp_route: tp_head.route,
          tp_found: '0,
          rob_idx: tp_head.esc.ctx.rob_idx,
          ret_slot: tp_head.esc.ctx.ret_slot,
          status: STATUS_ABORTED,
          path: PATH_HARD,
          flags: tp_head.esc.flags,
          corrected: '0,
          list_size: '0,
          passes: '0,
          erasures: '0,
          erase_limit: 1'b0
      };
      comp_timeout_q[BYPASS_SRC] <= 1'b0;
    end
  end

  // Round-robin arbiter over the completion registers, starting at rr_next_q
  always_comb begin
    int unsigned src;
    grant_any = 1'b0;
    grant_src = '0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      src = int'(rr_next_q) + i;
      if (src >= SOURCES) src = src - SOURCES;
      if (src < SOURCES && comp_valid_q[src] && !grant_any) begin
        grant_any = 1'b1;
        grant_src = SRC_W'(src);
      end
    end
    comp_grant = '0;
    comp_grant[grant_src] = grant_any;
  end

  // A register is free when empty or leaving this cycle
  assign comp_free = ~comp_valid_q | comp_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next_q <= '0;
    end else if (grant_any) begin
      rr_next_q <= (grant_src == SRC_LAST) ? '0 : grant_src + 1'b1;
    end
  end

  // A grant never names a missing source. Such an index still reads an empty
  // register, so the netlist does not depend on an unreachable state.
  always_comb begin
    grant_result  = '0;
    grant_timeout = 1'b0;
    for (int unsigned src = 0; src < SOURCES; src++) begin
      if (grant_src == SRC_W'(src)) begin
        grant_result  = comp_result_q[src];
        grant_timeout = comp_timeout_q[src];
      end
    end
  end

  // Result and slot release leave together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_valid_q <= 1'b0;
    end else if (rob_valid_q || grant_any) begin
      rob_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_result_q  <= '0;
      rob_timeout_q <= 1'b0;
    end else if (grant_any) begin
      rob_result_q  <= grant_result;
      rob_timeout_q <= grant_timeout;
    end
  end

  assign soft_rob_valid = rob_valid_q;
  assign soft_rob_result = rob_result_q;
  assign sched_ret_free_valid = rob_valid_q;
  assign sched_ret_free_slot = rob_result_q.ret_slot;
  assign word_timeout = rob_valid_q && rob_timeout_q;

  // Statistics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      escalated_q <= 1'b0;
    end else if (escalated_q || dispatch) begin
      escalated_q <= dispatch;
    end
  end

  assign word_escalated = escalated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_taken_q    <= 1'b0;
      turned_away_q <= 1'b0;
    end else if (tp_taken_q || turned_away_q || tp_push || turned_away) begin
      tp_taken_q    <= tp_push;
      turned_away_q <= turned_away;
    end
  end

  assign tp_taken = tp_taken_q;
  assign tp_turned_away = turned_away_q;

  // The engines' copies of rob_idx and ret_slot are not needed
  assign unused_inputs  = ^{engine_sched_done_result, engine_sched_ask_result};

endmodule
