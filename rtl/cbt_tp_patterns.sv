// Pattern stage of the test-pattern decoder. We hold one word with its deltas
// and hand patterns 0 to 2^eta - 1 in order to our own solver, each with the
// hard syndromes plus the deltas of its set bits. A Chien stage takes a new
// word only after its Forney pipeline has drained, which can take more than
// two solves, so three Chien stages take the solver's results round robin,
// each writing root indices and Forney values into two banks of its own.
// Each pattern leaves toward the collector in load order as its roots in
// stream order, a root once its value is known, or as one empty beat.
module cbt_tp_patterns
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // word with its deltas
    input  logic       delta_patterns_valid,
    output logic       delta_patterns_ready,
    input  tp_req_t    delta_patterns_req,
    input  tp_word_t   delta_patterns_word,
    input  tp_deltas_t delta_patterns_deltas,
    input  logic       delta_patterns_parity_error,

    // root beats and their word
    output logic          patterns_collect_valid,
    input  logic          patterns_collect_ready,
    output tp_root_beat_t patterns_collect_beat,
    output tp_req_t       patterns_collect_req,
    output tp_word_t      patterns_collect_word,
    output logic          patterns_collect_parity_error
);

  localparam int unsigned CHIENS = 3;
  localparam int unsigned CHIEN_W = $clog2(CHIENS);
  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOT_W = $clog2(NK_MAX);
  localparam int unsigned LIVE_DEPTH = CHIENS * BANKS;
  localparam int unsigned LIVE_COUNT_W = $clog2(LIVE_DEPTH + 1);

  // A pattern in a bank that still owes its beats
  typedef struct packed {
    logic [CHIEN_W-1:0]  chien;
    logic                bank;
    logic [TP_PAT_W-1:0] pattern;
    logic                word_last;
  } live_t;

  // Word in feed
  logic                                                   take;
  logic                                                   feed_valid_q;
  logic                                                   feed_done_q;
  logic                                                   feed_copied_q;
  tp_req_t                                                feed_req_q;
  tp_word_t                                               feed_word_q;
  tp_deltas_t                                             feed_deltas_q;
  logic                                                   feed_parity_q;
  logic          [    TP_PAT_W-1:0]                       feed_pattern_q;
  logic          [    TP_PAT_W-1:0]                       feed_pattern_next;
  logic          [    TP_PAT_W-1:0]                       feed_pattern_mask;
  logic                                                   feed_last;
  logic                                                   feed_accept;
  logic                                                   feed_free;
  syndromes_t                                             pattern_syndromes_q;
  syndromes_t                                             pattern_syndromes_next;

  // Word toward the collector
  logic                                                   word_copy;
  logic                                                   word_done;
  logic                                                   collect_valid_q;
  tp_req_t                                                collect_req_q;
  tp_word_t                                               collect_word_q;
  logic                                                   collect_parity_q;

  // Solver
  logic                                                   patterns_kes_valid;
  logic                                                   patterns_kes_ready;
  logic                                                   kes_live_q;
  logic          [    TP_PAT_W-1:0]                       kes_pattern_q;
  logic                                                   kes_word_last_q;
  logic                                                   kes_chien_valid;
  logic                                                   kes_chien_ready;
  errata_t                                                kes_chien_locator;
  errata_eval_t                                           kes_chien_evaluator;
  logic          [        NK_W-1:0]                       kes_chien_length;
  logic          [ ERASE_CNT_W-1:0]                       kes_chien_erasures;
  syndromes_t                                             kes_chien_syndromes;
  word_ctx_t                                              kes_chien_ctx;

  // Chien stages
  logic          [     CHIEN_W-1:0]                       chien_next_q;
  logic          [      CHIENS-1:0]                       chien_turn;
  logic                                                   chien_load;
  logic          [      CHIENS-1:0]                       kes_chien_offer;
  logic          [      CHIENS-1:0]                       chien_kes_ready;
  logic          [      CHIENS-1:0]                       chien_patterns_valid;
  logic          [      CHIENS-1:0]                       chien_patterns_bank;
  logic          [      CHIENS-1:0]                       chien_patterns_accepted;
  logic          [      CHIENS-1:0][        NK_W-1:0]     chien_patterns_count;
  logic          [      CHIENS-1:0]                       chien_patterns_root_valid;
  logic          [      CHIENS-1:0]                       chien_patterns_root_bank;
  logic          [      CHIENS-1:0][      SLOT_W-1:0]     chien_patterns_root_slot;
  logic          [      CHIENS-1:0][       POS_W-1:0]     chien_patterns_root_index;
  logic          [      CHIENS-1:0]                       chien_patterns_value_valid;
  logic          [      CHIENS-1:0]                       chien_patterns_value_bank;
  logic          [      CHIENS-1:0][      SLOT_W-1:0]     chien_patterns_value_slot;
  gf_t           [      CHIENS-1:0]                       chien_patterns_value;
  // Header fields that the beats do not carry. We restart a bank on the load
  // itself, so only the bound assertions read the Chien stages' restarts and
  // contexts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [      CHIENS-1:0][ ERASE_CNT_W-1:0]     chien_patterns_erasures;
  syndromes_t    [      CHIENS-1:0]                       chien_patterns_syndromes;
  word_ctx_t     [      CHIENS-1:0]                       chien_patterns_ctx;
  logic          [      CHIENS-1:0]                       chien_patterns_clear;
  // A search of one header holds it in flops, so its parity never rises
  logic          [      CHIENS-1:0]                       chien_patterns_parity_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // Root banks
  logic          [      CHIENS-1:0]                       load_bank_q;
  logic          [      CHIENS-1:0][       BANKS-1:0]     bank_busy_q;
  logic          [      CHIENS-1:0][       BANKS-1:0]     bank_live_q;
  logic          [      CHIENS-1:0][       BANKS-1:0]     bank_header_q;
  logic          [      CHIENS-1:0][       BANKS-1:0]     bank_accepted_q;
  logic          [      CHIENS-1:0][       BANKS-1:0][NK_W-1:0] bank_count_q;
  logic          [      CHIENS-1:0][       BANKS-1:0][NK_W-1:0] bank_values_q;
  logic          [      CHIENS-1:0][       BANKS-1:0]     bank_drained;
  logic          [       POS_W-1:0]                       bank_index_q       [CHIENS][BANKS][NK_MAX];
  gf_t                                                    bank_value_q       [CHIENS][BANKS][NK_MAX];

  // Patterns that owe beats, in load order
  logic                                                   live_push;
  live_t                                                  live_in;
  logic                                                   live_valid;
  logic                                                   live_pop;
  live_t                                                  live_head;
  // Queue status, read by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   live_push_ready;
  logic          [LIVE_COUNT_W-1:0]                       live_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beats
  logic          [     CHIEN_W-1:0]                       head_chien;
  logic          [      CHIENS-1:0]                       head_select;
  logic                                                   head_bank;
  logic                                                   head_header;
  logic                                                   head_accepted;
  logic          [        NK_W-1:0]                       head_count;
  logic          [        NK_W-1:0]                       head_values;
  logic          [       POS_W-1:0]                       head_index;
  gf_t                                                    head_value;
  logic                                                   head_empty;
  logic                                                   beat_ready;
  logic                                                   beat_last;
  tp_root_beat_t                                          beat;
  logic                                                   out_load;
  logic          [        NK_W-1:0]                       out_slot_q;
  logic                                                   out_valid_q;
  tp_root_beat_t                                          out_beat_q;

  // Bank release
  logic          [      CHIENS-1:0]                       release_valid_q;
  logic          [      CHIENS-1:0]                       release_bank_q;

  // Take a word once the last pattern of the one in feed is in the solver
  // and the word has moved on toward the collector
  assign delta_patterns_ready = !feed_valid_q && !clear;
  assign take                 = delta_patterns_valid && delta_patterns_ready;
  assign feed_free            = feed_done_q && feed_copied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_q  <= 1'b0;
      feed_done_q   <= 1'b0;
      feed_copied_q <= 1'b0;
    end else if (clear) begin
      feed_valid_q  <= 1'b0;
      feed_done_q   <= 1'b0;
      feed_copied_q <= 1'b0;
    end else if (take) begin
      feed_valid_q  <= 1'b1;
      feed_done_q   <= 1'b0;
      feed_copied_q <= 1'b0;
    end else if (feed_valid_q) begin
      if (feed_free) begin
        feed_valid_q <= 1'b0;
      end
      if (feed_accept && feed_last) begin
        feed_done_q <= 1'b1;
      end
      if (word_copy) begin
        feed_copied_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      feed_req_q    <= delta_patterns_req;
      feed_word_q   <= delta_patterns_word;
      feed_deltas_q <= delta_patterns_deltas;
      feed_parity_q <= delta_patterns_parity_error;
    end
  end

  // Pattern counter, 2^eta patterns
  always_comb begin
    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      feed_pattern_mask[test] = TP_ETA_W'(test) < feed_word_q.eta;
    end
  end

  assign feed_last          = (feed_pattern_q == feed_pattern_mask);
  assign feed_pattern_next  = feed_pattern_q + 1'b1;
  assign patterns_kes_valid = feed_valid_q && !feed_done_q && patterns_kes_ready && !clear;
  assign feed_accept        = patterns_kes_valid && patterns_kes_ready;

  always_ff @(posedge clk) begin
    if (take) begin
      feed_pattern_q <= '0;
    end else if (feed_accept) begin
      feed_pattern_q <= feed_pattern_next;
    end
  end

  // Syndromes of the next pattern, ready before the solver asks. Pattern 0
  // is the hard word. The solver's input must hold once offered, and a clear
  // would withdraw it, so a pattern is offered only while the solver is idle.
  always_comb begin
    pattern_syndromes_next = feed_req_q.esc.syndromes;
    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      if (feed_pattern_next[test]) begin
        pattern_syndromes_next ^= feed_deltas_q[test];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pattern_syndromes_q <= delta_patterns_req.esc.syndromes;
    end else if (feed_accept) begin
      pattern_syndromes_q <= pattern_syndromes_next;
    end
  end

  // Word toward the collector. It moves up from the feed once the word
  // before has sent its last beat, which is always before its first beat.
  assign word_done = patterns_collect_valid && patterns_collect_ready && out_beat_q.word_last;
  assign word_copy = feed_valid_q && !feed_copied_q && (!collect_valid_q || word_done) && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid_q <= 1'b0;
    end else if (clear) begin
      collect_valid_q <= 1'b0;
    end else if (word_copy) begin
      collect_valid_q <= 1'b1;
    end else if (word_done) begin
      collect_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (word_copy) begin
      collect_req_q    <= feed_req_q;
      collect_word_q   <= feed_word_q;
      collect_parity_q <= feed_parity_q;
    end
  end

  assign patterns_collect_req          = collect_req_q;
  assign patterns_collect_word         = collect_word_q;
  assign patterns_collect_parity_error = collect_parity_q;

  // Solver. A clear cannot stop a word in it, so the word is marked stale
  // and runs out, and its bank is released without beats.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kes_live_q <= 1'b0;
    end else if (clear) begin
      kes_live_q <= 1'b0;
    end else if (feed_accept) begin
      kes_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_accept) begin
      kes_pattern_q   <= feed_pattern_q;
      kes_word_last_q <= feed_last;
    end
  end

  cbt_kes #(
      .ERASURES        (1'b1),
      .TAKE_AT_HANDOVER(1'b0)
  ) u_kes (
      .clk                (clk),
      .rst_n              (rst_n),
      .syn_kes_valid      (patterns_kes_valid),
      .syn_kes_ready      (patterns_kes_ready),
      .syn_kes_syndromes  (pattern_syndromes_q),
      .syn_kes_erasures   (feed_word_q.erasures),
      .syn_kes_ctx        (feed_req_q.esc.ctx),
      .kes_chien_valid    (kes_chien_valid),
      .kes_chien_ready    (kes_chien_ready),
      .kes_chien_locator  (kes_chien_locator),
      .kes_chien_evaluator(kes_chien_evaluator),
      .kes_chien_length   (kes_chien_length),
      .kes_chien_erasures (kes_chien_erasures),
      .kes_chien_syndromes(kes_chien_syndromes),
      .kes_chien_ctx      (kes_chien_ctx)
  );

  // Turns of the Chien stages. The solver's result is offered to the stage
  // whose turn it is and waits there even when another stage is idle, so an
  // offer is never withdrawn. That stage took the pattern three back and has
  // had three solves to drain it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chien_next_q <= '0;
    end else if (chien_load) begin
      chien_next_q <= (chien_next_q == CHIEN_W'(CHIENS - 1)) ? '0 : chien_next_q + 1'b1;
    end
  end

  // Per-stage reads go through a one-hot of the stage number, so that a
  // spare code of the 2-bit number selects nothing rather than a missing
  // array entry.
  assign kes_chien_ready = |(chien_kes_ready & chien_turn);
  assign chien_load      = kes_chien_valid && kes_chien_ready;

  for (genvar chien = 0; chien < CHIENS; chien++) begin : g_chien
    logic chien_stage_load;
    logic live_release;
    logic stale_release;
    logic stale_bank;
    logic release_issue;
    logic release_bank;
    logic [BANKS-1:0] stale_done;

    assign chien_turn[chien]      = (chien_next_q == CHIEN_W'(chien));
    assign head_select[chien]     = (head_chien == CHIEN_W'(chien));
    assign kes_chien_offer[chien] = kes_chien_valid && chien_turn[chien];
    assign chien_stage_load       = chien_load && chien_turn[chien];

    // Headers are always taken at once
    cbt_chien #(
        .BANKS  (2),
        .HEADERS(1)
    ) u_chien (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .kes_chien_valid            (kes_chien_offer[chien]),
        .kes_chien_ready            (chien_kes_ready[chien]),
        .kes_chien_locator          (kes_chien_locator),
        .kes_chien_evaluator        (kes_chien_evaluator),
        .kes_chien_length           (kes_chien_length),
        .kes_chien_erasures         (kes_chien_erasures),
        .kes_chien_syndromes        (kes_chien_syndromes),
        .kes_chien_ctx              (kes_chien_ctx),
        .chien_correct_valid        (chien_patterns_valid[chien]),
        .chien_correct_ready        (1'b1),
        .chien_correct_bank         (chien_patterns_bank[chien]),
        .chien_correct_accepted     (chien_patterns_accepted[chien]),
        .chien_correct_count        (chien_patterns_count[chien]),
        .chien_correct_erasures     (chien_patterns_erasures[chien]),
        .chien_correct_syndromes    (chien_patterns_syndromes[chien]),
        .chien_correct_ctx          (chien_patterns_ctx[chien]),
        .chien_correct_clear        (chien_patterns_clear[chien]),
        .chien_correct_root_valid   (chien_patterns_root_valid[chien]),
        .chien_correct_root_bank    (chien_patterns_root_bank[chien]),
        .chien_correct_root_slot    (chien_patterns_root_slot[chien]),
        .chien_correct_root_index   (chien_patterns_root_index[chien]),
        .chien_correct_value_valid  (chien_patterns_value_valid[chien]),
        .chien_correct_value_bank   (chien_patterns_value_bank[chien]),
        .chien_correct_value_slot   (chien_patterns_value_slot[chien]),
        .chien_correct_value        (chien_patterns_value[chien]),
        .correct_chien_release_valid(release_valid_q[chien]),
        .correct_chien_release_bank (release_bank_q[chien]),
        .parity_error               (chien_patterns_parity_error[chien])
    );

    // Bank of the stage's next load. Each stage alternates its banks from
    // bank 0 after reset, and this follows it load by load.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_bank_q[chien] <= 1'b0;
      end else if (chien_stage_load) begin
        load_bank_q[chien] <= !load_bank_q[chien];
      end
    end

    // Bank state. A load restarts the bank, which the stage offers only
    // after every write of its previous word.
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_load;
      logic bank_release;

      assign bank_load    = chien_stage_load && (load_bank_q[chien] == 1'(bank));
      assign bank_release = release_issue && (release_bank == 1'(bank));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_busy_q[chien][bank] <= 1'b0;
        end else if (bank_load) begin
          bank_busy_q[chien][bank] <= 1'b1;
        end else if (bank_release) begin
          bank_busy_q[chien][bank] <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_live_q[chien][bank] <= 1'b0;
        end else if (clear) begin
          bank_live_q[chien][bank] <= 1'b0;
        end else if (bank_load) begin
          bank_live_q[chien][bank] <= kes_live_q;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_header_q[chien][bank] <= 1'b0;
        end else if (bank_load) begin
          bank_header_q[chien][bank] <= 1'b0;
        end else if (chien_patterns_valid[chien] && (chien_patterns_bank[chien] == 1'(bank))) begin
          bank_header_q[chien][bank] <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (chien_patterns_valid[chien] && (chien_patterns_bank[chien] == 1'(bank))) begin
          bank_accepted_q[chien][bank] <= chien_patterns_accepted[chien];
          bank_count_q[chien][bank]    <= chien_patterns_count[chien];
        end
      end

      // Values arrive in slot order, so the last slot written counts them
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_values_q[chien][bank] <= '0;
        end else if (bank_load) begin
          bank_values_q[chien][bank] <= '0;
        end else if (chien_patterns_value_valid[chien]
                     && (chien_patterns_value_bank[chien] == 1'(bank))) begin
          bank_values_q[chien][bank] <= NK_W'(chien_patterns_value_slot[chien]) + 1'b1;
        end
      end

      assign bank_drained[chien][bank] = bank_header_q[chien][bank]
          && (bank_values_q[chien][bank] == bank_count_q[chien][bank]);
    end

    // Bank release. A live bank is free once its last beat is in the output
    // register. A stale bank is free once its stage has written its last
    // value, and it waits a cycle when a live release of the same stage goes
    // out.
    assign live_release  = live_pop && head_select[chien];
    assign stale_done    = bank_busy_q[chien] & ~bank_live_q[chien] & bank_drained[chien];
    assign stale_release = (stale_done != '0);
    assign stale_bank    = !stale_done[0];
    assign release_issue = live_release || stale_release;
    assign release_bank  = live_release ? live_head.bank : stale_bank;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_valid_q[chien] <= 1'b0;
      end else if (release_valid_q[chien] != release_issue) begin
        release_valid_q[chien] <= release_issue;
      end
    end

    always_ff @(posedge clk) begin
      if (release_issue) begin
        release_bank_q[chien] <= release_bank;
      end
    end
  end

  // Root and value writes of every stage
  always_ff @(posedge clk) begin
    for (int unsigned chien = 0; chien < CHIENS; chien++) begin
      if (chien_patterns_root_valid[chien]) begin
        bank_index_q[chien][chien_patterns_root_bank[chien]][chien_patterns_root_slot[chien]] <=
            chien_patterns_root_index[chien];
      end
      if (chien_patterns_value_valid[chien]) begin
        bank_value_q[chien][chien_patterns_value_bank[chien]][chien_patterns_value_slot[chien]] <=
            chien_patterns_value[chien];
      end
    end
  end

  // Patterns that owe beats, in load order whichever stage took them. A stale
  // word never enters, and a clear empties the queue.
  assign live_push         = chien_load && kes_live_q && !clear;
  assign live_in.chien     = chien_next_q;
  assign live_in.bank      = |(load_bank_q & chien_turn);
  assign live_in.pattern   = kes_pattern_q;
  assign live_in.word_last = kes_word_last_q;

  cbt_fifo #(
      .WIDTH($bits(live_t)),
      .DEPTH(LIVE_DEPTH)
  ) u_live_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (live_push),
      .in_ready (live_push_ready),
      .in_data  (live_in),
      .out_valid(live_valid),
      .out_ready(live_pop),
      .out_data (live_head),
      .count    (live_count),
      .clear    (clear)
  );

  // Next beat of the head pattern. A root waits for its value, and a pattern
  // without roots gives one empty beat once its header is in.
  assign head_chien = live_head.chien;
  assign head_bank  = live_head.bank;

  // Head bank of the selected stage
  always_comb begin
    head_header   = 1'b0;
    head_accepted = 1'b0;
    head_count    = '0;
    head_values   = '0;
    head_index    = '0;
    head_value    = '0;
    for (int unsigned chien = 0; chien < CHIENS; chien++) begin
      if (head_select[chien]) begin
        head_header   |= bank_header_q[chien][head_bank];
        head_accepted |= bank_accepted_q[chien][head_bank];
        head_count    |= bank_count_q[chien][head_bank];
        head_values   |= bank_values_q[chien][head_bank];
        head_index    |= bank_index_q[chien][head_bank][SLOT_W'(out_slot_q)];
        head_value    |= bank_value_q[chien][head_bank][SLOT_W'(out_slot_q)];
      end
    end
  end

  assign head_empty = (head_count == '0);
  assign beat_ready = live_valid && head_header
      && (head_empty || (out_slot_q < head_values));
  assign beat_last  = head_empty || (out_slot_q == head_count - 1'b1);

  always_comb begin
    beat            = '0;
    beat.word_last  = live_head.word_last && beat_last;
    beat.first      = (out_slot_q == '0);
    beat.last       = beat_last;
    beat.pattern    = live_head.pattern;
    beat.decoded    = head_accepted;
    beat.root_valid = !head_empty;
    if (!head_empty) begin
      beat.index = head_index;
      beat.value = head_value;
    end
  end

  assign out_load = beat_ready && (!out_valid_q || patterns_collect_ready) && !clear;
  assign live_pop = out_load && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_slot_q <= '0;
    end else if (clear || live_pop) begin
      out_slot_q <= '0;
    end else if (out_load) begin
      out_slot_q <= out_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (clear) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (patterns_collect_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_beat_q <= beat;
    end
  end

  assign patterns_collect_valid = out_valid_q;
  assign patterns_collect_beat  = out_beat_q;

endmodule
