// Checks for cbt_tp

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_tp_sva
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter  int unsigned COPY_BANKS  = 4,
    localparam int unsigned COPY_BANK_W = $clog2(COPY_BANKS),
    localparam int unsigned HELD_W      = $clog2(COPY_BANKS + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush_abort,
    input logic                   sched_tp_start_valid,
    input logic                   tp_sched_start_ready,
    input tp_req_t                sched_tp_start_req,
    input logic                   tp_dma_valid,
    input logic                   tp_dma_ready,
    input logic                   tp_ext_valid,
    input logic                   tp_ext_ready,
    input logic                   tp_sched_done_valid,
    input logic                   tp_sched_done_ready,
    input word_result_t           tp_sched_done_result,
    input logic                   word_ok,
    input logic                   word_screened,
    input logic                   word_failed,
    input logic                   take,
    /* verilator lint_off UNUSEDSIGNAL */
    input tp_req_t                load_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   release_restart_valid,
    input logic                   release_restart_ready,
    input logic                   collect_release_valid,
    input logic                   release_take,
    input logic                   release_leave,
    input logic                   clear_q,
    input logic                   flushing,
    input logic [COPY_BANK_W-1:0] take_bank_q,
    input logic [COPY_BANK_W-1:0] release_bank_q,
    input logic                   release_busy_q,
    input logic [     HELD_W-1:0] held_count_q,
    input logic [ COPY_BANKS-1:0] bank_write,
    input logic [ COPY_BANKS-1:0] bank_collect_read,
    input logic [ COPY_BANKS-1:0] bank_release_read
);

  localparam int unsigned ELAPSED_W = 14;
  localparam int unsigned WORDS_W = $clog2(COPY_BANKS + 1);

  // Selection bound and take interval in n, k and eta, as in the design
  // document's timing section: the load, the deltas, the first pattern's
  // solver and scan, then one pattern interval per pattern
  function automatic int unsigned pattern_cycles(input int unsigned n, input int unsigned k);
    int unsigned solver;
    int unsigned scan;
    solver = n - k + 4;
    scan  = (n + 15) / 16 + 20;
    return (solver > scan) ? solver : scan;
  endfunction

  function automatic int unsigned selection_bound(input int unsigned n, input int unsigned k,
                                                  input int unsigned eta);
    return (2 * n - k + 25) + (n - k + (n + 7) / 8 + 50) + (1 << eta) * pattern_cycles(n, k);
  endfunction

  function automatic int unsigned take_interval(input int unsigned n, input int unsigned k,
                                                input int unsigned eta);
    int unsigned patterns;
    patterns = (1 << eta) * pattern_cycles(n, k);
    return (patterns > 2 * n + 40) ? patterns : 2 * n + 40;
  endfunction

  logic output_stall;
  logic sched_take;
  logic offer_start;
  logic offer_seen_q;
  logic done_fire;
  logic [WORDS_W-1:0] words_ahead;

  logic [ELAPSED_W-1:0] elapsed_q [COPY_BANKS];
  logic [ELAPSED_W-1:0] limit_q   [COPY_BANKS];
  logic [COPY_BANK_W-1:0] bound_head_q;
  logic [COPY_BANK_W-1:0] bound_tail_q;
  logic [WORDS_W-1:0] bound_count_q;
  logic [ELAPSED_W-1:0] limit_now;
  logic [ELAPSED_W-1:0] bound_own;
  logic [ELAPSED_W-1:0] interval_own;
  logic [ELAPSED_W-1:0] bound_most;
  logic [ELAPSED_W-1:0] interval_most;
  logic [ELAPSED_W-1:0] bound_of_q    [COPY_BANKS];
  logic [ELAPSED_W-1:0] interval_of_q [COPY_BANKS];
  logic [ COPY_BANKS-1:0] ahead;

  logic [7:0] outstanding_q;
  logic [1:0] holders_q [COPY_BANKS];

  function automatic logic [COPY_BANK_W-1:0] next_bank(input logic [COPY_BANK_W-1:0] bank);
    return (bank == COPY_BANK_W'(COPY_BANKS - 1)) ? '0 : bank + 1'b1;
  endfunction

  assign sched_take   = sched_tp_start_valid && tp_sched_start_ready;
  assign done_fire    = tp_sched_done_valid && tp_sched_done_ready;
  assign output_stall = (tp_dma_valid && !tp_dma_ready) || (tp_ext_valid && !tp_ext_ready)
      || (tp_sched_done_valid && !tp_sched_done_ready);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  // The scheduler withdraws a waiting request in the first cycle of
  // flush_abort, so the exemption is in the cycle after the wait.
  a_start_stable :
  assert property (sched_tp_start_valid && !tp_sched_start_ready
                   |=> (sched_tp_start_valid && $stable(sched_tp_start_req))
                       || (flush_abort && !sched_tp_start_valid));

  a_done_stable :
  assert property (tp_sched_done_valid && !tp_sched_done_ready
                   |=> tp_sched_done_valid && $stable(tp_sched_done_result));

  // flush_abort withdraws a waiting restart, whose word then completes
  // ABORTED in the release stage
  a_restart_stable :
  assert property (release_restart_valid && !release_restart_ready
                   |=> release_restart_valid || flush_abort);

  a_no_restart_in_flush :
  assert property (flushing || clear_q |-> !release_restart_valid);

  a_restart_first :
  assert property (release_restart_valid |-> !tp_sched_start_ready);

  a_control_known :
  assert property (!$isunknown({tp_sched_start_ready, tp_sched_done_valid, tp_dma_valid,
                                tp_ext_valid, word_ok, word_screened, word_failed, clear_q}));

  a_pulses_with_done :
  assert property ((word_ok || word_screened || word_failed) |-> done_fire
                   && (tp_sched_done_result.status != STATUS_ABORTED));

  a_pulse_one :
  assert property ($onehot0({word_ok, word_screened, word_failed}));

  a_result_soft :
  assert property (tp_sched_done_valid |-> tp_sched_done_result.path == PATH_SOFT
                   && tp_sched_done_result.tp_route != TP_ROUTE_NONE);

  // Nothing taken during a flush, and the clear only with nothing held
  a_no_take_in_flush :
  assert property (flush_abort || flushing || clear_q |-> !take && !sched_take);

  a_clear_empty :
  assert property (clear_q |-> held_count_q == '0 && !release_busy_q);

  a_clear_one_cycle :
  assert property (clear_q |=> !clear_q);

  // One result per word taken from the scheduler; a restart is no new word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 8'(sched_take) - 8'(done_fire);
    end
  end

  a_result_has_word :
  assert property (done_fire |-> outstanding_q != '0 || sched_take);

  a_words_in_flight :
  assert property (outstanding_q <= 8'(COPY_BANKS));

  a_clear_all_done :
  assert property (clear_q |-> outstanding_q == '0);

  // Bank owners: every word holds its bank from its take until it leaves the
  // release stage, and no bank has two holders or two users in a cycle
  for (genvar bank = 0; bank < COPY_BANKS; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        holders_q[bank] <= '0;
      end else if (clear_q) begin
        holders_q[bank] <= '0;
      end else begin
        holders_q[bank] <= holders_q[bank]
            + 2'(take && (take_bank_q == COPY_BANK_W'(bank)))
            - 2'(release_leave && (release_bank_q == COPY_BANK_W'(bank)));
      end
    end

    a_one_holder :
    assert property (holders_q[bank] <= 2'd1);

    a_one_user :
    assert property ($onehot0({bank_write[bank], bank_collect_read[bank], bank_release_read[bank]}));

    a_write_held :
    assert property (bank_write[bank] |-> holders_q[bank] == 2'd1);

    a_read_held :
    assert property ((bank_collect_read[bank] || bank_release_read[bank]) |-> holders_q[bank] == 2'd1);
  end

  a_release_one_word :
  assert property (release_take |-> !release_busy_q);

  // Selection bound
  // One counter per word from its take to the collector's offer, which
  // counts no cycle in which the output holds the release stream or a result.
  // The words ahead are those taken earlier and not yet out of the release
  // stage, found by the banks they hold. A restart leaves the release stage
  // in the cycle of its own take, so its old bank is not ahead of it. With
  // words of several profiles in flight, B and I are the largest of the word
  // and the words ahead, since a small word waits for the large one before it.
  assign bound_own = ELAPSED_W'(selection_bound(int'(load_req.esc.ctx.hdr.prof.user.n),
                                                int'(load_req.esc.ctx.hdr.prof.user.k),
                                                int'(load_req.eta)));
  assign interval_own = ELAPSED_W'(take_interval(int'(load_req.esc.ctx.hdr.prof.user.n),
                                                 int'(load_req.esc.ctx.hdr.prof.user.k),
                                                 int'(load_req.eta)));

  always_comb begin
    bound_most    = bound_own;
    interval_most = interval_own;
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      ahead[bank] = (holders_q[bank] != '0)
          && !(release_leave && (release_bank_q == COPY_BANK_W'(bank)));
      if (ahead[bank] && (bound_of_q[bank] > bound_most)) bound_most = bound_of_q[bank];
      if (ahead[bank] && (interval_of_q[bank] > interval_most)) interval_most = interval_of_q[bank];
    end
  end

  assign offer_start = collect_release_valid && !offer_seen_q;
  assign words_ahead = WORDS_W'($countones(ahead));
  assign limit_now = bound_most + ELAPSED_W'(words_ahead) * interval_most;

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      if (take && (take_bank_q == COPY_BANK_W'(bank))) begin
        bound_of_q[bank]    <= bound_own;
        interval_of_q[bank] <= interval_own;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_seen_q <= 1'b0;
    end else if (clear_q || release_take) begin
      offer_seen_q <= 1'b0;
    end else if (collect_release_valid) begin
      offer_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_head_q  <= '0;
      bound_tail_q  <= '0;
      bound_count_q <= '0;
    end else if (clear_q || flushing) begin
      bound_head_q  <= '0;
      bound_tail_q  <= '0;
      bound_count_q <= '0;
    end else begin
      if (take) bound_tail_q <= next_bank(bound_tail_q);
      if (offer_start && (bound_count_q != '0)) bound_head_q <= next_bank(bound_head_q);
      bound_count_q <= bound_count_q + WORDS_W'(take)
          - WORDS_W'(offer_start && (bound_count_q != '0));
    end
  end

  for (genvar word = 0; word < COPY_BANKS; word++) begin : g_word
    always_ff @(posedge clk) begin
      if (take && (bound_tail_q == COPY_BANK_W'(word))) begin
        elapsed_q[word] <= '0;
        limit_q[word]   <= limit_now;
      end else if (!output_stall && (elapsed_q[word] != '1)) begin
        elapsed_q[word] <= elapsed_q[word] + 1'b1;
      end
    end
  end

  // The flush drops every word that has not reached the release stage, from
  // its first cycle to the clear
  a_offer_has_word :
  assert property (offer_start && !flushing && !clear_q |-> bound_count_q != '0);

  a_selection_bound :
  assert property (bound_count_q != '0 && !flushing
                   |-> elapsed_q[bound_head_q] <= limit_q[bound_head_q]);

  // Coverage
  c_restart :
  cover property (release_restart_valid && release_restart_ready && !flush_abort);

  c_flush_with_words :
  cover property (flush_abort && held_count_q != '0);

  c_all_banks :
  cover property (held_count_q + HELD_W'(release_busy_q) == HELD_W'(COPY_BANKS));

endmodule

bind cbt_tp cbt_tp_sva #(
    .COPY_BANKS(COPY_BANKS)
) u_cbt_tp_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .flush_abort          (flush_abort),
    .sched_tp_start_valid (sched_tp_start_valid),
    .tp_sched_start_ready (tp_sched_start_ready),
    .sched_tp_start_req   (sched_tp_start_req),
    .tp_dma_valid         (tp_dma_valid),
    .tp_dma_ready         (tp_dma_ready),
    .tp_ext_valid         (tp_ext_valid),
    .tp_ext_ready         (tp_ext_ready),
    .tp_sched_done_valid  (tp_sched_done_valid),
    .tp_sched_done_ready  (tp_sched_done_ready),
    .tp_sched_done_result (tp_sched_done_result),
    .word_ok              (word_ok),
    .word_screened        (word_screened),
    .word_failed          (word_failed),
    .take                 (take),
    .load_req             (load_req),
    .release_restart_valid(release_restart_valid),
    .release_restart_ready(release_restart_ready),
    .collect_release_valid(collect_release_valid),
    .release_take         (release_take),
    .release_leave        (release_leave),
    .clear_q              (clear_q),
    .flushing             (flushing),
    .take_bank_q          (take_bank_q),
    .release_bank_q       (release_bank_q),
    .release_busy_q       (release_busy_q),
    .held_count_q         (held_count_q),
    .bank_write           (bank_write),
    .bank_collect_read    (bank_collect_read),
    .bank_release_read    (bank_release_read)
);

/* verilator lint_on SYNCASYNCNET */
