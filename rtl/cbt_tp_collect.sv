// Collector of the test-pattern decoder. We merge the flipped test positions
// of each decoded pattern into its root beats, one difference per cycle, and
// send every nonzero difference down a four-stage pipeline that reads the copy
// for the metric and writes the entry into the bank's scratch list buffer. At
// the pattern's end a new signature raises TP_FOUND, and a codeword that ranks
// among the best five swaps its scratch buffer into the sorted list. Two banks
// let the release stage read one word while the next one is collected.
module cbt_tp_collect
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // pattern beats and their word
    input  logic          patterns_collect_valid,
    output logic          patterns_collect_ready,
    input  tp_root_beat_t patterns_collect_beat,
    input  tp_req_t       patterns_collect_req,
    input  tp_word_t      patterns_collect_word,
    input  logic          patterns_collect_parity_error,

    // copy reads
    output logic                 collect_copy_rd_en,
    output logic     [POS_W-1:0] collect_copy_rd_addr,
    input  sym_llr_t             copy_collect_rd_data,
    input  logic                 copy_collect_rd_parity_error,

    // selected codewords
    output logic       collect_release_valid,
    input  logic       collect_release_ready,
    output tp_req_t    collect_release_req,
    output tp_word_t   collect_release_word,
    output tp_select_t collect_release_select,

    // list reads
    input  logic                      release_collect_rd_en,
    input  logic     [EXT_CAND_W-1:0] release_collect_rd_cand,
    input  logic     [ TP_DIFF_W-1:0] release_collect_rd_addr,
    output tp_diff_t                  collect_release_rd_data,
    input  logic                      release_collect_done
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BUFFERS = TP_KEEP + 1;
  localparam int unsigned BUFFER_W = $clog2(BUFFERS);
  localparam int unsigned TEST_W = $clog2(TP_ETA_MAX);
  localparam int unsigned SIG_INDEX_W = $clog2(TP_PATTERNS);
  localparam int unsigned PAIRS = BITS_PER_SYM / 2;
  localparam int unsigned PAIR_W = REL_W + 1;
  localparam int unsigned ENTRY_SUM_W = REL_W + $clog2(BITS_PER_SYM);
  localparam logic [EXT_CAND_W-1:0] KEEP_COUNT = EXT_CAND_W'(TP_KEEP);

  typedef enum logic {
    COLLECT_IDLE = 1'b0,
    COLLECT_WORD = 1'b1
  } collect_state_e;

  typedef enum logic [1:0] {
    BANK_FREE  = 2'd0,
    BANK_FILL  = 2'd1,
    BANK_OFFER = 2'd2,
    BANK_READ  = 2'd3
  } bank_state_e;

  // A test position in stream order, with its number in the word
  typedef struct packed {
    logic              used;
    logic [TEST_W-1:0] test;
    logic [POS_W-1:0]  index;
    gf_t               flip;
  } ordered_test_t;

  // What the merge hands on in a cycle: a difference entry, the end of a
  // pattern, or both
  typedef struct packed {
    logic                  entry;
    logic                  pattern_end;
    logic                  word_end;
    logic                  decoded;
    logic [TP_PAT_W-1:0]   pattern;
    logic                  bank;
    tp_diff_t              diff;
    logic [TP_ETA_MAX-1:0] test_hit;
  } merge_token_t;

  // The same with the entry's place in the list (the length at the end) and
  // the pattern's signature so far
  typedef struct packed {
    logic                 entry;
    logic                 pattern_end;
    logic                 word_end;
    logic                 decoded;
    logic [TP_PAT_W-1:0]  pattern;
    logic                 bank;
    tp_diff_t             diff;
    logic [TP_DIFF_W-1:0] address;
    tp_sig_t              signature;
  } entry_token_t;

  // Merge state
  collect_state_e state_q;
  logic fill_bank_q;
  logic start;
  logic beat_step;
  logic beat_take;
  logic word_done;
  tp_root_beat_t beat;

  logic [TP_ETA_MAX-1:0] start_used;
  logic [TP_ETA_MAX-1:0][POS_W+TEST_W:0] start_key;
  logic [TP_ETA_MAX-1:0][TEST_W-1:0] start_rank;
  ordered_test_t [TP_ETA_MAX-1:0] start_order;
  ordered_test_t [TP_ETA_MAX-1:0] order_q;
  logic [TP_ETA_MAX-1:0] test_used_q;
  logic [TP_ETA_MAX-1:0][POS_W-1:0] test_index_q;

  logic hold_q;
  logic root_done_q;
  logic [TP_ETA_MAX-1:0] pending_q;
  logic [TP_ETA_MAX-1:0] pattern_mask;
  logic [TP_ETA_MAX-1:0] pending;
  logic [TP_ETA_MAX-1:0] pending_next;
  logic [TP_ETA_MAX-1:0] root_hit;
  logic flip_any;
  logic [TEST_W-1:0] flip_slot;
  logic [POS_W-1:0] flip_index;
  gf_t flip_symbol;
  logic [TEST_W-1:0] flip_test;
  logic root_due;
  logic flip_first;
  logic root_now;
  logic merged;
  logic consume;
  merge_token_t merge_token;
  logic merge_valid;

  // Pipeline
  logic valid_s1;
  merge_token_t token_s1;
  logic [TP_DIFF_W-1:0] count_q;
  tp_sig_t signature_acc_q;
  tp_sig_t signature_now;

  logic valid_s2;
  entry_token_t token_s2;
  logic informative_s2;
  logic [BITS_PER_SYM-1:0][REL_W-1:0] magnitude_s2;
  logic [PAIRS-1:0][PAIR_W-1:0] pair_s2;

  logic valid_s3;
  entry_token_t token_s3;
  logic informative_s3;
  logic [TP_DIFF_W-1:0] informative_acc_q;
  logic [TP_DIFF_W-1:0] informative_now;
  logic guard_pass_s3;
  logic [PAIRS-1:0][PAIR_W-1:0] pair_s3;
  logic [ENTRY_SUM_W-1:0] entry_sum_s3;
  logic [EXT_METRIC_W-1:0] metric_acc_q;
  logic [EXT_METRIC_W-1:0] metric_now;

  logic valid_s4;
  entry_token_t token_s4;
  logic [EXT_METRIC_W-1:0] metric_s4;

  // Selection
  tp_sig_t signature_q[TP_PATTERNS];
  logic [TP_PATTERNS-1:0] signature_valid_q;
  logic [TP_PATTERNS-1:0] signature_match;
  logic duplicate;
  logic new_codeword;
  logic enter;
  logic [TP_KEEP-1:0] ahead;
  logic [TP_DIFF_W-1:0] length_s4;
  logic decide_bank;
  logic [SIG_INDEX_W-1:0] signature_slot;
  logic [EXT_CAND_W-1:0] kept_next;
  logic [TP_KEEP-1:0][EXT_METRIC_W-1:0] metric_next;
  logic [TP_KEEP-1:0][TP_PAT_W-1:0] pattern_next;
  logic [TP_KEEP-1:0][TP_DIFF_W-1:0] length_next;
  logic [TP_KEEP-1:0][BUFFER_W-1:0] buffer_next;

  // Banks
  bank_state_e bank_state_q[BANKS];
  logic offer_bank_q;
  logic read_bank_q;
  logic offer_fire;
  logic bank_done;
  tp_req_t req_q[BANKS];
  tp_word_t word_q[BANKS];
  logic [TP_FOUND_W-1:0] found_q[BANKS];
  logic [EXT_CAND_W-1:0] kept_q[BANKS];
  logic [TP_KEEP-1:0][EXT_METRIC_W-1:0] metric_q[BANKS];
  logic [TP_KEEP-1:0][TP_PAT_W-1:0] pattern_q[BANKS];
  logic [TP_KEEP-1:0][TP_DIFF_W-1:0] length_q[BANKS];
  logic [TP_KEEP-1:0][BUFFER_W-1:0] buffer_q[BANKS];
  logic [BUFFER_W-1:0] scratch_q[BANKS];
  logic [POS_W-1:0] guard_limit_q[BANKS];
  logic parity_q[BANKS];
  logic list_write;
  tp_diff_t list_q[BANKS][BUFFERS][TP_DIFF_MAX];

  // List reads
  tp_diff_t buffer_entry[BUFFERS];
  logic [TP_KEEP-1:0] rank_in_list;
  tp_diff_t [TP_KEEP-1:0] rank_entry;
  tp_diff_t read_entry;
  tp_diff_t read_data_q;

  // Word start and end
  assign beat = patterns_collect_beat;
  assign start = (state_q == COLLECT_IDLE) && patterns_collect_valid && !clear
      && (bank_state_q[fill_bank_q] == BANK_FREE);
  assign beat_step = (state_q == COLLECT_WORD) && patterns_collect_valid && !clear;
  assign beat_take = beat_step && consume;
  assign word_done = beat_take && beat.word_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COLLECT_IDLE;
    end else if (clear) begin
      state_q <= COLLECT_IDLE;
    end else if (start) begin
      state_q <= COLLECT_WORD;
    end else if (word_done) begin
      state_q <= COLLECT_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank_q <= 1'b0;
    end else if (clear) begin
      fill_bank_q <= 1'b0;
    end else if (word_done) begin
      fill_bank_q <= !fill_bank_q;
    end
  end

  // Test positions in stream order
  // Positions past eta sort behind the used ones, and the test number breaks
  // ties, so the ranks are always a permutation.
  always_comb begin
    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      start_used[test] = TP_ETA_W'(test) < patterns_collect_word.eta;
      start_key[test]  = {!start_used[test], patterns_collect_word.test[test].index, TEST_W'(test)};
    end
    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      start_rank[test] = '0;
      for (int unsigned other = 0; other < TP_ETA_MAX; other++) begin
        if (start_key[other] < start_key[test]) begin
          start_rank[test] = start_rank[test] + 1'b1;
        end
      end
    end
    for (int unsigned slot = 0; slot < TP_ETA_MAX; slot++) begin
      start_order[slot] = '0;
      for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
        if (start_rank[test] == TEST_W'(slot)) begin
          start_order[slot].used  = start_used[test];
          start_order[slot].test  = TEST_W'(test);
          start_order[slot].index = patterns_collect_word.test[test].index;
          start_order[slot].flip  = patterns_collect_word.test[test].flip;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      order_q     <= start_order;
      test_used_q <= start_used;
      for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
        test_index_q[test] <= patterns_collect_word.test[test].index;
      end
    end
  end

  // Merge of the flips into the roots
  // A flip below the held root goes first, one at the root's index merges
  // with it, and flips above the last root follow it while its beat waits.
  always_comb begin
    for (int unsigned slot = 0; slot < TP_ETA_MAX; slot++) begin
      pattern_mask[slot] = order_q[slot].used && beat.pattern[order_q[slot].test];
    end
    pending   = (beat.first && !hold_q) ? pattern_mask : pending_q;

    flip_any  = 1'b0;
    flip_slot = '0;
    for (int slot = TP_ETA_MAX - 1; slot >= 0; slot--) begin
      if (pending[slot]) begin
        flip_any  = 1'b1;
        flip_slot = TEST_W'(slot);
      end
    end
    flip_index  = order_q[flip_slot].index;
    flip_symbol = order_q[flip_slot].flip;
    flip_test   = order_q[flip_slot].test;

    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      root_hit[test] = test_used_q[test] && (test_index_q[test] == beat.index);
    end

    root_due     = beat.root_valid && !root_done_q;
    flip_first   = flip_any && (!root_due || (flip_index < beat.index));
    root_now     = root_due && !flip_first;
    merged       = root_now && flip_any && (flip_index == beat.index);

    pending_next = pending;
    if (flip_first || merged) begin
      pending_next[flip_slot] = 1'b0;
    end

    if (!beat.decoded) begin
      consume = 1'b1;
    end else if (root_now) begin
      consume = !beat.last || (pending_next == '0);
    end else begin
      consume = !root_due && (pending_next == '0);
    end
  end

  always_comb begin
    merge_token.pattern_end = consume && beat.last;
    merge_token.word_end    = consume && beat.word_last;
    merge_token.decoded     = beat.decoded;
    merge_token.pattern     = beat.pattern;
    merge_token.bank        = fill_bank_q;
    if (flip_first) begin
      merge_token.diff.index = flip_index;
      merge_token.diff.diff  = flip_symbol;
      merge_token.test_hit   = TP_ETA_MAX'(1) << flip_test;
    end else begin
      merge_token.diff.index = beat.index;
      merge_token.diff.diff  = beat.value ^ (merged ? flip_symbol : '0);
      merge_token.test_hit   = root_hit;
    end
    merge_token.entry = beat.decoded && (flip_first || root_now) && (merge_token.diff.diff != '0);
  end

  assign merge_valid = beat_step && (merge_token.entry || merge_token.pattern_end);
  assign patterns_collect_ready = (state_q == COLLECT_WORD) && !clear
      && (!patterns_collect_valid || consume);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= 1'b0;
      root_done_q <= 1'b0;
    end else if (clear || start || beat_take) begin
      hold_q      <= 1'b0;
      root_done_q <= 1'b0;
    end else if (beat_step) begin
      hold_q      <= 1'b1;
      root_done_q <= root_done_q || root_now;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_step) begin
      pending_q <= pending_next;
    end
  end

  // Stage 1: entry count, signature and copy read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= merge_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      token_s1 <= merge_token;
    end
  end

  // The signature holds the differences from h at the test positions. The
  // hard decisions there are the same for every pattern of the word, so
  // equal differences mean equal symbols c(t).
  always_comb begin
    signature_now = signature_acc_q;
    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      if (token_s1.entry && token_s1.test_hit[test]) begin
        signature_now[test] = token_s1.diff.diff;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q         <= '0;
      signature_acc_q <= '0;
    end else if (clear) begin
      count_q         <= '0;
      signature_acc_q <= '0;
    end else if (valid_s1) begin
      count_q         <= token_s1.pattern_end ? '0 : count_q + TP_DIFF_W'(token_s1.entry);
      signature_acc_q <= token_s1.pattern_end ? '0 : signature_now;
    end
  end

  assign collect_copy_rd_en   = valid_s1 && token_s1.entry;
  assign collect_copy_rd_addr = token_s1.diff.index;

  // Stage 2: the copy answers, magnitudes of the differing bits in pairs
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      token_s2.entry       <= token_s1.entry;
      token_s2.pattern_end <= token_s1.pattern_end;
      token_s2.word_end    <= token_s1.word_end;
      token_s2.decoded     <= token_s1.decoded;
      token_s2.pattern     <= token_s1.pattern;
      token_s2.bank        <= token_s1.bank;
      token_s2.diff        <= token_s1.diff;
      token_s2.address     <= count_q;
      token_s2.signature   <= signature_now;
    end
  end

  // The magnitude of -128 wraps to 8'h80, which reads as 128 unsigned
  always_comb begin
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      magnitude_s2[b] = '0;
      if (token_s2.entry && token_s2.diff.diff[b]) begin
        magnitude_s2[b] = copy_collect_rd_data[b][LLR_W-1]
            ? (~copy_collect_rd_data[b] + REL_W'(1)) : copy_collect_rd_data[b];
      end
    end
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      pair_s2[pair] = PAIR_W'(magnitude_s2[2*pair]) + PAIR_W'(magnitude_s2[2*pair+1]);
    end
  end

  // An entry counts toward the erasure guard when its sums are not all zero.
  // Zero sums are an erasure only with ERASE_EN, but without it the guard
  // limit is out of reach, so the count need not know.
  assign informative_s2 = token_s2.entry && (copy_collect_rd_data != '0);

  // Stage 3: the entry's sum, the pattern's metric and its guard count
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      token_s3       <= token_s2;
      pair_s3        <= pair_s2;
      informative_s3 <= informative_s2;
    end
  end

  assign entry_sum_s3 = ENTRY_SUM_W'(pair_s3[0]) + ENTRY_SUM_W'(pair_s3[1])
      + ENTRY_SUM_W'(pair_s3[2]) + ENTRY_SUM_W'(pair_s3[3]);
  assign metric_now = metric_acc_q + EXT_METRIC_W'(entry_sum_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_acc_q <= '0;
    end else if (clear) begin
      metric_acc_q <= '0;
    end else if (valid_s3) begin
      metric_acc_q <= token_s3.pattern_end ? '0 : metric_now;
    end
  end

  assign informative_now = informative_acc_q + TP_DIFF_W'(informative_s3);
  assign guard_pass_s3 = POS_W'(informative_now) <= guard_limit_q[token_s3.bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      informative_acc_q <= '0;
    end else if (clear) begin
      informative_acc_q <= '0;
    end else if (valid_s3) begin
      informative_acc_q <= token_s3.pattern_end ? '0 : informative_now;
    end
  end

  // Stage 4: list write and, at a pattern's end, the selection. A codeword
  // beyond the erasure guard goes on as if its pattern had not decoded.
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      token_s4         <= token_s3;
      token_s4.decoded <= token_s3.decoded && guard_pass_s3;
      metric_s4        <= metric_now;
    end
  end

  assign decide_bank = token_s4.bank;
  assign length_s4   = token_s4.address + TP_DIFF_W'(token_s4.entry);

  always_comb begin
    for (int unsigned slot = 0; slot < TP_PATTERNS; slot++) begin
      signature_match[slot] = signature_valid_q[slot] && (signature_q[slot] == token_s4.signature);
    end
    duplicate = |signature_match;
    new_codeword = valid_s4 && token_s4.pattern_end && token_s4.decoded && !duplicate;

    // Kept codewords that stay ahead of the new one
    for (int unsigned rank = 0; rank < TP_KEEP; rank++) begin
      ahead[rank] = (EXT_CAND_W'(rank) < kept_q[decide_bank])
          && ({metric_q[decide_bank][rank], pattern_q[decide_bank][rank]}
              < {metric_s4, token_s4.pattern});
    end
    enter = new_codeword && !ahead[TP_KEEP-1];
  end

  // Insertion: ranks ahead stay, the new codeword takes the first rank
  // behind them, and the rest move down one
  always_comb begin
    kept_next = kept_q[decide_bank] + EXT_CAND_W'(kept_q[decide_bank] < KEEP_COUNT);
    metric_next = metric_q[decide_bank];
    pattern_next = pattern_q[decide_bank];
    length_next = length_q[decide_bank];
    buffer_next = buffer_q[decide_bank];
    if (!ahead[0]) begin
      metric_next[0]  = metric_s4;
      pattern_next[0] = token_s4.pattern;
      length_next[0]  = length_s4;
      buffer_next[0]  = scratch_q[decide_bank];
    end
    for (int unsigned rank = 1; rank < TP_KEEP; rank++) begin
      if (!ahead[rank] && ahead[rank-1]) begin
        metric_next[rank]  = metric_s4;
        pattern_next[rank] = token_s4.pattern;
        length_next[rank]  = length_s4;
        buffer_next[rank]  = scratch_q[decide_bank];
      end else if (!ahead[rank]) begin
        metric_next[rank]  = metric_q[decide_bank][rank-1];
        pattern_next[rank] = pattern_q[decide_bank][rank-1];
        length_next[rank]  = length_q[decide_bank][rank-1];
        buffer_next[rank]  = buffer_q[decide_bank][rank-1];
      end
    end
  end

  assign signature_slot = found_q[decide_bank][SIG_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (new_codeword && (found_q[decide_bank] < TP_FOUND_W'(TP_PATTERNS))) begin
      signature_q[signature_slot] <= token_s4.signature;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signature_valid_q <= '0;
    end else if (clear) begin
      signature_valid_q <= '0;
    end else if (valid_s4 && token_s4.word_end) begin
      signature_valid_q <= '0;
    end else if (new_codeword && (found_q[decide_bank] < TP_FOUND_W'(TP_PATTERNS))) begin
      signature_valid_q[signature_slot] <= 1'b1;
    end
  end

  // Per bank: the word, TP_FOUND, parity and the sorted list of codewords
  // with their buffers. The new codeword takes the scratch buffer and the
  // last buffer of the list, kept or not, becomes the scratch.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_ff @(posedge clk) begin
      if (start && (fill_bank_q == 1'(bank))) begin
        req_q[bank]  <= patterns_collect_req;
        word_q[bank] <= patterns_collect_word;
      end
    end

    // Erasure guard n - k - 2 - f, all ones without erasures
    always_ff @(posedge clk) begin
      if (start && (fill_bank_q == 1'(bank))) begin
        if (patterns_collect_req.esc.ctx.hdr.prof.user.erase_en
            && (patterns_collect_word.erasures.count != '0)) begin
          guard_limit_q[bank] <= POS_W'(patterns_collect_req.esc.ctx.hdr.prof.nk) - POS_W'(2)
              - patterns_collect_word.erasures.count;
        end else begin
          guard_limit_q[bank] <= '1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (start && (fill_bank_q == 1'(bank))) begin
        parity_q[bank] <= patterns_collect_parity_error;
      end else if (valid_s2 && token_s2.entry && (token_s2.bank == 1'(bank))
                   && copy_collect_rd_parity_error) begin
        parity_q[bank] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (start && (fill_bank_q == 1'(bank))) begin
        found_q[bank] <= '0;
      end else if (new_codeword && (decide_bank == 1'(bank))) begin
        found_q[bank] <= found_q[bank] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (start && (fill_bank_q == 1'(bank))) begin
        kept_q[bank]    <= '0;
        metric_q[bank]  <= '0;
        pattern_q[bank] <= '0;
        length_q[bank]  <= '0;
        for (int unsigned rank = 0; rank < TP_KEEP; rank++) begin
          buffer_q[bank][rank] <= BUFFER_W'(rank);
        end
        scratch_q[bank] <= BUFFER_W'(TP_KEEP);
      end else if (enter && (decide_bank == 1'(bank))) begin
        kept_q[bank]    <= kept_next;
        metric_q[bank]  <= metric_next;
        pattern_q[bank] <= pattern_next;
        length_q[bank]  <= length_next;
        buffer_q[bank]  <= buffer_next;
        scratch_q[bank] <= buffer_q[bank][TP_KEEP-1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_state_q[bank] <= BANK_FREE;
      end else if (clear) begin
        bank_state_q[bank] <= BANK_FREE;
      end else begin
        case (bank_state_q[bank])
          BANK_FREE: begin
            if (start && (fill_bank_q == 1'(bank))) bank_state_q[bank] <= BANK_FILL;
          end
          BANK_FILL: begin
            if (valid_s4 && token_s4.word_end && (decide_bank == 1'(bank))) begin
              bank_state_q[bank] <= BANK_OFFER;
            end
          end
          BANK_OFFER: begin
            if (offer_fire && (offer_bank_q == 1'(bank))) bank_state_q[bank] <= BANK_READ;
          end
          BANK_READ: begin
            if (bank_done && (read_bank_q == 1'(bank))) bank_state_q[bank] <= BANK_FREE;
          end
          default: bank_state_q[bank] <= BANK_FREE;
        endcase
      end
    end
  end

  // Entries of every pattern go to the scratch buffer, which the pattern
  // before has already settled in this stage
  assign list_write = valid_s4 && token_s4.entry;

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        for (int unsigned entry = 0; entry < TP_DIFF_MAX; entry++) begin
          if (list_write && (decide_bank == 1'(bank)) && (scratch_q[bank] == BUFFER_W'(buffer))
              && (token_s4.address == TP_DIFF_W'(entry))) begin
            list_q[bank][buffer][entry] <= token_s4.diff;
          end
        end
      end
    end
  end

  // Offer and release, both in word order
  assign collect_release_valid = (bank_state_q[offer_bank_q] == BANK_OFFER);
  assign offer_fire = collect_release_valid && collect_release_ready;
  assign bank_done = release_collect_done && (bank_state_q[read_bank_q] == BANK_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_bank_q <= 1'b0;
      read_bank_q  <= 1'b0;
    end else if (clear) begin
      offer_bank_q <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      if (offer_fire) offer_bank_q <= !offer_bank_q;
      if (bank_done) read_bank_q <= !read_bank_q;
    end
  end

  assign collect_release_req                 = req_q[offer_bank_q];
  assign collect_release_word                = word_q[offer_bank_q];
  assign collect_release_select.found        = found_q[offer_bank_q];
  assign collect_release_select.kept         = kept_q[offer_bank_q];
  assign collect_release_select.metric       = metric_q[offer_bank_q];
  assign collect_release_select.pattern      = pattern_q[offer_bank_q];
  assign collect_release_select.length       = length_q[offer_bank_q];
  assign collect_release_select.parity_error = parity_q[offer_bank_q];

  // List reads of the oldest word not yet freed. Entries past a list's
  // length, and lists past the number kept, read as zero.
  // Every rank's entry is looked up from the address in parallel and the
  // candidate only picks one at the end. With the candidate choosing the
  // buffer ahead of the lookup, the path from list_cand_q to read_data_q was
  // 32 cells deep and missed the slack margin.
  always_comb begin
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      buffer_entry[buffer] = '0;
      for (int unsigned entry = 0; entry < TP_DIFF_MAX; entry++) begin
        if (release_collect_rd_addr == TP_DIFF_W'(entry)) begin
          buffer_entry[buffer] = list_q[read_bank_q][buffer][entry];
        end
      end
    end

    for (int unsigned rank = 0; rank < TP_KEEP; rank++) begin
      rank_in_list[rank] = (EXT_CAND_W'(rank) < kept_q[read_bank_q])
          && (release_collect_rd_addr < length_q[read_bank_q][rank]);
      rank_entry[rank] = '0;
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        if (buffer_q[read_bank_q][rank] == BUFFER_W'(buffer)) begin
          rank_entry[rank] = buffer_entry[buffer];
        end
      end
    end

    read_entry = '0;
    for (int unsigned rank = 0; rank < TP_KEEP; rank++) begin
      if ((release_collect_rd_cand == EXT_CAND_W'(rank)) && rank_in_list[rank]) begin
        read_entry = rank_entry[rank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_collect_rd_en) begin
      read_data_q <= read_entry;
    end
  end

  assign collect_release_rd_data = read_data_q;

endmodule
