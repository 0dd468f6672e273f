// Test-pattern decoder. We chain the load, the deltas, the patterns, the
// collector and the release stage, and keep the fallback's copy of each word
// in flight in one of COPY_BANKS banks, given out in round-robin order at
// every take. A restart from the release stage goes back to the load ahead of
// the scheduler, and a flush completes every word held before the release
// stage ABORTED, oldest first, before the stages get a synchronous clear.
module cbt_tp
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter  int unsigned COPY_BANKS  = 4,
    localparam int unsigned COPY_BANK_W = $clog2(COPY_BANKS),
    localparam int unsigned HELD_W      = $clog2(COPY_BANKS + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush_abort,
    input logic [REL_W-1:0] screen_thr,

    // words from the fallback queue
    input  logic    sched_tp_start_valid,
    output logic    tp_sched_start_ready,
    input  tp_req_t sched_tp_start_req,

    // retention reads
    output logic                  tp_ret_rd_en,
    output logic [RET_SLOT_W-1:0] tp_ret_rd_slot,
    output logic [     POS_W-1:0] tp_ret_rd_addr,
    input  logic                  ret_tp_rd_valid,
    input  sym_llr_t              ret_tp_rd_data,
    input  logic                  ret_tp_rd_parity_error,

    // data stream
    output logic                 tp_dma_valid,
    input  logic                 tp_dma_ready,
    output logic [    SYM_W-1:0] tp_dma_byte,
    output logic                 tp_dma_last,
    output logic [    SEQ_W-1:0] tp_dma_seq,
    output logic [ROB_IDX_W-1:0] tp_dma_rob_idx,

    // extrinsic stream
    output logic                 tp_ext_valid,
    input  logic                 tp_ext_ready,
    output ext_sym_t             tp_ext_data,
    output logic                 tp_ext_last,
    output logic [    SEQ_W-1:0] tp_ext_seq,
    output logic [ROB_IDX_W-1:0] tp_ext_rob_idx,

    // results
    output logic         tp_sched_done_valid,
    input  logic         tp_sched_done_ready,
    output word_result_t tp_sched_done_result,

    // statistics
    output logic       word_ok,
    output logic       word_screened,
    output logic       word_failed,
    output logic [2:0] parity_errors
);

  // Stage hand-offs
  logic          load_valid;
  logic          load_ready;
  tp_req_t       load_req;
  logic          take;
  logic          take_restart;

  logic          load_delta_valid;
  logic          load_delta_ready;
  tp_req_t       load_delta_req;
  tp_word_t      load_delta_word;
  logic          load_delta_parity_error;

  logic          delta_patterns_valid;
  logic          delta_patterns_ready;
  tp_req_t       delta_patterns_req;
  tp_word_t      delta_patterns_word;
  tp_deltas_t    delta_patterns_deltas;
  logic          delta_patterns_parity_error;

  logic          patterns_collect_valid;
  logic          patterns_collect_ready;
  tp_root_beat_t patterns_collect_beat;
  tp_req_t       patterns_collect_req;
  tp_word_t      patterns_collect_word;
  logic          patterns_collect_parity_error;

  logic          collect_release_valid;
  logic          collect_release_ready;
  tp_req_t       collect_release_req;
  tp_word_t      collect_release_word;
  tp_select_t    collect_release_select;
  logic          stage_collect_release_valid;
  logic          stage_collect_release_ready;
  logic          release_open;
  logic          release_take;

  logic                  release_collect_rd_en;
  logic [EXT_CAND_W-1:0] release_collect_rd_cand;
  logic [ TP_DIFF_W-1:0] release_collect_rd_addr;
  tp_diff_t              collect_release_rd_data;
  logic                  release_collect_done;

  // Restart and result of the release stage
  logic         release_restart_valid;
  logic         release_restart_ready;
  tp_req_t      release_restart_req;
  logic         release_done_valid;
  logic         release_done_ready;
  word_result_t release_done_result;
  logic [1:0]   release_parity_errors;

  // Copy reads and writes
  logic                  load_copy_wr_en;
  logic [     POS_W-1:0] load_copy_wr_addr;
  sym_llr_t              load_copy_wr_data;
  logic                  collect_copy_rd_en;
  logic [     POS_W-1:0] collect_copy_rd_addr;
  sym_llr_t              copy_collect_rd_data;
  logic                  copy_collect_rd_parity_error;
  logic                  release_copy_rd_en;
  logic [     POS_W-1:0] release_copy_rd_addr;
  sym_llr_t              copy_release_rd_data;
  logic                  copy_release_rd_parity_error;

  sym_llr_t              bank_rd_data        [COPY_BANKS];
  logic [COPY_BANKS-1:0] bank_rd_parity_error;
  logic [COPY_BANKS-1:0] bank_write;
  logic [COPY_BANKS-1:0] bank_collect_read;
  logic [COPY_BANKS-1:0] bank_release_read;

  // Bank owners
  logic [COPY_BANK_W-1:0] take_bank_q;
  logic [COPY_BANK_W-1:0] load_bank_q;
  logic [COPY_BANK_W-1:0] collect_bank_q;
  logic [COPY_BANK_W-1:0] collect_next_q;
  logic [COPY_BANK_W-1:0] release_bank_q;
  logic [COPY_BANK_W-1:0] handoff_bank_q;
  logic [COPY_BANK_W-1:0] collect_read_bank_q;
  logic [COPY_BANK_W-1:0] release_read_bank_q;
  logic                   collect_read_q;
  logic                   release_read_q;
  logic [ COPY_BANKS-1:0] bank_busy_q;
  logic                   take_bank_free;
  logic                   restart_bank_free;
  logic                   collect_word_start;
  logic                   release_busy_q;
  logic                   release_leave;

  // Words held before the release stage
  logic [HELD_W-1:0] held_count_q;
  word_result_t      abort_result_q[COPY_BANKS];
  logic              held_pop;

  // Flush
  logic         flush_pending_q;
  logic         flush_cleared_q;
  logic         flushing;
  logic         clear_q;
  logic         clear_due;
  logic         abort_valid;
  logic         abort_show;
  logic         abort_shown_q;
  logic         abort_fire;
  word_result_t abort_result;

  function automatic logic [COPY_BANK_W-1:0] next_bank(input logic [COPY_BANK_W-1:0] bank);
    return (bank == COPY_BANK_W'(COPY_BANKS - 1)) ? '0 : bank + 1'b1;
  endfunction

  // The result takes every field of the request but eta
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_result_t aborted_of(input tp_req_t req);
    word_result_t result;
    result           = '0;
    result.tp_route  = req.route;
    result.rob_idx   = req.esc.ctx.rob_idx;
    result.ret_slot  = req.esc.ctx.ret_slot;
    result.status    = STATUS_ABORTED;
    result.path      = PATH_SOFT;
    result.flags     = req.esc.flags;
    result.list_size = req.list_size;
    result.passes    = req.passes;
    result.erasures  = req.esc.erasures;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take: a restart first, then the scheduler
  // A restart may reuse its own bank, which is the next one whenever every
  // bank is held, because its word is the oldest in flight.
  always_comb begin
    take_bank_free = 1'b1;
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      if ((take_bank_q == COPY_BANK_W'(bank)) && bank_busy_q[bank]) take_bank_free = 1'b0;
    end
  end

  assign restart_bank_free = take_bank_free
      || (release_busy_q && (release_bank_q == take_bank_q));

  // The load sees a request only in a cycle in which it can take it. A
  // waiting request may be withdrawn by the scheduler at a flush or displaced
  // by a restart, and the load expects an offer to hold until it is taken.
  assign take_restart = release_restart_valid && !flushing && !flush_abort && !clear_q;
  assign load_valid = load_ready && !flushing && !flush_abort && !clear_q
      && (release_restart_valid ? restart_bank_free : (sched_tp_start_valid && take_bank_free));
  assign load_req = release_restart_valid ? release_restart_req : sched_tp_start_req;
  assign take = load_valid && load_ready;

  assign tp_sched_start_ready = load_ready && !release_restart_valid && take_bank_free
      && !flushing && !flush_abort && !clear_q;
  assign release_restart_ready = take_restart && load_ready && restart_bank_free;

  // Bank owners
  // Words pass every stage in take order, so the collector's and the
  // release stage's banks follow the take order too.
  assign collect_word_start = patterns_collect_valid && patterns_collect_ready
      && patterns_collect_beat.first && (patterns_collect_beat.pattern == '0);
  assign release_leave = (release_done_valid && release_done_ready)
      || (release_restart_valid && release_restart_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_bank_q    <= '0;
      load_bank_q    <= '0;
      collect_bank_q <= '0;
      collect_next_q <= '0;
      handoff_bank_q <= '0;
      release_bank_q <= '0;
    end else if (clear_q) begin
      take_bank_q    <= '0;
      load_bank_q    <= '0;
      collect_bank_q <= '0;
      collect_next_q <= '0;
      handoff_bank_q <= '0;
      release_bank_q <= '0;
    end else begin
      if (take) begin
        take_bank_q <= next_bank(take_bank_q);
        load_bank_q <= take_bank_q;
      end
      if (collect_word_start) begin
        collect_bank_q <= collect_next_q;
        collect_next_q <= next_bank(collect_next_q);
      end
      if (release_take) begin
        release_bank_q <= handoff_bank_q;
      end
      if (release_take || held_pop) begin
        handoff_bank_q <= next_bank(handoff_bank_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q <= '0;
    end else if (clear_q) begin
      bank_busy_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
        if (take && (take_bank_q == COPY_BANK_W'(bank))) begin
          bank_busy_q[bank] <= 1'b1;
        end else if (release_leave && (release_bank_q == COPY_BANK_W'(bank))) begin
          bank_busy_q[bank] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_busy_q <= 1'b0;
    end else if (clear_q) begin
      release_busy_q <= 1'b0;
    end else if (release_take) begin
      release_busy_q <= 1'b1;
    end else if (release_leave) begin
      release_busy_q <= 1'b0;
    end
  end

  // Release hand-off, one word at a time
  // The release stage has one copy read port and does not say which of two
  // words a read belongs to, so a word enters only once the one before has
  // left with its result or restart.
  assign release_open = !release_busy_q && !flushing && !flush_abort && !clear_q;
  assign stage_collect_release_valid = collect_release_valid && release_open;
  assign collect_release_ready = stage_collect_release_ready && release_open;
  assign release_take = collect_release_valid && collect_release_ready;

  // Words held before the release stage and their ABORTED results
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      if (take && (take_bank_q == COPY_BANK_W'(bank))) begin
        abort_result_q[bank] <= aborted_of(load_req);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else if (clear_q) begin
      held_count_q <= '0;
    end else if (take && !(release_take || held_pop)) begin
      held_count_q <= held_count_q + 1'b1;
    end else if (!take && (release_take || held_pop)) begin
      held_count_q <= held_count_q - 1'b1;
    end
  end

  // Flush
  // A flush is kept pending from its first cycle to the clear, so that a
  // short abort phase still drains every word.
  assign flushing = (flush_abort && !flush_cleared_q) || flush_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b0;
      flush_cleared_q <= 1'b0;
      clear_q         <= 1'b0;
    end else begin
      if (clear_q) begin
        flush_pending_q <= 1'b0;
      end else if (flush_abort && !flush_cleared_q) begin
        flush_pending_q <= 1'b1;
      end

      if (clear_q) begin
        flush_cleared_q <= 1'b1;
      end else if (!flush_abort) begin
        flush_cleared_q <= 1'b0;
      end

      clear_q <= clear_due;
    end
  end

  assign clear_due = flushing && !clear_q && (held_count_q == '0) && !release_busy_q;

  // ABORTED results of the held words, oldest first
  // The release stage's own result goes first. It never offers a restart
  // while the flush is pending: flush_abort withdraws a waiting restart and
  // aborts the word there, and no word enters the stage until the clear.
  assign abort_valid = flushing && (held_count_q != '0);
  always_comb begin
    abort_result = '0;
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      if (handoff_bank_q == COPY_BANK_W'(bank)) abort_result = abort_result_q[bank];
    end
  end

  // An ABORTED result once offered stays until taken, even when the
  // release stage's result arrives behind it.
  assign abort_show = abort_valid && (!release_done_valid || abort_shown_q);
  assign abort_fire = abort_show && tp_sched_done_ready;
  assign held_pop   = abort_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_shown_q <= 1'b0;
    end else if (clear_q) begin
      abort_shown_q <= 1'b0;
    end else begin
      abort_shown_q <= abort_show && !tp_sched_done_ready;
    end
  end

  // Results
  assign tp_sched_done_valid  = release_done_valid || abort_show;
  assign tp_sched_done_result = abort_show ? abort_result : release_done_result;
  assign release_done_ready   = tp_sched_done_ready && !abort_show;

  // Copy banks
  always_comb begin
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      bank_write[bank]        = load_copy_wr_en && (load_bank_q == COPY_BANK_W'(bank));
      bank_collect_read[bank] = collect_copy_rd_en && (collect_bank_q == COPY_BANK_W'(bank));
      bank_release_read[bank] = release_copy_rd_en && (release_bank_q == COPY_BANK_W'(bank));
    end
  end

  for (genvar bank = 0; bank < COPY_BANKS; bank++) begin : g_copy
    logic [POS_W-1:0] address;

    assign address = bank_write[bank] ? load_copy_wr_addr
        : (bank_collect_read[bank] ? collect_copy_rd_addr : release_copy_rd_addr);

    cbt_ram_sp #(
        .WIDTH($bits(sym_llr_t)),
        .DEPTH(1 << POS_W)
    ) u_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_enable (bank_collect_read[bank] || bank_release_read[bank]),
        .write_enable(bank_write[bank]),
        .address     (address),
        .write_data  (load_copy_wr_data),
        .read_data   (bank_rd_data[bank]),
        .parity_error(bank_rd_parity_error[bank]),
        .clear       (clear_q)
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_read_q <= 1'b0;
      release_read_q <= 1'b0;
    end else if (clear_q) begin
      collect_read_q <= 1'b0;
      release_read_q <= 1'b0;
    end else begin
      collect_read_q <= collect_copy_rd_en;
      release_read_q <= release_copy_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (collect_copy_rd_en) collect_read_bank_q <= collect_bank_q;
    if (release_copy_rd_en) release_read_bank_q <= release_bank_q;
  end

  always_comb begin
    copy_collect_rd_data         = '0;
    copy_collect_rd_parity_error = 1'b0;
    copy_release_rd_data         = '0;
    copy_release_rd_parity_error = 1'b0;
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      if (collect_read_bank_q == COPY_BANK_W'(bank)) begin
        copy_collect_rd_data         = bank_rd_data[bank];
        copy_collect_rd_parity_error = collect_read_q && bank_rd_parity_error[bank];
      end
      if (release_read_bank_q == COPY_BANK_W'(bank)) begin
        copy_release_rd_data         = bank_rd_data[bank];
        copy_release_rd_parity_error = release_read_q && bank_rd_parity_error[bank];
      end
    end
  end

  // Parity errors of the cycle
  assign parity_errors = 3'(ret_tp_rd_valid && ret_tp_rd_parity_error)
      + 3'(copy_collect_rd_parity_error) + 3'(release_parity_errors);

  // Stages
  cbt_tp_load u_load (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .clear                     (clear_q),
      .sched_load_valid          (load_valid),
      .sched_load_ready          (load_ready),
      .sched_load_req            (load_req),
      .load_ret_rd_en            (tp_ret_rd_en),
      .load_ret_rd_slot          (tp_ret_rd_slot),
      .load_ret_rd_addr          (tp_ret_rd_addr),
      .ret_load_rd_valid         (ret_tp_rd_valid),
      .ret_load_rd_data          (ret_tp_rd_data),
      .ret_load_rd_parity_error  (ret_tp_rd_parity_error),
      .load_copy_wr_en           (load_copy_wr_en),
      .load_copy_wr_addr         (load_copy_wr_addr),
      .load_copy_wr_data         (load_copy_wr_data),
      .load_patterns_valid       (load_delta_valid),
      .load_patterns_ready       (load_delta_ready),
      .load_patterns_req         (load_delta_req),
      .load_patterns_word        (load_delta_word),
      .load_patterns_parity_error(load_delta_parity_error)
  );

  cbt_tp_delta u_delta (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .clear                      (clear_q),
      .load_delta_valid           (load_delta_valid),
      .load_delta_ready           (load_delta_ready),
      .load_delta_req             (load_delta_req),
      .load_delta_word            (load_delta_word),
      .load_delta_parity_error    (load_delta_parity_error),
      .delta_patterns_valid       (delta_patterns_valid),
      .delta_patterns_ready       (delta_patterns_ready),
      .delta_patterns_req         (delta_patterns_req),
      .delta_patterns_word        (delta_patterns_word),
      .delta_patterns_deltas      (delta_patterns_deltas),
      .delta_patterns_parity_error(delta_patterns_parity_error)
  );

  cbt_tp_patterns u_patterns (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .clear                        (clear_q),
      .delta_patterns_valid         (delta_patterns_valid),
      .delta_patterns_ready         (delta_patterns_ready),
      .delta_patterns_req           (delta_patterns_req),
      .delta_patterns_word          (delta_patterns_word),
      .delta_patterns_deltas        (delta_patterns_deltas),
      .delta_patterns_parity_error  (delta_patterns_parity_error),
      .patterns_collect_valid       (patterns_collect_valid),
      .patterns_collect_ready       (patterns_collect_ready),
      .patterns_collect_beat        (patterns_collect_beat),
      .patterns_collect_req         (patterns_collect_req),
      .patterns_collect_word        (patterns_collect_word),
      .patterns_collect_parity_error(patterns_collect_parity_error)
  );

  cbt_tp_collect u_collect (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .clear                        (clear_q),
      .patterns_collect_valid       (patterns_collect_valid),
      .patterns_collect_ready       (patterns_collect_ready),
      .patterns_collect_beat        (patterns_collect_beat),
      .patterns_collect_req         (patterns_collect_req),
      .patterns_collect_word        (patterns_collect_word),
      .patterns_collect_parity_error(patterns_collect_parity_error),
      .collect_copy_rd_en           (collect_copy_rd_en),
      .collect_copy_rd_addr         (collect_copy_rd_addr),
      .copy_collect_rd_data         (copy_collect_rd_data),
      .copy_collect_rd_parity_error (copy_collect_rd_parity_error),
      .collect_release_valid        (collect_release_valid),
      .collect_release_ready        (collect_release_ready),
      .collect_release_req          (collect_release_req),
      .collect_release_word         (collect_release_word),
      .collect_release_select       (collect_release_select),
      .release_collect_rd_en        (release_collect_rd_en),
      .release_collect_rd_cand      (release_collect_rd_cand),
      .release_collect_rd_addr      (release_collect_rd_addr),
      .collect_release_rd_data      (collect_release_rd_data),
      .release_collect_done         (release_collect_done)
  );

  cbt_tp_release u_release (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .clear                       (clear_q),
      .flush_abort                 (flush_abort),
      .screen_thr                  (screen_thr),
      .collect_release_valid       (stage_collect_release_valid),
      .collect_release_ready       (stage_collect_release_ready),
      .collect_release_req         (collect_release_req),
      .collect_release_word        (collect_release_word),
      .collect_release_select      (collect_release_select),
      .release_collect_rd_en       (release_collect_rd_en),
      .release_collect_rd_cand     (release_collect_rd_cand),
      .release_collect_rd_addr     (release_collect_rd_addr),
      .collect_release_rd_data     (collect_release_rd_data),
      .release_collect_done        (release_collect_done),
      .release_copy_rd_en          (release_copy_rd_en),
      .release_copy_rd_addr        (release_copy_rd_addr),
      .copy_release_rd_data        (copy_release_rd_data),
      .copy_release_rd_parity_error(copy_release_rd_parity_error),
      .release_dma_valid           (tp_dma_valid),
      .release_dma_ready           (tp_dma_ready),
      .release_dma_byte            (tp_dma_byte),
      .release_dma_last            (tp_dma_last),
      .release_dma_seq             (tp_dma_seq),
      .release_dma_rob_idx         (tp_dma_rob_idx),
      .release_ext_valid           (tp_ext_valid),
      .release_ext_ready           (tp_ext_ready),
      .release_ext_data            (tp_ext_data),
      .release_ext_last            (tp_ext_last),
      .release_ext_seq             (tp_ext_seq),
      .release_ext_rob_idx         (tp_ext_rob_idx),
      .release_restart_valid       (release_restart_valid),
      .release_restart_ready       (release_restart_ready),
      .release_restart_req         (release_restart_req),
      .release_done_valid          (release_done_valid),
      .release_done_ready          (release_done_ready),
      .release_done_result         (release_done_result),
      .word_ok                     (word_ok),
      .word_screened               (word_screened),
      .word_failed                 (word_failed),
      .parity_errors               (release_parity_errors)
  );

endmodule
