// Point setup and lane weights of the interpolation engine. We hold one item
// of the constraint stream, build the powers of its x and y while the engine
// still updates the basis for the previous item, and then stream the weight
// of every coefficient place, 32 lanes per chunk. The weight of place p in
// component j is C(i, r) C(j, s) x^i y^(j-s) with i = p - offset_j, which is
// the spec's Hasse derivative term without its common factor x^-r.
module cbt_interp_weight
  import cbt_pkg::*;
  import cbt_interp_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  gf_red_t                     red,
    input  logic                        flush,
    input  span_t        [ELEMENTS-1:0] offset,
    input  span_t        [ELEMENTS-1:0] limit,
    input  logic         [ELEMENTS-1:0] instantiated,
    input  logic         [ CHUNK_W-1:0] top_chunk,
    input  logic                        load_enable,
    input  logic                        item_valid,
    output logic                        item_ready,
    input  interp_item_t                item,
    output logic                        held_valid,
    output item_kind_e                  held_kind,
    output gf_t                         held_x,
    input  logic                        sweep_start,
    input  logic                        root_release,
    output logic                        weight_valid_w,
    output logic         [ CHUNK_W-1:0] weight_chunk_w,
    output logic                        weight_last_w,
    output chunk_t                      weight_lanes_w,
    input  logic                        clear
);

  localparam int unsigned LAST_STEP = SETUP_STEPS - 1;
  localparam int unsigned X_STEPS = LANE_IDX_W;

  // Held item and its setup
  interp_item_t                   item_q;
  logic                           held_q;
  logic                           ready_q;
  logic                           setup_q;
  logic         [    SETUP_W-1:0] step_q;
  logic                           skip_x_q;
  gf_t                            last_x_q;
  logic                           last_x_valid_q;
  logic                           load;
  logic                           step_x;

  // Powers of the point
  gf_t          [CHUNK_LANES-1:0] x_low_q;
  gf_t          [HIGH_POWERS-1:0] x_high_q;
  gf_t                            square_q;
  gf_t          [   ELEMENTS-1:0] y_pow_q;
  gf_t          [   ELEMENTS-1:0] base_q;
  gf_t          [   ELEMENTS-1:0] gamma_q;
  gf_t          [   ELEMENTS-1:0] column;

  // Sweep
  logic                           sweep_q;
  logic         [    CHUNK_W-1:0] chunk_q;
  gf_t          [CHUNK_LANES-1:0] lane_select;
  chunk_t                         lanes;

  assign load       = item_valid && item_ready;
  assign item_ready = load_enable && !held_q;
  assign step_x     = setup_q && !skip_x_q;
  assign held_valid = held_q && ready_q && !sweep_q;
  assign held_kind  = item_q.kind;
  assign held_x     = item_q.x;

  // Item hold and step counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= 1'b0;
      ready_q        <= 1'b0;
      setup_q        <= 1'b0;
      step_q         <= '0;
      skip_x_q       <= 1'b0;
      last_x_valid_q <= 1'b0;
    end else if (clear) begin
      held_q         <= 1'b0;
      ready_q        <= 1'b0;
      setup_q        <= 1'b0;
      step_q         <= '0;
      skip_x_q       <= 1'b0;
      last_x_valid_q <= 1'b0;
    end else begin
      if (flush) begin
        last_x_valid_q <= 1'b0;
      end else if (load && item.kind != ITEM_ROOT) begin
        last_x_valid_q <= 1'b1;
      end

      if (load) begin
        held_q   <= 1'b1;
        ready_q  <= item.kind == ITEM_ROOT;
        setup_q  <= item.kind != ITEM_ROOT;
        step_q   <= '0;
        skip_x_q <= last_x_valid_q && !flush && last_x_q == item.x;
      end else if (setup_q) begin
        if (step_q == SETUP_W'(LAST_STEP)) begin
          setup_q <= 1'b0;
          ready_q <= 1'b1;
          step_q  <= '0;
        end else if (skip_x_q && step_q == SETUP_W'(1)) begin
          step_q <= SETUP_W'(LAST_STEP);
        end else begin
          step_q <= step_q + 1'b1;
        end
      end else if (root_release || (sweep_q && chunk_q == top_chunk)) begin
        held_q  <= 1'b0;
        ready_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      item_q <= item;
    end
    if (load && item.kind != ITEM_ROOT) begin
      last_x_q <= item.x;
    end
  end

  // Powers x^0 to x^31 by doubling, one level per step
  always_ff @(posedge clk) begin
    if (step_x && step_q == '0) begin
      x_low_q[0] <= SYM_W'(1);
      x_low_q[1] <= item_q.x;
      square_q   <= cbt_gf_pkg::gf_mul_f(item_q.x, item_q.x, red);
    end else if (step_x && step_q < SETUP_W'(X_STEPS + 2)) begin
      square_q <= cbt_gf_pkg::gf_sq_f(square_q, red);
    end
  end

  for (genvar index = 2; index < CHUNK_LANES; index++) begin : g_x_low
    localparam int unsigned LEVEL = $clog2(index + 1) - 1;
    localparam int unsigned LOWER = index - 2 ** LEVEL;
    always_ff @(posedge clk) begin
      if (step_x && step_q == SETUP_W'(LEVEL)) begin
        x_low_q[index] <= cbt_gf_pkg::gf_mul_f(square_q, x_low_q[LOWER], red);
      end
    end
  end

  // Powers (x^32)^a for a = 0 to 7
  for (genvar index = 0; index < HIGH_POWERS; index++) begin : g_x_high
    localparam int unsigned LEVEL = (index < 2) ? 0 : $clog2(index + 1) - 1;
    localparam int unsigned LOWER = (index < 2) ? 0 : index - 2 ** LEVEL;
    always_ff @(posedge clk) begin
      if (step_x && step_q == SETUP_W'(X_STEPS + LEVEL)) begin
        if (index == 0) begin
          x_high_q[index] <= SYM_W'(1);
        end else if (index == 1) begin
          x_high_q[index] <= square_q;
        end else begin
          x_high_q[index] <= cbt_gf_pkg::gf_mul_f(square_q, x_high_q[LOWER], red);
        end
      end
    end
  end

  // Powers of y
  always_ff @(posedge clk) begin
    if (setup_q && step_q == '0) begin
      y_pow_q[0] <= SYM_W'(1);
      y_pow_q[1] <= item_q.y;
      y_pow_q[2] <= cbt_gf_pkg::gf_mul_f(item_q.y, item_q.y, red);
    end
    if (setup_q && step_q == SETUP_W'(1)) begin
      y_pow_q[3] <= cbt_gf_pkg::gf_mul_f(y_pow_q[2], y_pow_q[1], red);
      y_pow_q[4] <= cbt_gf_pkg::gf_mul_f(y_pow_q[2], y_pow_q[2], red);
    end
  end

  // Column factors C(j, s) y^(j-s), or the component select
  always_comb begin
    for (int unsigned j = 0; j < ELEMENTS; j++) begin
      column[j] = '0;
      if (item_q.kind == ITEM_COMPONENT) begin
        column[j] = (ELEMENT_W'(j) == item_q.s) ? SYM_W'(1) : '0;
      end else if (ELEMENT_W'(j) >= item_q.s && (ELEMENT_W'(j) & item_q.s) == item_q.s) begin
        for (int unsigned power = 0; power < ELEMENTS; power++) begin
          if (ELEMENT_W'(j) - item_q.s == ELEMENT_W'(power)) column[j] = y_pow_q[power];
        end
      end
    end
  end

  // Component start x^-offset_j, then the column factor
  for (genvar j = 0; j < ELEMENTS; j++) begin : g_base
    logic [SYM_W-1:0] exponent;
    assign exponent = SYM_W'(SPAN_W'(FIELD_NONZERO) - offset[j]);

    always_ff @(posedge clk) begin
      if (step_x && step_q == SETUP_W'(LAST_STEP - 1)) begin
        base_q[j] <= cbt_gf_pkg::gf_mul_f(x_high_q[exponent[SYM_W-1:LANE_IDX_W]],
                                          x_low_q[exponent[LANE_IDX_W-1:0]], red);
      end
    end

    always_ff @(posedge clk) begin
      if (setup_q && step_q == SETUP_W'(LAST_STEP)) begin
        gamma_q[j] <= cbt_gf_pkg::gf_mul_f(base_q[j], column[j], red);
      end else if (sweep_q) begin
        gamma_q[j] <= cbt_gf_pkg::gf_mul_f(gamma_q[j], x_high_q[1], red);
      end
    end
  end

  // Sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q        <= 1'b0;
      chunk_q        <= '0;
      weight_valid_w <= 1'b0;
      weight_last_w  <= 1'b0;
    end else if (clear) begin
      sweep_q        <= 1'b0;
      chunk_q        <= '0;
      weight_valid_w <= 1'b0;
      weight_last_w  <= 1'b0;
    end else begin
      if (sweep_start) begin
        sweep_q <= 1'b1;
        chunk_q <= '0;
      end else if (sweep_q) begin
        chunk_q <= chunk_q + 1'b1;
        if (chunk_q == top_chunk) begin
          sweep_q <= 1'b0;
        end
      end
      weight_valid_w <= sweep_q;
      weight_last_w  <= sweep_q && chunk_q == top_chunk;
    end
  end

  // Lane weights of the current chunk
  always_comb begin
    for (int unsigned lane = 0; lane < CHUNK_LANES; lane++) begin
      logic [COEFF_W-1:0] place;
      logic [COEFF_W-1:0] degree;
      place = {chunk_q, LANE_IDX_W'(lane)};
      lane_select[lane] = '0;
      for (int unsigned j = 0; j < ELEMENTS; j++) begin
        degree = place - offset[j][COEFF_W-1:0];
        if (instantiated[j] && SPAN_W'(place) >= offset[j] && SPAN_W'(place) < limit[j]
            && (degree & COEFF_W'(item_q.r)) == COEFF_W'(item_q.r)) begin
          lane_select[lane] = gamma_q[j];
        end
      end
    end
  end

  for (genvar lane = 0; lane < CHUNK_LANES; lane++) begin : g_lane
    cbt_gf_mul u_gf_mul (
        .a_in       (lane_select[lane]),
        .b_in       (x_low_q[lane]),
        .red_in     (red),
        .product_out(lanes[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (sweep_q) begin
      weight_chunk_w <= chunk_q;
      weight_lanes_w <= lanes;
    end
  end

endmodule
