// Syndrome changes of the test positions' flips. Every test position has its
// own multiplier, and the four run in parallel under one sequencer. Eight
// square-and-multiply steps over the bits of FCR give X^FCR, one step
// multiplies in the flipped bit, and n - k steps by X then write the terms
// flip X^(FCR+i) in order.
module cbt_tp_delta
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // loaded word
    input  logic     load_delta_valid,
    output logic     load_delta_ready,
    input  tp_req_t  load_delta_req,
    input  tp_word_t load_delta_word,
    input  logic     load_delta_parity_error,

    // word with its deltas
    output logic       delta_patterns_valid,
    input  logic       delta_patterns_ready,
    output tp_req_t    delta_patterns_req,
    output tp_word_t   delta_patterns_word,
    output tp_deltas_t delta_patterns_deltas,
    output logic       delta_patterns_parity_error
);

  localparam int unsigned FCR_BIT_W = $clog2(SYM_W);
  localparam gf_t GF_ONE = gf_t'(1);

  typedef enum logic [2:0] {
    DELTA_IDLE  = 3'd0,
    DELTA_POWER = 3'd1,
    DELTA_FLIP  = 3'd2,
    DELTA_STEP  = 3'd3,
    DELTA_OFFER = 3'd4
  } delta_state_e;

  delta_state_e                  state_q;
  delta_state_e                  state_d;
  logic                          take;
  logic                          offer_fire;
  tp_req_t                       req_q;
  tp_word_t                      word_q;
  logic                          parity_error_q;
  gf_red_t                       word_red;
  logic         [     SYM_W-1:0] word_fcr;
  logic         [      NK_W-1:0] word_nk;

  logic         [ FCR_BIT_W-1:0] fcr_bit_q;
  logic                          fcr_bit_set;
  logic                          power_last;
  logic         [      NK_W-1:0] term_q;
  logic                          term_last;
  logic                          term_write;

  gf_t          [TP_ETA_MAX-1:0] acc_q;
  gf_t          [TP_ETA_MAX-1:0] mul_a;
  gf_t          [TP_ETA_MAX-1:0] mul_b;
  gf_t          [TP_ETA_MAX-1:0] mul_product;
  logic         [TP_ETA_MAX-1:0] lane_active;
  tp_deltas_t                    deltas_q;

  // Control
  assign load_delta_ready = (state_q == DELTA_IDLE) && !clear;
  assign take = load_delta_valid && load_delta_ready;
  assign delta_patterns_valid = (state_q == DELTA_OFFER);
  assign offer_fire = delta_patterns_valid && delta_patterns_ready;

  assign word_red = req_q.esc.ctx.hdr.prof.red;
  assign word_fcr = req_q.esc.ctx.hdr.prof.user.fcr;
  assign word_nk = req_q.esc.ctx.hdr.prof.nk;

  assign fcr_bit_set = word_fcr[fcr_bit_q];
  assign power_last = (fcr_bit_q == '0);
  assign term_last = (term_q + 1'b1 >= word_nk);
  assign term_write = (state_q == DELTA_STEP) && (term_q < word_nk);

  always_comb begin
    state_d = state_q;
    case (state_q)
      DELTA_IDLE:  if (take) state_d = DELTA_POWER;
      DELTA_POWER: if (power_last) state_d = DELTA_FLIP;
      DELTA_FLIP:  state_d = DELTA_STEP;
      DELTA_STEP:  if (term_last) state_d = DELTA_OFFER;
      DELTA_OFFER: if (offer_fire) state_d = DELTA_IDLE;
      default:     state_d = DELTA_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DELTA_IDLE;
    end else if (clear) begin
      state_q <= DELTA_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      req_q          <= load_delta_req;
      word_q         <= load_delta_word;
      parity_error_q <= load_delta_parity_error;
    end
  end

  // FCR bits from the top, then the terms
  always_ff @(posedge clk) begin
    if (take) begin
      fcr_bit_q <= FCR_BIT_W'(SYM_W - 1);
    end else if (state_q == DELTA_POWER) begin
      fcr_bit_q <= fcr_bit_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      term_q <= '0;
    end else if (state_q == DELTA_STEP) begin
      term_q <= term_q + 1'b1;
    end
  end

  // One multiplier per test position. In the power steps the square sits in
  // front of the multiplier, a linear map of a few XOR levels.
  for (genvar lane = 0; lane < TP_ETA_MAX; lane++) begin : g_lane
    assign lane_active[lane] = TP_ETA_W'(lane) < word_q.eta;

    always_comb begin
      mul_a[lane] = acc_q[lane];
      mul_b[lane] = word_q.test[lane].point;
      if (state_q == DELTA_POWER) begin
        mul_a[lane] = cbt_gf_pkg::gf_sq_f(acc_q[lane], word_red);
        mul_b[lane] = fcr_bit_set ? word_q.test[lane].point : GF_ONE;
      end else if (state_q == DELTA_FLIP) begin
        mul_b[lane] = word_q.test[lane].flip;
      end
    end

    cbt_gf_mul u_term_mul (
        .a_in       (mul_a[lane]),
        .b_in       (mul_b[lane]),
        .red_in     (word_red),
        .product_out(mul_product[lane])
    );

    always_ff @(posedge clk) begin
      if (take) begin
        acc_q[lane] <= GF_ONE;
      end else if (state_q == DELTA_POWER || state_q == DELTA_FLIP || state_q == DELTA_STEP) begin
        acc_q[lane] <= mul_product[lane];
      end
    end

    // Terms at or past n - k and lanes at or past eta stay 0
    for (genvar term = 0; term < NK_MAX; term++) begin : g_term
      always_ff @(posedge clk) begin
        if (take) begin
          deltas_q[lane][term] <= '0;
        end else if (term_write && lane_active[lane] && (term_q == NK_W'(term))) begin
          deltas_q[lane][term] <= acc_q[lane];
        end
      end
    end
  end

  // Offer
  assign delta_patterns_req    = req_q;
  assign delta_patterns_word   = word_q;
  assign delta_patterns_deltas = deltas_q;
  assign delta_patterns_parity_error = parity_error_q;

endmodule
