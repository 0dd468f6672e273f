// Checks for cbt_kes

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_kes_sva
  import cbt_pkg::*;
#(
    parameter bit TAKE_AT_HANDOVER = 1'b0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         syn_kes_valid,
    input logic                         syn_kes_ready,
    input syndromes_t                   syn_kes_syndromes,
    input erasures_t                    syn_kes_erasures,
    input word_ctx_t                    syn_kes_ctx,
    input logic                         kes_chien_valid,
    input logic                         kes_chien_ready,
    input errata_t                      kes_chien_locator,
    input errata_eval_t                 kes_chien_evaluator,
    input logic       [       NK_W-1:0] kes_chien_length,
    input logic       [ERASE_CNT_W-1:0] kes_chien_erasures,
    input syndromes_t                   kes_chien_syndromes,
    input word_ctx_t                    kes_chien_ctx
);

  localparam int unsigned LATENCY_MAX_EXTRA = 4;
  localparam int unsigned ELAPSED_W = NK_W + 2;

  logic                   accept;
  logic                   pending_q;
  logic [ ELAPSED_W-1:0]  elapsed_q;
  logic [ ELAPSED_W-1:0]  latency_limit_q;
  logic [    NK_MAX-1:0]  high_evaluator_nonzero;
  logic [      NK_W-1:0]  locator_degree;
  logic [ERASE_CNT_W-1:0] in_erasures_q;

  assign accept = syn_kes_valid && syn_kes_ready;

  // Cycles since the syndromes were taken, until the result is valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      elapsed_q       <= '0;
      latency_limit_q <= '0;
      in_erasures_q   <= '0;
    end else if (accept) begin
      pending_q       <= 1'b1;
      elapsed_q       <= ELAPSED_W'(1);
      latency_limit_q <= ELAPSED_W'(syn_kes_ctx.hdr.prof.nk) + ELAPSED_W'(LATENCY_MAX_EXTRA);
      in_erasures_q   <= syn_kes_erasures.count;
    end else if (pending_q) begin
      pending_q <= !kes_chien_valid;
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // Evaluator coefficients at or above nk, locator degree
  always_comb begin
    for (int unsigned coef = 0; coef < NK_MAX; coef++) begin
      high_evaluator_nonzero[coef] =
          ((NK_W + 1)'(coef) >= {1'b0, kes_chien_ctx.hdr.prof.nk}) &&
          (kes_chien_evaluator[coef] != '0);
    end
    locator_degree = '0;
    for (int unsigned coef = 1; coef <= NK_MAX; coef++) begin
      if (kes_chien_locator[coef] != '0) begin
        locator_degree = NK_W'(coef);
      end
    end
  end

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {syn_kes_valid, syn_kes_ready, kes_chien_valid, kes_chien_ready}
  ));

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_kes_valid && !syn_kes_ready |=>
      syn_kes_valid && $stable(
      syn_kes_syndromes
  ) && $stable(
      syn_kes_erasures
  ) && $stable(
      syn_kes_ctx
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid && !kes_chien_ready |=>
      kes_chien_valid && $stable(
      kes_chien_locator
  ) && $stable(
      kes_chien_evaluator
  ) && $stable(
      kes_chien_length
  ) && $stable(
      kes_chien_erasures
  ) && $stable(
      kes_chien_syndromes
  ) && $stable(
      kes_chien_ctx
  ));

  // One word in flight. The next one can come in only as the result leaves.
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_kes_ready |-> (kes_chien_valid ? (TAKE_AT_HANDOVER && kes_chien_ready) : !pending_q));

  if (TAKE_AT_HANDOVER) begin : g_take_at_handover
    a_take_at_handover :
    assert property (@(posedge clk) disable iff (!rst_n)
      kes_chien_valid && kes_chien_ready |-> syn_kes_ready);
  end

  a_result_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n) kes_chien_valid |-> pending_q || $past(
      kes_chien_valid
  ));

  // Cycle budget
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> elapsed_q <= latency_limit_q);

  // Result. The rebuild's solver takes no erasures and reports f = 0.
  a_locator_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid |-> kes_chien_locator[0] != '0);

  a_length_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid |-> kes_chien_length <= kes_chien_ctx.hdr.prof.nk);

  a_locator_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid |-> locator_degree <= kes_chien_length);

  a_erasures_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid |-> kes_chien_erasures == '0 || kes_chien_erasures == in_erasures_q);

  a_length_covers_erasures :
  assert property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid && (kes_chien_erasures <= ERASE_CNT_W'(kes_chien_ctx.hdr.prof.nk)) |->
      ERASE_CNT_W'(kes_chien_length) >= kes_chien_erasures);

  a_evaluator_high_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid |-> high_evaluator_nonzero == '0);

  c_out_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) kes_chien_valid && !kes_chien_ready);

  c_full_length :
  cover property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid && kes_chien_length == kes_chien_ctx.hdr.prof.nk);

  c_errors_and_erasures :
  cover property (@(posedge clk) disable iff (!rst_n)
    kes_chien_valid && kes_chien_erasures != '0 &&
      ERASE_CNT_W'(kes_chien_length) > kes_chien_erasures);

endmodule

bind cbt_kes cbt_kes_sva #(
    .TAKE_AT_HANDOVER(TAKE_AT_HANDOVER)
) u_cbt_kes_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .syn_kes_valid      (syn_kes_valid),
    .syn_kes_ready      (syn_kes_ready),
    .syn_kes_syndromes  (syn_kes_syndromes),
    .syn_kes_erasures   (syn_kes_erasures),
    .syn_kes_ctx        (syn_kes_ctx),
    .kes_chien_valid    (kes_chien_valid),
    .kes_chien_ready    (kes_chien_ready),
    .kes_chien_locator  (kes_chien_locator),
    .kes_chien_evaluator(kes_chien_evaluator),
    .kes_chien_length   (kes_chien_length),
    .kes_chien_erasures (kes_chien_erasures),
    .kes_chien_syndromes(kes_chien_syndromes),
    .kes_chien_ctx      (kes_chien_ctx)
);

/* verilator lint_on SYNCASYNCNET */
