// Checks for cbt_syndrome

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_syndrome_sva
  import cbt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   entry_syn_valid,
    input logic                   entry_syn_ready,
    input logic       [SYM_W-1:0] entry_syn_sym,
    input logic                   entry_syn_erased,
    input logic                   entry_syn_first,
    input logic                   entry_syn_last,
    input logic                   entry_syn_poison,
    input word_ctx_t              entry_syn_ctx,
    input logic                   syn_kes_valid,
    input logic                   syn_kes_ready,
    input syndromes_t             syn_kes_syndromes,
    input erasures_t              syn_kes_erasures,
    input word_ctx_t              syn_kes_ctx
);

  logic              entry_fire;
  logic              out_fire;
  logic              in_word_q;
  logic [NK_MAX-1:0] high_lane_nonzero;
  logic [POS_W:0]    symbols_q;
  logic [POS_W:0]    erased_q;
  logic [POS_W:0]    symbols_now;
  logic [POS_W:0]    erased_now;
  logic [POS_W:0]    held_symbols_q;
  logic [POS_W:0]    held_erased_q;
  logic [ERASE_POINTS-1:0] point_zero;
  logic [ERASE_POINTS-1:0] point_used;

  assign entry_fire = entry_syn_valid && entry_syn_ready;
  assign out_fire   = syn_kes_valid && syn_kes_ready;

  // Word framing seen on the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_word_q <= 1'b0;
    end else if (entry_fire) begin
      in_word_q <= !entry_syn_last;
    end
  end

  // Symbols and erased symbols of the word, counted apart from the unit
  assign symbols_now = (entry_syn_first ? '0 : symbols_q) + 1'b1;
  assign erased_now  = (entry_syn_first ? '0 : erased_q) + (POS_W + 1)'(entry_syn_erased);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols_q      <= '0;
      erased_q       <= '0;
      held_symbols_q <= '0;
      held_erased_q  <= '0;
    end else if (entry_fire) begin
      symbols_q <= symbols_now;
      erased_q  <= erased_now;
      if (entry_syn_last) begin
        held_symbols_q <= symbols_now;
        held_erased_q  <= erased_now;
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < ERASE_POINTS; slot++) begin
      point_zero[slot] = (syn_kes_erasures.point[slot] == '0);
      point_used[slot] = slot < 32'(syn_kes_erasures.count);
    end
  end

  // Lanes at or above nk of the held syndromes
  always_comb begin
    for (int unsigned lane = 0; lane < NK_MAX; lane++) begin
      high_lane_nonzero[lane] = ((NK_W + 1)'(lane) >= {1'b0, syn_kes_ctx.hdr.prof.nk}) &&
          (syn_kes_syndromes[lane] != '0);
    end
  end

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {entry_syn_valid, entry_syn_ready, syn_kes_valid, syn_kes_ready}
  ));

  // Handshakes
  a_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_syn_valid && !entry_syn_ready |=>
      entry_syn_valid && $stable(
      entry_syn_sym
  ) && $stable(
      entry_syn_first
  ) && $stable(
      entry_syn_last
  ) && $stable(
      entry_syn_poison
  ) && $stable(
      entry_syn_ctx
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_kes_valid && !syn_kes_ready |=>
      syn_kes_valid && $stable(
      syn_kes_syndromes
  ) && $stable(
      syn_kes_erasures
  ) && $stable(
      syn_kes_ctx
  ));

  // Framing of the input stream
  a_entry_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_fire && !in_word_q |-> entry_syn_first);

  a_entry_no_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_fire && in_word_q |-> !entry_syn_first);

  // Only a last symbol waits, and only for a held word
  a_ready_stalls_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    !entry_syn_ready |-> entry_syn_last && syn_kes_valid && !syn_kes_ready);

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_fire && entry_syn_last |-> !syn_kes_valid || syn_kes_ready);

  // One cycle from the last symbol to the result
  a_last_to_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_fire && entry_syn_last |=> syn_kes_valid);

  a_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    !syn_kes_valid || out_fire |=> !syn_kes_valid || $past(
      entry_fire && entry_syn_last
  ));

  // Syndromes above nk
  a_high_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) syn_kes_valid |-> high_lane_nonzero == '0);

  // f counts every erased symbol of the word and never exceeds its positions
  a_erasure_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_kes_valid |-> ((POS_W + 1)'(syn_kes_erasures.count) == held_erased_q)
        && (held_erased_q <= held_symbols_q));

  // A point is a power of alpha, so a used entry is never 0 and an unused one is
  a_points_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_kes_valid |-> ((point_zero & point_used) == '0) && ((point_zero | point_used) == '1));

  c_erasures_over_points :
  cover property (@(posedge clk) disable iff (!rst_n)
    syn_kes_valid && (syn_kes_erasures.count > ERASE_CNT_W'(ERASE_POINTS)));

  c_held_while_accumulating :
  cover property (@(posedge clk) disable iff (!rst_n)
    syn_kes_valid && !syn_kes_ready && entry_fire && !entry_syn_last);

  c_last_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    entry_syn_valid && entry_syn_last && !entry_syn_ready);

endmodule

bind cbt_syndrome cbt_syndrome_sva u_cbt_syndrome_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .entry_syn_valid  (entry_syn_valid),
    .entry_syn_ready  (entry_syn_ready),
    .entry_syn_sym    (entry_syn_sym),
    .entry_syn_erased (entry_syn_erased),
    .entry_syn_first  (entry_syn_first),
    .entry_syn_last   (entry_syn_last),
    .entry_syn_poison (entry_syn_poison),
    .entry_syn_ctx    (entry_syn_ctx),
    .syn_kes_valid    (syn_kes_valid),
    .syn_kes_ready    (syn_kes_ready),
    .syn_kes_syndromes(syn_kes_syndromes),
    .syn_kes_erasures (syn_kes_erasures),
    .syn_kes_ctx      (syn_kes_ctx)
);

/* verilator lint_on SYNCASYNCNET */
