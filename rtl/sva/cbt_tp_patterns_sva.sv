// Checks for cbt_tp_patterns

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_tp_patterns_sva
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    parameter  int unsigned SLOT_W  = 5,
    parameter  int unsigned CHIENS  = 3,
    localparam int unsigned CHIEN_W = $clog2(CHIENS)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   clear,
    input logic                                   delta_patterns_valid,
    input logic                                   delta_patterns_ready,
    input tp_req_t                                delta_patterns_req,
    input tp_word_t                               delta_patterns_word,
    input tp_deltas_t                             delta_patterns_deltas,
    input logic                                   delta_patterns_parity_error,
    input logic                                   patterns_collect_valid,
    input logic                                   patterns_collect_ready,
    input tp_root_beat_t                          patterns_collect_beat,
    input tp_req_t                                patterns_collect_req,
    input tp_word_t                               patterns_collect_word,
    input logic                                   patterns_collect_parity_error,
    input logic                                   patterns_kes_valid,
    input logic                                   patterns_kes_ready,
    input syndromes_t                             patterns_kes_syndromes,
    input erasures_t                              patterns_kes_erasures,
    input word_ctx_t                              patterns_kes_ctx,
    input logic                                   kes_chien_valid,
    input logic                                   kes_chien_ready,
    input logic                     [CHIEN_W-1:0] chien_next,
    input logic                      [CHIENS-1:0] kes_chien_offer,
    input logic                      [CHIENS-1:0] chien_kes_ready,
    input logic                      [CHIENS-1:0] chien_patterns_valid,
    input logic                      [CHIENS-1:0] chien_patterns_bank,
    input logic                      [CHIENS-1:0] chien_patterns_accepted,
    input logic            [CHIENS-1:0][NK_W-1:0] chien_patterns_count,
    input logic                      [CHIENS-1:0] chien_patterns_clear,
    input word_ctx_t                 [CHIENS-1:0] chien_patterns_ctx,
    input logic                      [CHIENS-1:0] chien_patterns_root_valid,
    input logic                      [CHIENS-1:0] chien_patterns_root_bank,
    input logic          [CHIENS-1:0][SLOT_W-1:0] chien_patterns_root_slot,
    input logic           [CHIENS-1:0][POS_W-1:0] chien_patterns_root_index,
    input logic                      [CHIENS-1:0] chien_patterns_value_valid,
    input logic                      [CHIENS-1:0] chien_patterns_value_bank,
    input logic          [CHIENS-1:0][SLOT_W-1:0] chien_patterns_value_slot,
    input gf_t                       [CHIENS-1:0] chien_patterns_value,
    input logic               [CHIENS-1:0][1:0]   bank_header,
    input logic               [CHIENS-1:0][1:0]   bank_busy,
    input logic                      [CHIENS-1:0] release_valid,
    input logic                      [CHIENS-1:0] release_bank,
    input logic                                   live_push,
    input logic                                   live_push_ready,
    input logic                                   live_valid,
    input logic                     [CHIEN_W-1:0] live_head_chien
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOTS = CHIENS * BANKS;
  // Live loads are kept in a ring of at least twice the banks of every Chien
  // stage, a power of two so that the counters wrap with it and their
  // difference tells a full ring from an empty one
  localparam int unsigned RING = 1 << $clog2(2 * SLOTS);
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned FED_W = TP_PAT_W + 1;
  localparam int unsigned ELAPSED_W = 8;

  logic                                take;
  logic                                fire;
  logic                                kes_accept;
  logic                                chien_load;
  logic       [  CHIENS-1:0]           chien_loads;
  logic                                clear_q;

  // Turns of the Chien stages
  logic                                turn_seen_q;
  logic       [ CHIEN_W-1:0]           turn_last_q;
  logic       [ CHIEN_W-1:0]           turn_next;
  logic       [ CHIEN_W-1:0]           load_chien;
  logic       [  CHIENS-1:0]           loaded_q;

  // The word in feed, kept apart from the unit
  logic                                feeding_q;
  logic       [   FED_W-1:0]           fed_q;
  logic       [   FED_W-1:0]           patterns_of_word;
  logic       [   FED_W-1:0]           word_patterns_q;
  syndromes_t                          hard_q;
  tp_deltas_t                          deltas_q;
  erasures_t                           erasures_q;
  word_ctx_t                           ctx_q;
  syndromes_t                          expect_syndromes;

  // Liveness of the words in the solver and in the Chien stages
  logic                                kes_live_q;
  logic                                load_live_q;

  // Banks as the Chien stages write them
  logic       [  CHIENS-1:0][BANKS-1:0]   shadow_busy_q;
  logic       [  CHIENS-1:0][BANKS-1:0]   shadow_header_q;
  logic       [  CHIENS-1:0][BANKS-1:0]   shadow_accepted_q;
  logic       [  CHIENS-1:0][BANKS-1:0][NK_W-1:0] shadow_count_q;
  logic       [  CHIENS-1:0][BANKS-1:0][NK_W-1:0] shadow_values_q;
  logic       [   POS_W-1:0]           shadow_index_q    [CHIENS][BANKS][NK_MAX];
  gf_t                                 shadow_value_q    [CHIENS][BANKS][NK_MAX];

  // Live loads in order by stage and bank, and the patterns that have left
  logic                                restart;
  logic       [ CHIEN_W-1:0]           restart_chien;
  logic       [ CHIEN_W-1:0]           ring_chien_q      [RING];
  logic       [    RING-1:0]           ring_bank_q;
  logic       [    RING_W:0]           pushed_q;
  logic       [    RING_W:0]           emitted_q;
  logic       [    RING_W:0]           in_flight;
  logic       [ CHIEN_W-1:0]           beat_chien;
  logic                                beat_bank;
  logic       [    NK_W-1:0]           slot_q;
  logic       [    NK_W-1:0]           beat_count;

  // Cycles since each Chien stage's load
  logic       [  CHIENS-1:0][ELAPSED_W-1:0] chien_elapsed_q;

  // Output stream
  logic                                word_open_q;
  logic                                have_prev_q;
  logic       [TP_PAT_W-1:0]           prev_pattern_q;
  logic                                prev_last_q;
  logic                                prev_decoded_q;
  logic                                prev_root_q;
  logic       [   POS_W-1:0]           prev_index_q;
  logic                                shown_q;
  logic                                new_beat;
  logic       [TP_PAT_W-1:0]           last_pattern;

  assign take        = delta_patterns_valid && delta_patterns_ready;
  assign fire        = patterns_collect_valid && patterns_collect_ready;
  assign kes_accept  = patterns_kes_valid && patterns_kes_ready;
  assign chien_load  = kes_chien_valid && kes_chien_ready;
  assign chien_loads = kes_chien_offer & chien_kes_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  // Feed
  always_comb begin
    patterns_of_word = FED_W'(1) << delta_patterns_word.eta;
    if (delta_patterns_word.eta > TP_ETA_W'(TP_ETA_MAX)) begin
      patterns_of_word = FED_W'(TP_PATTERNS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q <= 1'b0;
      fed_q     <= '0;
    end else if (clear) begin
      feeding_q <= 1'b0;
    end else if (take) begin
      feeding_q <= 1'b1;
      fed_q     <= '0;
    end else if (kes_accept) begin
      fed_q     <= fed_q + 1'b1;
      feeding_q <= (fed_q + 1'b1) != word_patterns_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hard_q          <= delta_patterns_req.esc.syndromes;
      deltas_q        <= delta_patterns_deltas;
      erasures_q      <= delta_patterns_word.erasures;
      ctx_q           <= delta_patterns_req.esc.ctx;
      word_patterns_q <= patterns_of_word;
    end
  end

  always_comb begin
    expect_syndromes = hard_q;
    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      if (fed_q[test]) begin
        expect_syndromes ^= deltas_q[test];
      end
    end
  end

  // A word is live from its solver take to its load, unless a clear comes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kes_live_q  <= 1'b0;
      load_live_q <= 1'b0;
    end else begin
      if (clear) begin
        kes_live_q <= 1'b0;
      end else if (kes_accept) begin
        kes_live_q <= 1'b1;
      end
      load_live_q <= chien_load && kes_live_q && !clear;
    end
  end

  // Turns. The stage of each load is the one that takes the offer, and the
  // stages take the loads round robin from stage 0 after reset.
  always_comb begin
    load_chien    = '0;
    restart_chien = '0;
    for (int unsigned chien = 0; chien < CHIENS; chien++) begin
      if (chien_loads[chien]) begin
        load_chien = CHIEN_W'(chien);
      end
      if (chien_patterns_clear[chien]) begin
        restart_chien = CHIEN_W'(chien);
      end
    end
  end

  assign turn_next = !turn_seen_q ? '0
      : (turn_last_q == CHIEN_W'(CHIENS - 1)) ? '0 : turn_last_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_seen_q <= 1'b0;
      turn_last_q <= '0;
      loaded_q    <= '0;
    end else begin
      loaded_q <= chien_loads;
      if (chien_loads != '0) begin
        turn_seen_q <= 1'b1;
        turn_last_q <= load_chien;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chien_elapsed_q <= '1;
    end else begin
      for (int unsigned chien = 0; chien < CHIENS; chien++) begin
        if (chien_loads[chien]) begin
          chien_elapsed_q[chien] <= ELAPSED_W'(1);
        end else if (chien_elapsed_q[chien] != '1) begin
          chien_elapsed_q[chien] <= chien_elapsed_q[chien] + 1'b1;
        end
      end
    end
  end

  // Shadow banks, restarted by each stage's own restart
  assign restart = (chien_patterns_clear != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_busy_q   <= '0;
      shadow_header_q <= '0;
      shadow_values_q <= '0;
    end else begin
      for (int unsigned chien = 0; chien < CHIENS; chien++) begin
        if (chien_patterns_clear[chien]) begin
          shadow_busy_q[chien][chien_patterns_root_bank[chien]]   <= 1'b1;
          shadow_header_q[chien][chien_patterns_root_bank[chien]] <= 1'b0;
          shadow_values_q[chien][chien_patterns_root_bank[chien]] <= '0;
        end
        if (release_valid[chien]) begin
          shadow_busy_q[chien][release_bank[chien]] <= 1'b0;
        end
        if (chien_patterns_valid[chien]) begin
          shadow_header_q[chien][chien_patterns_bank[chien]] <= 1'b1;
        end
        if (chien_patterns_value_valid[chien]) begin
          shadow_values_q[chien][chien_patterns_value_bank[chien]] <=
              shadow_values_q[chien][chien_patterns_value_bank[chien]] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned chien = 0; chien < CHIENS; chien++) begin
      if (chien_patterns_valid[chien]) begin
        shadow_accepted_q[chien][chien_patterns_bank[chien]] <= chien_patterns_accepted[chien];
        shadow_count_q[chien][chien_patterns_bank[chien]]    <= chien_patterns_count[chien];
      end
      if (chien_patterns_root_valid[chien]) begin
        shadow_index_q[chien][chien_patterns_root_bank[chien]][chien_patterns_root_slot[chien]] <=
            chien_patterns_root_index[chien];
      end
      if (chien_patterns_value_valid[chien]) begin
        shadow_value_q[chien][chien_patterns_value_bank[chien]][chien_patterns_value_slot[chien]] <=
            chien_patterns_value[chien];
      end
    end
  end

  // Ring of live loads, by the stage that restarts and the bank it names
  assign in_flight  = pushed_q - emitted_q;
  assign beat_chien = ring_chien_q[emitted_q[RING_W-1:0]];
  assign beat_bank  = ring_bank_q[emitted_q[RING_W-1:0]];
  assign beat_count = shadow_count_q[beat_chien][beat_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q  <= '0;
      emitted_q <= '0;
      slot_q    <= '0;
    end else if (clear) begin
      pushed_q  <= '0;
      emitted_q <= '0;
      slot_q    <= '0;
    end else begin
      if (restart && load_live_q) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (fire) begin
        slot_q <= patterns_collect_beat.last ? '0 : slot_q + 1'b1;
        if (patterns_collect_beat.last) begin
          emitted_q <= emitted_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restart && load_live_q) begin
      ring_chien_q[pushed_q[RING_W-1:0]] <= restart_chien;
      ring_bank_q[pushed_q[RING_W-1:0]]  <= chien_patterns_root_bank[restart_chien];
    end
  end

  // Output stream
  always_comb begin
    last_pattern = '0;
    for (int unsigned test = 0; test < TP_ETA_MAX; test++) begin
      last_pattern[test] = TP_ETA_W'(test) < patterns_collect_word.eta;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_open_q <= 1'b0;
      have_prev_q <= 1'b0;
    end else if (clear) begin
      word_open_q <= 1'b0;
      have_prev_q <= 1'b0;
    end else begin
      if (fire && patterns_collect_beat.word_last) begin
        word_open_q <= 1'b0;
        have_prev_q <= 1'b0;
      end else if (patterns_collect_valid) begin
        word_open_q <= 1'b1;
        if (fire) begin
          have_prev_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      prev_pattern_q <= patterns_collect_beat.pattern;
      prev_last_q    <= patterns_collect_beat.last;
      prev_decoded_q <= patterns_collect_beat.decoded;
      prev_root_q    <= patterns_collect_beat.root_valid;
      prev_index_q   <= patterns_collect_beat.index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= 1'b0;
    end else begin
      shown_q <= patterns_collect_valid && !fire && !clear;
    end
  end

  assign new_beat = patterns_collect_valid && !shown_q;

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
        delta_patterns_valid,
        delta_patterns_ready,
        patterns_collect_valid,
        patterns_collect_ready,
        patterns_kes_valid,
        patterns_kes_ready,
        release_valid
      }
  ));

  a_beat_known :
  assert property (patterns_collect_valid |-> !$isunknown(patterns_collect_beat));

  // A clear drops the word in hand and every beat
  a_clear_no_take :
  assert property (disable iff (!rst_n) clear |-> !delta_patterns_ready && !patterns_kes_valid);

  a_clear_quiet :
  assert property (disable iff (!rst_n) clear |=> !patterns_collect_valid);

  // Handshakes
  a_take_hold :
  assert property (delta_patterns_valid && !delta_patterns_ready |=> delta_patterns_valid && $stable(
      delta_patterns_req
  ) && $stable(
      delta_patterns_word
  ) && $stable(
      delta_patterns_deltas
  ) && $stable(
      delta_patterns_parity_error
  ));

  a_beat_hold :
  assert property (patterns_collect_valid && !patterns_collect_ready |=> patterns_collect_valid
                   && $stable(
      patterns_collect_beat
  ));

  a_word_stable :
  assert property (word_open_q |-> $stable(
      patterns_collect_req
  ) && $stable(
      patterns_collect_word
  ) && $stable(
      patterns_collect_parity_error
  ));

  a_eta_range :
  assert property (delta_patterns_valid |-> delta_patterns_word.eta == delta_patterns_req.eta
                   && delta_patterns_word.eta <= TP_ETA_W'(TP_ETA_MAX));

  // Patterns go to the solver in order, with the syndromes of their set bits,
  // and the next word is taken only behind the last pattern
  a_take_behind_last :
  assert property (take |-> !feeding_q);

  a_kes_in_word :
  assert property (kes_accept |-> feeding_q);

  a_kes_syndromes :
  assert property (kes_accept |-> patterns_kes_syndromes == expect_syndromes);

  a_kes_word :
  assert property (kes_accept |-> patterns_kes_erasures == erasures_q && patterns_kes_ctx == ctx_q);

  a_kes_prompt :
  assert property (feeding_q && patterns_kes_ready |-> patterns_kes_valid);

  // Beats: patterns in order from 0, roots ascending below n, one empty beat
  // for a pattern without roots, word_last on the last beat of the last one
  a_first_of_word :
  assert property (fire && !have_prev_q |-> patterns_collect_beat.first
                   && patterns_collect_beat.pattern == '0);

  a_next_root :
  assert property (fire && have_prev_q && !prev_last_q |-> !patterns_collect_beat.first
                   && patterns_collect_beat.pattern == prev_pattern_q
                   && patterns_collect_beat.decoded == prev_decoded_q
                   && patterns_collect_beat.root_valid && prev_root_q
                   && patterns_collect_beat.index > prev_index_q);

  a_next_pattern :
  assert property (fire && have_prev_q && prev_last_q |-> patterns_collect_beat.first
                   && patterns_collect_beat.pattern == prev_pattern_q + 1'b1);

  a_word_last :
  assert property (patterns_collect_valid |-> patterns_collect_beat.word_last
                   == (patterns_collect_beat.last && patterns_collect_beat.pattern == last_pattern));

  a_empty_alone :
  assert property (patterns_collect_valid && !patterns_collect_beat.root_valid
                   |-> patterns_collect_beat.first && patterns_collect_beat.last);

  a_root_below_n :
  assert property (patterns_collect_valid && patterns_collect_beat.root_valid
                   |-> patterns_collect_beat.index < patterns_collect_req.esc.ctx.hdr.prof.user.n);

  // Each beat is its Chien stage's root, value and header for its pattern,
  // and a root leaves only once its value is written
  a_beat_loaded :
  assert property (new_beat |-> in_flight != '0 && in_flight <= (RING_W + 1)'(SLOTS));

  a_beat_header :
  assert property (new_beat |-> shadow_header_q[beat_chien][beat_bank]
                   && patterns_collect_beat.decoded == shadow_accepted_q[beat_chien][beat_bank]
                   && patterns_collect_beat.root_valid == (beat_count != '0)
                   && patterns_collect_beat.last == (beat_count == '0 || slot_q == beat_count - 1'b1));

  a_beat_root :
  assert property (new_beat && patterns_collect_beat.root_valid
                   |-> slot_q < shadow_values_q[beat_chien][beat_bank]
                   && patterns_collect_beat.index
                   == shadow_index_q[beat_chien][beat_bank][SLOT_W'(slot_q)]
                   && patterns_collect_beat.value
                   == shadow_value_q[beat_chien][beat_bank][SLOT_W'(slot_q)]);

  // The solver's result is offered to one stage at a time, held there until
  // taken, and the stages take the patterns in turn. Each load restarts a
  // bank of the stage that took it in the next cycle.
  a_offer_one :
  assert property (disable iff (!rst_n) $onehot0(kes_chien_offer)
                   && (kes_chien_offer != '0) == kes_chien_valid);

  a_offer_ready :
  assert property (disable iff (!rst_n) kes_chien_valid
                   |-> kes_chien_ready == ((kes_chien_offer & chien_kes_ready) != '0));

  a_offer_hold :
  assert property (disable iff (!rst_n) kes_chien_valid && !kes_chien_ready
                   |=> kes_chien_offer == $past(kes_chien_offer));

  a_turns :
  assert property (disable iff (!rst_n) chien_load |-> chien_loads == CHIENS'(1) << turn_next);

  // Stage numbers name a stage that exists
  a_turn_range :
  assert property (disable iff (!rst_n) int'(chien_next) < CHIENS);

  a_head_range :
  assert property (disable iff (!rst_n) live_valid |-> int'(live_head_chien) < CHIENS);

  a_restart_one :
  assert property (disable iff (!rst_n) $onehot0(chien_patterns_clear));

  a_restart_of_load :
  assert property (disable iff (!rst_n) chien_patterns_clear == loaded_q);

  // Forney value of root s within ceil(n/8) + s + 40 cycles of the load: six
  // set-up steps, the scan, at most s + 1 cycles of roots left to serialize
  // and 33 of Forney pipeline. The stage is idle two cycles after its last
  // value, and the pattern interval in the design document rests on this.
  for (genvar chien = 0; chien < CHIENS; chien++) begin : g_value_time
    logic [    POS_W-1:0] chien_n;
    logic [ELAPSED_W-1:0] value_deadline;

    assign chien_n        = chien_patterns_ctx[chien].hdr.prof.user.n;
    assign value_deadline = ELAPSED_W'(chien_n[POS_W-1:3]) + ELAPSED_W'(chien_n[2:0] != '0)
        + ELAPSED_W'(40) + ELAPSED_W'(chien_patterns_value_slot[chien]);

    a_value_time :
    assert property (disable iff (!rst_n) chien_patterns_value_valid[chien]
                     |-> chien_elapsed_q[chien] <= value_deadline);
  end

  // A bank goes back to its stage once only, and only after its last value
  for (genvar chien = 0; chien < CHIENS; chien++) begin : g_release
    a_release_drained :
    assert property (disable iff (!rst_n) release_valid[chien]
                     |-> shadow_busy_q[chien][release_bank[chien]]
                     && shadow_header_q[chien][release_bank[chien]]
                     && shadow_values_q[chien][release_bank[chien]]
                     == shadow_count_q[chien][release_bank[chien]]);
  end

  a_live_room :
  assert property (disable iff (!rst_n) live_push |-> live_push_ready);

  // Covers
  c_beat_stalled :
  cover property (patterns_collect_valid && !patterns_collect_ready);

  c_undecoded_roots :
  cover property (patterns_collect_valid && patterns_collect_beat.root_valid
                  && !patterns_collect_beat.decoded);

  c_word_last :
  cover property (fire && patterns_collect_beat.word_last && patterns_collect_beat.pattern == '1);

  c_take_behind_open_word :
  cover property (take && word_open_q);

  c_clear_in_solver :
  cover property (disable iff (!rst_n) clear && (kes_live_q || !patterns_kes_ready));

  c_clear_in_chien :
  cover property (disable iff (!rst_n) clear && chien_kes_ready != '1 && in_flight != '0);

  // Reset state: every root bank starts empty and without a header, so a
  // bank shows a header only for a pattern loaded into it since the reset
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else        out_of_reset_q <= 1'b1;
  end

  a_banks_reset :
  assert property (!out_of_reset_q |-> (bank_header == '0) && (bank_busy == '0));

  c_all_chiens_busy :
  cover property (chien_kes_ready == '0 && in_flight == (RING_W + 1)'(SLOTS));

  c_turn_waits :
  cover property (kes_chien_valid && !kes_chien_ready && chien_kes_ready != '0);

endmodule

bind cbt_tp_patterns cbt_tp_patterns_sva #(
    .SLOT_W(SLOT_W),
    .CHIENS(CHIENS)
) u_cbt_tp_patterns_sva (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .clear                        (clear),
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
    .patterns_collect_parity_error(patterns_collect_parity_error),
    .patterns_kes_valid           (patterns_kes_valid),
    .patterns_kes_ready           (patterns_kes_ready),
    .patterns_kes_syndromes       (pattern_syndromes_q),
    .patterns_kes_erasures        (feed_word_q.erasures),
    .patterns_kes_ctx             (feed_req_q.esc.ctx),
    .kes_chien_valid              (kes_chien_valid),
    .kes_chien_ready              (kes_chien_ready),
    .chien_next                   (chien_next_q),
    .kes_chien_offer              (kes_chien_offer),
    .chien_kes_ready              (chien_kes_ready),
    .chien_patterns_valid         (chien_patterns_valid),
    .chien_patterns_bank          (chien_patterns_bank),
    .chien_patterns_accepted      (chien_patterns_accepted),
    .chien_patterns_count         (chien_patterns_count),
    .chien_patterns_clear         (chien_patterns_clear),
    .chien_patterns_ctx           (chien_patterns_ctx),
    .chien_patterns_root_valid    (chien_patterns_root_valid),
    .chien_patterns_root_bank     (chien_patterns_root_bank),
    .chien_patterns_root_slot     (chien_patterns_root_slot),
    .chien_patterns_root_index    (chien_patterns_root_index),
    .chien_patterns_value_valid   (chien_patterns_value_valid),
    .chien_patterns_value_bank    (chien_patterns_value_bank),
    .chien_patterns_value_slot    (chien_patterns_value_slot),
    .chien_patterns_value         (chien_patterns_value),
    .bank_header                  (bank_header_q),
    .bank_busy                    (bank_busy_q),
    .release_valid                (release_valid_q),
    .release_bank                 (release_bank_q),
    .live_push                    (live_push),
    .live_push_ready              (live_push_ready),
    .live_valid                   (live_valid),
    .live_head_chien              (head_chien)
);

/* verilator lint_on SYNCASYNCNET */
