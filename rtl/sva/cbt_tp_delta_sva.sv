// Checks for cbt_tp_delta

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_tp_delta_sva
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       load_delta_valid,
    input logic       load_delta_ready,
    input tp_req_t    load_delta_req,
    input tp_word_t   load_delta_word,
    input logic       load_delta_parity_error,
    input logic       delta_patterns_valid,
    input logic       delta_patterns_ready,
    input tp_req_t    delta_patterns_req,
    input tp_word_t   delta_patterns_word,
    input tp_deltas_t delta_patterns_deltas,
    input logic       delta_patterns_parity_error
);

  // The offer comes n - k + 10 cycles after the take. The take, eight power
  // steps and the flip add to the n - k terms.
  localparam int unsigned OFFER_DELAY = SYM_W + 2;
  localparam int unsigned COUNT_W = 7;

  logic                      take;
  logic                      offer_fire;
  logic                      in_word_q;
  logic                      clear_q;
  tp_req_t                   req_q;
  tp_word_t                  word_q;
  logic                      parity_error_q;
  logic     [   COUNT_W-1:0] cycles_q;
  gf_red_t                   word_red;
  logic     [      NK_W-1:0] word_nk;
  logic     [TP_ETA_MAX-1:0] lane_used;
  gf_t      [TP_ETA_MAX-1:0] first_term;

  // X^e by e multiplications, not the unit's square-and-multiply
  function automatic gf_t power_of(input gf_t base, input logic [SYM_W-1:0] exponent,
                                   input gf_red_t red);
    gf_t result;
    result = gf_t'(1);
    for (int unsigned step = 0; step < (1 << SYM_W) - 1; step++) begin
      if (step < 32'(exponent)) result = cbt_gf_pkg::gf_mul_f(result, base, red);
    end
    return result;
  endfunction

  assign take       = load_delta_valid && load_delta_ready;
  assign offer_fire = delta_patterns_valid && delta_patterns_ready;
  assign word_red   = delta_patterns_req.esc.ctx.hdr.prof.red;
  assign word_nk    = delta_patterns_req.esc.ctx.hdr.prof.nk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_word_q <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      clear_q <= clear;
      if (clear || offer_fire) begin
        in_word_q <= 1'b0;
      end else if (take) begin
        in_word_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      req_q    <= load_delta_req;
      word_q   <= load_delta_word;
      parity_error_q <= load_delta_parity_error;
      cycles_q <= '0;
    end else if (cycles_q != '1) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  // First term of each used lane, flip X^FCR
  always_comb begin
    for (int unsigned lane = 0; lane < TP_ETA_MAX; lane++) begin
      lane_used[lane]  = TP_ETA_W'(lane) < delta_patterns_word.eta;
      first_term[lane] = '0;
      if (delta_patterns_valid && lane_used[lane]) begin
        first_term[lane] = cbt_gf_pkg::gf_mul_f(
          delta_patterns_word.test[lane].flip,
          power_of(
            delta_patterns_word.test[lane].point,
            delta_patterns_req.esc.ctx.hdr.prof.user.fcr,
            word_red
          ),
          word_red
        );
      end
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
      {clear, load_delta_valid, load_delta_ready, delta_patterns_valid, delta_patterns_ready}
  ));

  a_offer_known :
  assert property (delta_patterns_valid |-> !$isunknown(
      {delta_patterns_req, delta_patterns_word, delta_patterns_deltas, delta_patterns_parity_error}
  ));

  // A clear drops the word
  a_clear_no_take :
  assert property (disable iff (!rst_n) clear |-> !load_delta_ready);

  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> !delta_patterns_valid);

  // Handshakes
  a_take_hold :
  assert property (load_delta_valid && !load_delta_ready |=> load_delta_valid && $stable(
      load_delta_req
  ) && $stable(
      load_delta_word
  ) && $stable(
      load_delta_parity_error
  ));

  a_offer_hold :
  assert property (delta_patterns_valid && !delta_patterns_ready |=> delta_patterns_valid && $stable(
      delta_patterns_req
  ) && $stable(
      delta_patterns_word
  ) && $stable(
      delta_patterns_deltas
  ) && $stable(
      delta_patterns_parity_error
  ));

  a_take_one_word :
  assert property (take |-> !in_word_q && !delta_patterns_valid);

  a_offer_in_word :
  assert property (delta_patterns_valid |-> in_word_q);

  // The word and its parity flag pass unchanged, a fixed time after the take
  a_offer_word :
  assert property (delta_patterns_valid |-> delta_patterns_req == req_q
                   && delta_patterns_word == word_q
                   && delta_patterns_parity_error == parity_error_q);

  a_offer_delay :
  assert property ($rose(
      delta_patterns_valid
  ) |-> cycles_q == COUNT_W'(word_nk) + COUNT_W'(OFFER_DELAY - 1));

  // Entry i of lane t is flip_t X_t^(FCR+i) below eta and n - k, else 0
  for (genvar lane = 0; lane < TP_ETA_MAX; lane++) begin : g_lane
    a_delta_first :
    assert property (delta_patterns_valid && lane_used[lane]
                     |-> delta_patterns_deltas[lane][0] == first_term[lane]);

    for (genvar term = 0; term < NK_MAX; term++) begin : g_term
      a_delta_zero :
      assert property (delta_patterns_valid
                       && (!lane_used[lane] || NK_W'(term) >= word_nk)
                       |-> delta_patterns_deltas[lane][term] == '0);

      if (term + 1 < NK_MAX) begin : g_step
        a_delta_step :
        assert property (delta_patterns_valid && lane_used[lane] && NK_W'(term + 1) < word_nk
                         |-> delta_patterns_deltas[lane][term+1] == cbt_gf_pkg::gf_mul_f(
            delta_patterns_deltas[lane][term], delta_patterns_word.test[lane].point, word_red
        ));
      end
    end
  end

  // Covers
  c_offer_stalled :
  cover property (delta_patterns_valid && !delta_patterns_ready);

  c_four_lanes :
  cover property (delta_patterns_valid && lane_used[TP_ETA_MAX-1]);

  c_clear_in_word :
  cover property (disable iff (!rst_n) clear && in_word_q && !delta_patterns_valid);

endmodule

bind cbt_tp_delta cbt_tp_delta_sva u_cbt_tp_delta_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .clear                      (clear),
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

/* verilator lint_on SYNCASYNCNET */
