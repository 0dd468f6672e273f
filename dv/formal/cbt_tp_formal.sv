// Proof harness for the take-to-selection bound of cbt_tp at small sizes
module cbt_tp_formal
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter  int unsigned N           = 3,
    parameter  int unsigned K           = 1,
    parameter  int unsigned ETA         = 1,
    // words the scheduler offers after reset
    parameter  int unsigned OFFERS      = 1,
    localparam int unsigned COPY_BANKS  = 4,
    localparam int unsigned COPY_BANK_W = $clog2(COPY_BANKS),
    localparam int unsigned ELAPSED_W   = 14,
    localparam int unsigned WORDS_W     = $clog2(COPY_BANKS + 1)
) (
    input logic             clk,
    input logic [REL_W-1:0] screen_thr,
    // fallback queue head
    input logic             sched_tp_start_valid,
    input tp_req_t          sched_tp_free_req,
    // retention answers
    input sym_llr_t         ret_tp_rd_data,
    input logic             ret_tp_rd_parity_error,
    // output readies
    input logic             tp_dma_ready,
    input logic             tp_ext_ready,
    input logic             tp_sched_done_ready
);

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under proof, never flushed

  tp_req_t                       sched_tp_start_req;
  logic                          tp_sched_start_ready;
  logic                          tp_ret_rd_en;
  logic         [RET_SLOT_W-1:0] tp_ret_rd_slot;
  logic         [     POS_W-1:0] tp_ret_rd_addr;
  logic                          ret_tp_rd_valid;
  logic                          tp_dma_valid;
  logic         [     SYM_W-1:0] tp_dma_byte;
  logic                          tp_dma_last;
  logic         [     SEQ_W-1:0] tp_dma_seq;
  logic         [ ROB_IDX_W-1:0] tp_dma_rob_idx;
  logic                          tp_ext_valid;
  ext_sym_t                      tp_ext_data;
  logic                          tp_ext_last;
  logic         [     SEQ_W-1:0] tp_ext_seq;
  logic         [ ROB_IDX_W-1:0] tp_ext_rob_idx;
  logic                          tp_sched_done_valid;
  word_result_t                  tp_sched_done_result;
  logic                          word_ok;
  logic                          word_screened;
  logic                          word_failed;
  logic         [           2:0] parity_errors;

  cbt_tp #(
      .COPY_BANKS(COPY_BANKS)
  ) u_tp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush_abort           (1'b0),
      .screen_thr            (screen_thr),
      .sched_tp_start_valid  (sched_tp_start_valid),
      .tp_sched_start_ready  (tp_sched_start_ready),
      .sched_tp_start_req    (sched_tp_start_req),
      .tp_ret_rd_en          (tp_ret_rd_en),
      .tp_ret_rd_slot        (tp_ret_rd_slot),
      .tp_ret_rd_addr        (tp_ret_rd_addr),
      .ret_tp_rd_valid       (ret_tp_rd_valid),
      .ret_tp_rd_data        (ret_tp_rd_data),
      .ret_tp_rd_parity_error(ret_tp_rd_parity_error),
      .tp_dma_valid          (tp_dma_valid),
      .tp_dma_ready          (tp_dma_ready),
      .tp_dma_byte           (tp_dma_byte),
      .tp_dma_last           (tp_dma_last),
      .tp_dma_seq            (tp_dma_seq),
      .tp_dma_rob_idx        (tp_dma_rob_idx),
      .tp_ext_valid          (tp_ext_valid),
      .tp_ext_ready          (tp_ext_ready),
      .tp_ext_data           (tp_ext_data),
      .tp_ext_last           (tp_ext_last),
      .tp_ext_seq            (tp_ext_seq),
      .tp_ext_rob_idx        (tp_ext_rob_idx),
      .tp_sched_done_valid   (tp_sched_done_valid),
      .tp_sched_done_ready   (tp_sched_done_ready),
      .tp_sched_done_result  (tp_sched_done_result),
      .word_ok               (word_ok),
      .word_screened         (word_screened),
      .word_failed           (word_failed),
      .parity_errors         (parity_errors)
  );

  // Retention store: it answers every read in the next cycle, as the read
  // return register of cbt_retention does. Data and parity are free.
  logic read_q;

  always_ff @(posedge clk) begin
    read_q <= rst_n && tp_ret_rd_en;
  end

  assign ret_tp_rd_valid = read_q;

  // Fallback queue head
  // Every word has the code RS(N, K) and TP_ETA = ETA, and the other fields
  // are free within a legal profile. The offer stays up until taken, as the
  // scheduler holds it, but its data may change meanwhile, which only adds
  // traces. Constant sizes keep the bounded check to the counters that these
  // sizes need.
  localparam int unsigned NK = N - K;

  logic offer_wait_q;
  logic [7:0] offered_q;

  always_comb begin
    sched_tp_start_req                              = sched_tp_free_req;
    sched_tp_start_req.esc.ctx.hdr.prof.user.n      = POS_W'(N);
    sched_tp_start_req.esc.ctx.hdr.prof.user.k      = POS_W'(K);
    sched_tp_start_req.esc.ctx.hdr.prof.user.tp_eta = TP_ETA_W'(ETA);
    sched_tp_start_req.esc.ctx.hdr.prof.nk          = NK_W'(NK);
    sched_tp_start_req.esc.ctx.hdr.prof.t           = T_W'(NK / 2);
    sched_tp_start_req.eta                          = TP_ETA_W'(ETA);
  end

  always_ff @(posedge clk) begin
    offer_wait_q <= rst_n && sched_tp_start_valid && !tp_sched_start_ready;
    if (!rst_n) begin
      offered_q <= '0;
    end else if (sched_tp_start_valid && tp_sched_start_ready) begin
      offered_q <= offered_q + 1'b1;
    end
  end

  a_offer_hold :
  assume property (@(posedge clk) !offer_wait_q || sched_tp_start_valid);

  a_offer_count :
  assume property (@(posedge clk) !sched_tp_start_valid || (32'(offered_q) < OFFERS));

`ifdef CBT_FORMAL_NO_STALL
  // The output never stalls. Until the first word reaches the release stage
  // there is no output at all, so this drops no trace in which that word
  // could miss its bound.
  a_no_stall :
  assume property (@(posedge clk) tp_dma_ready && tp_ext_ready && tp_sched_done_ready);
`endif

`ifdef CBT_FORMAL_FIRST_WORD
  // The release stage never takes a word, which ends every trace in the
  // cycle in which the word would enter it, never before the collector's
  // offer. A trace in which the word misses its bound has no offer in time,
  // so it is kept. With one word offered, the only other take is a restart,
  // which needs the word in the release stage.
  a_release_held :
  assume property (@(posedge clk) !u_tp.release_take);
`endif

  a_profile :
  assume property (@(posedge clk) !sched_tp_start_valid ||
                   (sched_tp_start_req.esc.ctx.hdr.prof.user.poly[0] &&
                    (32'(sched_tp_start_req.esc.ctx.hdr.prof.user.erase_max) + 2 <= NK) &&
                    (sched_tp_start_req.route != TP_ROUTE_NONE)));

  // Bound monitor, the same as a_selection_bound of cbt_tp_sva: one counter
  // per word from its take to the collector's offer, stopped while the
  // output holds the release stream or a result, against B + w I of the
  // word and the words ahead of it.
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

  function automatic logic [COPY_BANK_W-1:0] next_bank(input logic [COPY_BANK_W-1:0] bank);
    return (bank == COPY_BANK_W'(COPY_BANKS - 1)) ? '0 : bank + 1'b1;
  endfunction

  logic                   take;
  logic                   release_take;
  logic                   release_leave;
  logic                   clear;
  logic                   flushing;
  logic                   collect_offer;
  logic [COPY_BANK_W-1:0] take_bank;
  logic [COPY_BANK_W-1:0] release_bank;
  tp_req_t                load_req;

  assign take          = u_tp.take;
  assign release_take  = u_tp.release_take;
  assign release_leave = u_tp.release_leave;
  assign clear         = u_tp.clear_q;
  assign flushing      = u_tp.flushing;
  assign collect_offer = u_tp.collect_release_valid;
  assign take_bank     = u_tp.take_bank_q;
  assign release_bank  = u_tp.release_bank_q;
  assign load_req      = u_tp.load_req;

  logic                   output_stall;
  logic                   offer_start;
  logic                   offer_seen_q;
  logic [    WORDS_W-1:0] words_ahead;
  logic [1:0]             holders_q    [COPY_BANKS];
  logic [  ELAPSED_W-1:0] elapsed_q    [COPY_BANKS];
  logic [  ELAPSED_W-1:0] limit_q      [COPY_BANKS];
  logic [COPY_BANK_W-1:0] bound_head_q;
  logic [COPY_BANK_W-1:0] bound_tail_q;
  logic [    WORDS_W-1:0] bound_count_q;
  logic [  ELAPSED_W-1:0] limit_now;
  logic [  ELAPSED_W-1:0] bound_own;
  logic [  ELAPSED_W-1:0] interval_own;
  logic [  ELAPSED_W-1:0] bound_most;
  logic [  ELAPSED_W-1:0] interval_most;
  logic [  ELAPSED_W-1:0] bound_of_q   [COPY_BANKS];
  logic [  ELAPSED_W-1:0] interval_of_q[COPY_BANKS];
  logic [ COPY_BANKS-1:0] ahead;

  assign output_stall = (tp_dma_valid && !tp_dma_ready) || (tp_ext_valid && !tp_ext_ready)
      || (tp_sched_done_valid && !tp_sched_done_ready);

  for (genvar bank = 0; bank < COPY_BANKS; bank++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        holders_q[bank] <= '0;
      end else begin
        holders_q[bank] <= holders_q[bank]
            + 2'(take && (take_bank == COPY_BANK_W'(bank)))
            - 2'(release_leave && (release_bank == COPY_BANK_W'(bank)));
      end
    end
  end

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
          && !(release_leave && (release_bank == COPY_BANK_W'(bank)));
      if (ahead[bank] && (bound_of_q[bank] > bound_most)) bound_most = bound_of_q[bank];
      if (ahead[bank] && (interval_of_q[bank] > interval_most)) interval_most = interval_of_q[bank];
    end
  end

  assign offer_start = collect_offer && !offer_seen_q;
  assign words_ahead = WORDS_W'($countones(ahead));
  assign limit_now   = bound_most + ELAPSED_W'(words_ahead) * interval_most;

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < COPY_BANKS; bank++) begin
      if (take && (take_bank == COPY_BANK_W'(bank))) begin
        bound_of_q[bank]    <= bound_own;
        interval_of_q[bank] <= interval_own;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || release_take) begin
      offer_seen_q <= 1'b0;
    end else if (collect_offer) begin
      offer_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || flushing) begin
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

  // The bound
  p_selection_bound :
  assert property (@(posedge clk) !rst_n || (bound_count_q == '0) || flushing ||
                   (elapsed_q[bound_head_q] <= limit_q[bound_head_q]));

  // Every offer belongs to a word taken
  p_offer_has_word :
  assert property (@(posedge clk) !rst_n || !offer_start || flushing || clear ||
                   (bound_count_q != '0));

`ifdef CBT_FORMAL_REACH
  // Expected to fail, at the first cycle in which a word reaches the
  // collector's offer, which shows that the rules above let a word through
  r_no_offer :
  assert property (@(posedge clk) !rst_n || !offer_start);
`endif

endmodule
