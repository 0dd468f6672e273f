// Assertions for cbt_extrinsic
module cbt_extrinsic_sva
  import cbt_pkg::*;
#(
    parameter int unsigned TAG_BITS = 1,
    parameter int unsigned LATENCY  = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          clear,
    input logic                                          in_valid,
    input logic                                          in_ready,
    input sym_llr_t                                      in_llr,
    input logic     [   EXT_CANDS-1:0][       SYM_W-1:0] in_cand_sym,
    input logic     [   EXT_CANDS-1:0]                   in_cand_valid,
    input logic     [   EXT_CANDS-1:0][EXT_METRIC_W-1:0] in_cand_metric,
    input logic     [  EXT_CAND_W-1:0]                   in_best,
    input logic     [      BETA_W-1:0]                   in_beta,
    input logic                                          out_valid,
    input logic                                          out_ready,
    input ext_sym_t                                      out_ext,
    input logic     [    TAG_BITS-1:0]                   out_tag,
    input logic     [BITS_PER_SYM-1:0][   EXT_CANDS-1:0] winner_s0
);

  localparam int unsigned COUNT_W = $clog2(LATENCY + 2);

  logic               in_fire;
  logic               out_fire;
  logic               best_known;
  logic [COUNT_W-1:0] held_q;

  assign in_fire    = in_valid && in_ready;
  assign out_fire   = out_valid && out_ready;
  assign best_known = in_best < EXT_CAND_W'(EXT_CANDS);

  // Items inside the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (clear) begin
      held_q <= '0;
    end else if (in_fire != out_fire) begin
      held_q <= in_fire ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Known control
  a_control_known :
  assert property (!$isunknown({clear, in_valid, in_ready, out_valid, out_ready}));

  a_input_known :
  assert property (in_valid |-> !$isunknown({in_llr, in_cand_valid, in_best, in_beta}));

  a_output_known :
  assert property (out_valid |-> !$isunknown({out_ext, out_tag}));

  // Candidate set
  a_best_index :
  assert property (in_valid |-> best_known);

  a_best_valid :
  assert property (in_valid && best_known |-> in_cand_valid[in_best]);

  for (genvar cand = 0; cand < EXT_CANDS; cand++) begin : g_cand
    a_candidate_known :
    assert property (in_valid && in_cand_valid[cand]
                     |-> !$isunknown({in_cand_sym[cand], in_cand_metric[cand]}));

    // The best word is never beaten by a valid candidate
    a_metric_order :
    assert property (in_valid && best_known && in_cand_valid[cand]
                     |-> in_cand_metric[cand] >= in_cand_metric[in_best]);
  end

  // One competitor at most per bit
  for (genvar bit_idx = 0; bit_idx < BITS_PER_SYM; bit_idx++) begin : g_bit
    a_winner_onehot :
    assert property (in_valid |-> $onehot0(winner_s0[bit_idx]));

    a_byte_range :
    assert property (out_valid |-> out_ext[bit_idx] != 8'h80);
  end

  // Handshake
  a_out_hold :
  assert property (out_valid && !out_ready && !clear |=> out_valid && $stable(out_ext)
                   && $stable(out_tag));

  a_ready_free :
  assert property (!out_valid || out_ready |-> in_ready);

  a_held_limit :
  assert property (held_q <= COUNT_W'(LATENCY));

  a_empty_idle :
  assert property (held_q == '0 |-> !out_valid);

  a_latency :
  assert property (in_fire && !clear ##1 (out_ready && !clear) [* LATENCY - 1] |=> out_valid);

  // Clear
  a_clear_empty :
  assert property (clear |=> !out_valid && held_q == '0);

  c_output_stall :
  cover property (out_valid && !out_ready ##1 out_valid && out_ready);

  c_full_stall :
  cover property (held_q == COUNT_W'(LATENCY) && !in_ready && in_valid);

  c_clear_busy :
  cover property (clear && held_q == COUNT_W'(LATENCY));

  c_five_candidates :
  cover property (in_fire && &in_cand_valid);

  c_no_competitor :
  cover property (in_fire && !(|winner_s0));

  c_every_bit_competed :
  cover property (in_fire && &{winner_s0[0] != '0, winner_s0[1] != '0, winner_s0[2] != '0,
                               winner_s0[3] != '0, winner_s0[4] != '0, winner_s0[5] != '0,
                               winner_s0[6] != '0, winner_s0[7] != '0});

endmodule

bind cbt_extrinsic cbt_extrinsic_sva #(
    .TAG_BITS(TAG_BITS),
    .LATENCY (LATENCY)
) u_cbt_extrinsic_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_llr        (in_llr),
    .in_cand_sym   (in_cand_sym),
    .in_cand_valid (in_cand_valid),
    .in_cand_metric(in_cand_metric),
    .in_best       (in_best),
    .in_beta       (in_beta),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_ext       (out_ext),
    .out_tag       (out_tag),
    .winner_s0     (winner_s0)
);
