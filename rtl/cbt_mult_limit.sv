// Largest constraint count that the interpolation memory takes for one
// smallest R multiplicity. With f = min(m_R, L) the f + 1 elements at or
// below the floor join at K = 0 to f and cost K + 1 coefficients each, and
// element f + i above it joins at K = (k - 1) i and costs k i + K + 1. The
// need grows with K, so a binary search over the eight bits of K finds the
// limit in 26 cycles without a divider.
module cbt_mult_limit
  import cbt_pkg::*;
  import cbt_soft_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [ POS_W-1:0] k,
    input  logic [LIST_W-1:0] list_size,
    input  logic [LIST_W-1:0] floor_level,
    output logic              busy,
    output logic              done,
    output logic [CONS_W-1:0] limit,
    input  logic              clear
);

  localparam int unsigned THR_W = POS_W + 2;
  localparam int unsigned SUM_W = POS_W + 4;
  localparam int unsigned ROOM_W = SUM_W + 1;
  localparam int unsigned TRY_W = CONS_W + 1;
  localparam int unsigned PROD_W = TRY_W + 3;
  localparam int unsigned BIT_W = $clog2(CONS_W);
  localparam logic signed [ROOM_W-1:0] COEFFS = ROOM_W'(POLY_COEFFS);

  typedef enum logic [2:0] {
    LIMIT_IDLE,
    LIMIT_PREP,
    LIMIT_TABLE,
    LIMIT_COUNT,
    LIMIT_PRODUCT,
    LIMIT_TEST
  } limit_state_e;

  limit_state_e                             state_q;
  logic         [    POS_W-1:0]             k_q;
  logic         [   LIST_W-1:0]             above_max_q;
  logic         [   LIST_W-1:0]             below_max_q;
  logic         [    POS_W-1:0]             k_minus_q;
  logic         [   LIST_MAX:0][ SUM_W-1:0] k_sum_q;
  logic         [ LIST_MAX-1:0][ THR_W-1:0] threshold_q;
  logic signed  [2**LIST_W-1:0][ROOM_W-1:0] room_q;
  logic         [    BIT_W-1:0]             bit_q;
  logic         [   CONS_W-1:0]             acc_q;
  logic         [   CONS_W-1:0]             try_value;
  logic         [   LIST_W-1:0]             above;
  logic         [   LIST_W-1:0]             below;
  logic         [   LIST_W-1:0]             above_q;
  logic         [   LIST_W-1:0]             elements_q;
  logic         [    TRY_W-1:0]             try_plus_q;
  logic         [   PROD_W-1:0]             product;
  logic         [   PROD_W-1:0]             product_q;
  logic signed  [   ROOM_W-1:0]             room_sel_q;
  logic                                     fits;

  assign busy      = (state_q != LIMIT_IDLE);
  assign try_value = acc_q | (CONS_W'(1) << bit_q);
  assign fits      = $signed({1'b0, product_q}) <= room_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LIMIT_IDLE;
      done    <= 1'b0;
    end else if (clear) begin
      state_q <= LIMIT_IDLE;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        LIMIT_IDLE:    if (start) state_q <= LIMIT_PREP;
        LIMIT_PREP:    state_q <= LIMIT_TABLE;
        LIMIT_TABLE:   state_q <= LIMIT_COUNT;
        LIMIT_COUNT:   state_q <= LIMIT_PRODUCT;
        LIMIT_PRODUCT: state_q <= LIMIT_TEST;
        LIMIT_TEST: begin
          if (bit_q == '0) begin
            state_q <= LIMIT_IDLE;
            done    <= 1'b1;
          end else begin
            state_q <= LIMIT_COUNT;
          end
        end
        default: state_q <= LIMIT_IDLE;
      endcase
    end
  end

  // Tables of the element thresholds (k - 1) i and of the room left by the
  // first a elements above the floor, 256 - k a (a + 1)/2
  always_ff @(posedge clk) begin
    if (start && state_q == LIMIT_IDLE) begin
      k_q         <= k;
      above_max_q <= list_size - floor_level;
      below_max_q <= floor_level;
    end
    if (state_q == LIMIT_PREP) begin
      k_minus_q  <= k_q - 1'b1;
      k_sum_q[0] <= '0;
      k_sum_q[1] <= SUM_W'(k_q);
      k_sum_q[2] <= SUM_W'(k_q) + (SUM_W'(k_q) << 1);
      k_sum_q[3] <= (SUM_W'(k_q) << 2) + (SUM_W'(k_q) << 1);
      k_sum_q[4] <= (SUM_W'(k_q) << 3) + (SUM_W'(k_q) << 1);
    end
    if (state_q == LIMIT_TABLE) begin
      threshold_q[0] <= THR_W'(k_minus_q);
      threshold_q[1] <= THR_W'(k_minus_q) << 1;
      threshold_q[2] <= THR_W'(k_minus_q) + (THR_W'(k_minus_q) << 1);
      threshold_q[3] <= THR_W'(k_minus_q) << 2;
      room_q <= '0;
      for (int unsigned a = 0; a <= LIST_MAX; a++) begin
        room_q[a] <= COEFFS - $signed({1'b0, k_sum_q[a]});
      end
      bit_q <= BIT_W'(CONS_W - 1);
      acc_q <= '0;
    end
    if (state_q == LIMIT_TEST) begin
      if (fits) begin
        acc_q <= try_value;
      end
      bit_q <= bit_q - 1'b1;
    end
  end

  // Elements present at the trial count
  always_comb begin
    above = '0;
    for (int unsigned i = 0; i < LIST_MAX; i++) begin
      if (LIST_W'(i) < above_max_q && THR_W'(try_value) >= threshold_q[i]) begin
        above = LIST_W'(i + 1);
      end
    end
    below = (try_value < CONS_W'(below_max_q)) ? LIST_W'(try_value) : below_max_q;
  end

  always_ff @(posedge clk) begin
    if (state_q == LIMIT_COUNT) begin
      above_q    <= above;
      elements_q <= below + above + 1'b1;
      try_plus_q <= TRY_W'(try_value) + 1'b1;
    end
  end

  // Need of the elements at the trial count, compared with the room they leave
  always_comb begin
    case (elements_q)
      3'd1:    product = PROD_W'(try_plus_q);
      3'd2:    product = PROD_W'(try_plus_q) << 1;
      3'd3:    product = PROD_W'(try_plus_q) + (PROD_W'(try_plus_q) << 1);
      3'd4:    product = PROD_W'(try_plus_q) << 2;
      default: product = PROD_W'(try_plus_q) + (PROD_W'(try_plus_q) << 2);
    endcase
  end

  always_ff @(posedge clk) begin
    if (state_q == LIMIT_PRODUCT) begin
      product_q  <= product;
      room_sel_q <= room_q[above_q];
    end
  end

  assign limit = acc_q;

endmodule
