// Checks for cbt_tp_collect

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_tp_collect_sva
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic                           patterns_collect_valid,
    input logic                           patterns_collect_ready,
    input tp_root_beat_t                  patterns_collect_beat,
    input tp_req_t                        patterns_collect_req,
    input tp_word_t                       patterns_collect_word,
    input logic                           patterns_collect_parity_error,
    input logic                           collect_copy_rd_en,
    input logic          [     POS_W-1:0] collect_copy_rd_addr,
    input sym_llr_t                       copy_collect_rd_data,
    input logic                           copy_collect_rd_parity_error,
    input logic                           collect_release_valid,
    input logic                           collect_release_ready,
    input tp_req_t                        collect_release_req,
    input tp_word_t                       collect_release_word,
    input tp_select_t                     collect_release_select,
    input logic                           release_collect_rd_en,
    input logic          [EXT_CAND_W-1:0] release_collect_rd_cand,
    input logic          [ TP_DIFF_W-1:0] release_collect_rd_addr,
    input tp_diff_t                       collect_release_rd_data,
    input logic                           release_collect_done
);

  // Cycles from the take of a word's last beat to its offer: the merge
  // register, the copy read, its answer, the metric and the selection
  localparam int unsigned OFFER_DELAY = 5;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned ROOTS_W = $clog2(NK_MAX + 2);

  logic                         beat_fire;
  logic                         first_take;
  logic                         word_take;
  logic                         offer_fire;
  logic                         clear_q;
  logic                         in_word_q;
  logic                         last_end_q;
  logic                         last_decoded_q;
  logic       [   TP_PAT_W-1:0] last_pattern_q;
  logic       [      POS_W-1:0] last_index_q;

  // Words started, finished, offered and freed, as wrapping counts
  logic       [    COUNT_W-1:0] started_q;
  logic       [    COUNT_W-1:0] finished_q;
  logic       [    COUNT_W-1:0] offered_q;
  logic       [    COUNT_W-1:0] freed_q;
  logic       [    COUNT_W-1:0] held;
  logic       [    COUNT_W-1:0] taken;
  logic                         fill_slot;
  logic                         offer_slot;
  logic                         read_slot;

  // Offers due by the fixed delay
  logic       [OFFER_DELAY-1:0] last_delay_q;
  logic       [    COUNT_W-1:0] due_q;
  logic       [    COUNT_W-1:0] due;

  // What each word in hand brought and what its reads found
  tp_req_t                      req_q             [SLOTS];
  tp_word_t                     word_q            [SLOTS];
  logic                         flag_q            [SLOTS];
  logic                         parity_q          [SLOTS];
  logic       [TP_PATTERNS-1:0] decoded_q         [SLOTS];
  tp_select_t                   select_q          [SLOTS];

  // Copy reads, by the word and pattern of the beat in front of them
  logic                         read_word_q;
  logic                         read_decoded_q;
  logic                         read_beat_q;
  logic                         answer_q;
  logic                         answer_word_q;
  logic                         last_read_valid_q;
  logic                         pattern_end_q;
  logic                         boundary_q;
  logic       [      POS_W-1:0] last_read_addr_q;
  logic       [    TP_DIFF_W:0] reads_q;
  logic                         same_pattern;

  // Erasure guard: per word in hand, the patterns whose codeword differs
  // from h in more than n - k - 2 - f positions with sums not all zero
  logic       [   TP_PAT_W-1:0] read_pattern_q;
  logic       [   TP_PAT_W-1:0] answer_pattern_q;
  logic                         answer_first_q;
  logic       [    TP_DIFF_W:0] guard_count_q;
  logic       [    TP_DIFF_W:0] guard_count;
  logic                         guard_over;
  logic       [TP_PATTERNS-1:0] over_q            [SLOTS];
  logic       [TP_PATTERNS-1:0] offer_within;
  logic       [ TP_FOUND_W-1:0] offer_within_count;

  // Pattern framing and stalls
  logic       [    ROOTS_W-1:0] roots_q;
  logic       [     TP_ETA_W:0] stalls_q;
  logic       [ TP_ETA_MAX-1:0] used_tests;
  logic       [     TP_ETA_W:0] flips;
  logic       [     TP_PAT_W:0] last_pattern;
  logic                         first_wait_q;

  // List reads of the word being released
  logic                         list_read_q;
  logic                         list_in_range_q;
  logic       [      POS_W-1:0] list_n_q;
  logic       [  TP_DIFF_W-1:0] read_length;

  // Offered select
  tp_select_t                   offer_select;
  logic       [    TP_KEEP-1:0] rank_used;
  logic       [ TP_FOUND_W-1:0] offer_decoded;
  logic       [     TP_PAT_W:0] offer_patterns;

  assign beat_fire  = patterns_collect_valid && patterns_collect_ready;
  assign first_take = beat_fire && !in_word_q;
  assign word_take  = beat_fire && patterns_collect_beat.word_last;
  assign offer_fire = collect_release_valid && collect_release_ready;

  assign held       = started_q - freed_q;
  assign taken      = offered_q - freed_q;
  assign fill_slot  = finished_q[0];
  assign offer_slot = offered_q[0];
  assign read_slot  = freed_q[0];
  assign due        = due_q + COUNT_W'(last_delay_q[OFFER_DELAY-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q      <= 1'b0;
      in_word_q    <= 1'b0;
      started_q    <= '0;
      finished_q   <= '0;
      offered_q    <= '0;
      freed_q      <= '0;
      last_delay_q <= '0;
      due_q        <= '0;
      answer_q     <= 1'b0;
      first_wait_q <= 1'b0;
    end else begin
      clear_q <= clear;
      if (clear) begin
        in_word_q    <= 1'b0;
        started_q    <= '0;
        finished_q   <= '0;
        offered_q    <= '0;
        freed_q      <= '0;
        last_delay_q <= '0;
        due_q        <= '0;
        answer_q     <= 1'b0;
        first_wait_q <= 1'b0;
      end else begin
        if (word_take) begin
          in_word_q <= 1'b0;
        end else if (first_take) begin
          in_word_q <= 1'b1;
        end
        if (first_take) started_q <= started_q + 1'b1;
        if (word_take) finished_q <= finished_q + 1'b1;
        if (offer_fire) offered_q <= offered_q + 1'b1;
        if (release_collect_done && taken != '0) freed_q <= freed_q + 1'b1;
        last_delay_q <= {last_delay_q[OFFER_DELAY-2:0], word_take};
        due_q <= due - COUNT_W'(offer_fire);
        answer_q <= collect_copy_rd_en;
        first_wait_q <= patterns_collect_valid && !patterns_collect_ready && !in_word_q
            && (held < COUNT_W'(SLOTS));
      end
    end
  end

  // The word in hand, from its first beat
  always_ff @(posedge clk) begin
    if (first_take) begin
      req_q[fill_slot]     <= patterns_collect_req;
      word_q[fill_slot]    <= patterns_collect_word;
      decoded_q[fill_slot] <= '0;
    end
    if (beat_fire && patterns_collect_beat.decoded) begin
      decoded_q[fill_slot][patterns_collect_beat.pattern] <= 1'b1;
    end
    if (offer_fire) begin
      select_q[offer_slot] <= collect_release_select;
    end
  end

  // Parity: the input flag, then any copy answer of the word
  always_ff @(posedge clk) begin
    if (first_take) begin
      flag_q[fill_slot]   <= patterns_collect_parity_error;
      parity_q[fill_slot] <= patterns_collect_parity_error;
    end
    if (answer_q && copy_collect_rd_parity_error) begin
      parity_q[answer_word_q] <= 1'b1;
    end
  end

  // A read belongs to the beat shown in the cycle before it
  always_ff @(posedge clk) begin
    read_word_q      <= fill_slot;
    read_decoded_q   <= patterns_collect_beat.decoded;
    read_pattern_q   <= patterns_collect_beat.pattern;
    read_beat_q      <= patterns_collect_valid && !clear;
    answer_word_q    <= read_word_q;
    answer_pattern_q <= read_pattern_q;
    answer_first_q   <= collect_copy_rd_en && !same_pattern;
  end

  // Guard count of the pattern being answered
  assign guard_count = (answer_first_q ? '0 : guard_count_q)
      + (TP_DIFF_W + 1)'(copy_collect_rd_data != '0);
  assign guard_over = req_q[answer_word_q].esc.ctx.hdr.prof.user.erase_en
      && (word_q[answer_word_q].erasures.count != '0)
      && (32'(guard_count) + 32'(word_q[answer_word_q].erasures.count) + 32'd2
          > 32'(req_q[answer_word_q].esc.ctx.hdr.prof.nk));

  always_ff @(posedge clk) begin
    if (answer_q) begin
      guard_count_q <= guard_count;
    end
    if (first_take) begin
      over_q[fill_slot] <= '0;
    end
    if (answer_q && guard_over) begin
      over_q[answer_word_q][answer_pattern_q] <= 1'b1;
    end
  end

  // Reads of one pattern follow each other with no pattern end taken
  // between the beats in front of them
  assign same_pattern = last_read_valid_q && !boundary_q;

  always_ff @(posedge clk) begin
    pattern_end_q <= beat_fire && patterns_collect_beat.last;
    boundary_q    <= collect_copy_rd_en ? pattern_end_q : (boundary_q || pattern_end_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read_valid_q <= 1'b0;
    end else if (clear) begin
      last_read_valid_q <= 1'b0;
    end else if (collect_copy_rd_en) begin
      last_read_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (collect_copy_rd_en) begin
      last_read_addr_q <= collect_copy_rd_addr;
      reads_q          <= same_pattern ? reads_q + 1'b1 : (TP_DIFF_W + 1)'(1);
    end
  end

  // Beats of the pattern so far, and the cycles it held a beat back
  assign used_tests   = TP_ETA_MAX'((1 << patterns_collect_word.eta) - 1);
  assign flips        = (TP_ETA_W + 1)'($countones(patterns_collect_beat.pattern & used_tests));
  assign last_pattern = (TP_PAT_W + 1)'((1 << patterns_collect_word.eta) - 1);

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      last_end_q <= patterns_collect_beat.last;
      last_decoded_q <= patterns_collect_beat.decoded;
      last_pattern_q <= patterns_collect_beat.pattern;
      last_index_q <= patterns_collect_beat.index;
      roots_q <= (patterns_collect_beat.first ? '0 : roots_q)
          + ROOTS_W'(patterns_collect_beat.root_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalls_q <= '0;
    end else if (clear || (beat_fire && patterns_collect_beat.last)) begin
      stalls_q <= '0;
    end else if (patterns_collect_valid && !patterns_collect_ready && in_word_q) begin
      stalls_q <= stalls_q + 1'b1;
    end
  end

  // List reads: the word read is the oldest one not freed
  always_comb begin
    read_length = '0;
    for (int unsigned rank = 0; rank < TP_KEEP; rank++) begin
      if (release_collect_rd_cand == EXT_CAND_W'(rank))
        read_length = select_q[read_slot].length[rank];
    end
  end

  always_ff @(posedge clk) begin
    list_read_q <= release_collect_rd_en && (taken != '0) && !clear;
    list_in_range_q <= (release_collect_rd_cand < select_q[read_slot].kept)
        && (release_collect_rd_addr < read_length);
    list_n_q <= req_q[read_slot].esc.ctx.hdr.prof.user.n;
  end

  // Offered select
  assign offer_select   = collect_release_select;
  assign offer_decoded  = TP_FOUND_W'($countones(decoded_q[offer_slot]));
  assign offer_patterns = (TP_PAT_W + 1)'((1 << collect_release_word.eta) - 1);
  assign offer_within = decoded_q[offer_slot] & ~over_q[offer_slot];
  assign offer_within_count = TP_FOUND_W'($countones(offer_within));

  always_comb begin
    for (int unsigned rank = 0; rank < TP_KEEP; rank++) begin
      rank_used[rank] = EXT_CAND_W'(rank) < offer_select.kept;
    end
  end

  default clocking @(posedge clk);
  endclocking
  // A clear takes effect at the end of its cycle, so the properties stand
  // down in the clear cycle and the one after it
  default disable iff (!rst_n || clear || clear_q);

  // Known control
  a_control_known :
  assert property (disable iff (!rst_n) !$isunknown(
      {
        clear,
        patterns_collect_valid,
        patterns_collect_ready,
        collect_copy_rd_en,
        collect_release_valid,
        collect_release_ready,
        release_collect_rd_en,
        release_collect_done
      }
  ));

  a_beat_known :
  assert property (patterns_collect_valid |-> !$isunknown(
      {patterns_collect_beat, patterns_collect_word.eta, patterns_collect_parity_error}
  ));

  a_offer_known :
  assert property (collect_release_valid |-> !$isunknown(collect_release_select));

  a_copy_read_known :
  assert property (collect_copy_rd_en |-> !$isunknown(collect_copy_rd_addr));

  a_copy_answer_known :
  assert property (answer_q |-> !$isunknown({copy_collect_rd_data, copy_collect_rd_parity_error}));

  // A clear drops everything
  a_clear_no_take :
  assert property (disable iff (!rst_n) clear |-> !patterns_collect_ready);

  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> !collect_release_valid && !collect_copy_rd_en);

  // Input beats: held while waiting, the word stable until its last beat
  a_beat_hold :
  assert property (patterns_collect_valid && !patterns_collect_ready |=> patterns_collect_valid
                   && $stable(
      patterns_collect_beat
  ));

  a_word_stable :
  assert property (in_word_q && patterns_collect_valid |-> patterns_collect_req == req_q[fill_slot]
                   && patterns_collect_word == word_q[fill_slot]
                   && patterns_collect_parity_error == flag_q[fill_slot]);

  // Beat framing: patterns in order from 0, roots ascending below n, at most
  // NK_MAX of them, and a beat without a root only alone
  a_first_beat_of_word :
  assert property (first_take |-> patterns_collect_beat.first && patterns_collect_beat.pattern == '0);

  a_pattern_next :
  assert property (beat_fire && in_word_q && last_end_q |-> patterns_collect_beat.first
                   && patterns_collect_beat.pattern == last_pattern_q + 1'b1);

  a_pattern_same :
  assert property (beat_fire && in_word_q && !last_end_q |-> !patterns_collect_beat.first
                   && patterns_collect_beat.pattern == last_pattern_q
                   && patterns_collect_beat.decoded == last_decoded_q
                   && patterns_collect_beat.root_valid
                   && patterns_collect_beat.index > last_index_q);

  a_beat_without_root :
  assert property (patterns_collect_valid && !patterns_collect_beat.root_valid
                   |-> patterns_collect_beat.first && patterns_collect_beat.last);

  a_root_in_word :
  assert property (patterns_collect_valid && patterns_collect_beat.root_valid
                   |-> patterns_collect_beat.index < patterns_collect_req.esc.ctx.hdr.prof.user.n);

  a_roots_per_pattern :
  assert property (beat_fire && !patterns_collect_beat.first
                   |-> roots_q + ROOTS_W'(patterns_collect_beat.root_valid) <= ROOTS_W'(NK_MAX));

  a_word_last :
  assert property (patterns_collect_valid && patterns_collect_beat.word_last
                   |-> patterns_collect_beat.last
                   && (TP_PAT_W + 1)'(patterns_collect_beat.pattern) == last_pattern);

  a_last_is_word_last :
  assert property (patterns_collect_valid && patterns_collect_beat.last
                   && (TP_PAT_W + 1)'(patterns_collect_beat.pattern) == last_pattern
                   |-> patterns_collect_beat.word_last);

  // Beat rate: a pattern that is not decoded goes at one beat per cycle, and
  // a decoded one holds its beats back for at most one cycle per flip
  a_undecoded_at_once :
  assert property (in_word_q && patterns_collect_valid && !patterns_collect_beat.decoded
                   |-> patterns_collect_ready);

  a_stalls_per_flip :
  assert property (patterns_collect_valid && in_word_q |-> stalls_q <= flips);

  // A word starts only while a bank is free, and then one cycle after it
  // is shown
  a_start_bank_free :
  assert property (first_take |-> held < COUNT_W'(SLOTS));

  a_start_delay :
  assert property (first_wait_q && patterns_collect_valid && !in_word_q
                   && held < COUNT_W'(SLOTS) |-> patterns_collect_ready);

  // Copy reads: only for the entries of decoded patterns, below n, in
  // ascending stream index, at most TP_DIFF_MAX per pattern
  a_copy_read_decoded :
  assert property (collect_copy_rd_en |-> read_beat_q && read_decoded_q);

  a_copy_read_in_word :
  assert property (collect_copy_rd_en
                   |-> collect_copy_rd_addr < req_q[read_word_q].esc.ctx.hdr.prof.user.n);

  a_copy_read_order :
  assert property (collect_copy_rd_en && same_pattern |-> collect_copy_rd_addr > last_read_addr_q
                   && reads_q < (TP_DIFF_W + 1)'(TP_DIFF_MAX));

  // Offer: a fixed time after each word's last beat, in word order, held
  // until taken
  a_offer_delay :
  assert property (collect_release_valid == (due != '0));

  a_offer_hold :
  assert property (collect_release_valid && !collect_release_ready |=> collect_release_valid
                   && $stable(
      collect_release_req
  ) && $stable(
      collect_release_word
  ) && $stable(
      collect_release_select
  ));

  a_offer_word :
  assert property (collect_release_valid |-> collect_release_req == req_q[offer_slot]
                   && collect_release_word == word_q[offer_slot]);

  // Select: TP_FOUND up to the decoded patterns within the erasure guard, the
  // first five kept, sorted by metric and pattern, zero past the number kept,
  // and the parity flag
  a_found_bound :
  assert property (collect_release_valid |-> offer_select.found <= offer_within_count
                   && (offer_select.found != '0) == (offer_within_count != '0));

  a_kept :
  assert property (collect_release_valid
                   |-> 32'(offer_select.kept) == ((offer_select.found > TP_FOUND_W'(TP_KEEP))
                   ? TP_KEEP : 32'(offer_select.found)));

  a_parity :
  assert property (collect_release_valid |-> offer_select.parity_error == parity_q[offer_slot]);

  for (genvar rank = 0; rank < TP_KEEP; rank++) begin : g_rank
    a_rank_pattern :
    assert property (collect_release_valid && rank_used[rank]
                     |-> (TP_PAT_W + 1)'(offer_select.pattern[rank]) <= offer_patterns
                     && offer_within[offer_select.pattern[rank]]);

    a_rank_length :
    assert property (collect_release_valid && rank_used[rank]
                     |-> offer_select.length[rank] <= TP_DIFF_W'(TP_DIFF_MAX));

    a_rank_unused_zero :
    assert property (collect_release_valid && !rank_used[rank]
                     |-> offer_select.metric[rank] == '0 && offer_select.pattern[rank] == '0
                     && offer_select.length[rank] == '0);

    if (rank > 0) begin : g_order
      a_rank_order :
      assert property (collect_release_valid && rank_used[rank]
                       |-> {offer_select.metric[rank-1], offer_select.pattern[rank-1]}
                       < {offer_select.metric[rank], offer_select.pattern[rank]});
    end
  end

  // Release side: done only for a taken word, list data one cycle after the
  // read, nonzero differences below n inside a list and zero outside
  a_done_taken :
  assert property (release_collect_done |-> taken != '0);

  a_list_entry :
  assert property (list_read_q && list_in_range_q |-> collect_release_rd_data.diff != '0
                   && collect_release_rd_data.index < list_n_q);

  a_list_outside :
  assert property (list_read_q && !list_in_range_q |-> collect_release_rd_data == '0);

  // Covers
  c_offer_stalled :
  cover property (collect_release_valid && !collect_release_ready);

  c_more_than_kept :
  cover property (collect_release_valid && offer_select.found > TP_FOUND_W'(TP_KEEP));

  c_duplicate :
  cover property (collect_release_valid && offer_select.found < offer_decoded);

  c_guard_drop :
  cover property (collect_release_valid && (decoded_q[offer_slot] & over_q[offer_slot]) != '0);

  c_metric_tie :
  cover property (collect_release_valid && offer_select.kept >= 2
                  && offer_select.metric[0] == offer_select.metric[1]);

  c_full_list :
  cover property (collect_release_valid && offer_select.length[0] == TP_DIFF_W'(TP_DIFF_MAX));

  c_copy_parity :
  cover property (collect_release_valid && offer_select.parity_error && !flag_q[offer_slot]);

  c_flip_stall :
  cover property (patterns_collect_valid && !patterns_collect_ready && in_word_q);

  c_both_banks :
  cover property (held == COUNT_W'(SLOTS) && collect_release_valid);

  c_clear_in_word :
  cover property (disable iff (!rst_n) clear && in_word_q);

endmodule

bind cbt_tp_collect cbt_tp_collect_sva u_cbt_tp_collect_sva (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .clear                        (clear),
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

/* verilator lint_on SYNCASYNCNET */
