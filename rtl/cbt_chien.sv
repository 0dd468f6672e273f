// Root search and Forney error values, one word at a time. A few setup cycles
// derive the powers of alpha for the word's field, then eight lanes of
// locator terms step through the positions lowest first, eight per cycle, so
// the k-th root found goes to entry L-1-k of the ascending error list. Roots
// leave the current block one per cycle into a Horner evaluator of Omega that
// runs beside the one pipelined inverter.
module cbt_chien
  import cbt_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  kes_chien_valid,
    output logic                  kes_chien_ready,
    input  locator_t              kes_chien_locator,
    input  evaluator_t            kes_chien_evaluator,
    input  logic       [NK_W-1:0] kes_chien_length,
    input  syndromes_t            kes_chien_syndromes,
    input  word_ctx_t             kes_chien_ctx,
    output logic                  chien_correct_valid,
    input  logic                  chien_correct_ready,
    output err_list_t             chien_correct_errors,
    output syndromes_t            chien_correct_syndromes,
    output word_ctx_t             chien_correct_ctx
);

  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TERMS = T_MAX + 1;
  localparam int unsigned COL_Y = TERMS;
  localparam int unsigned COL_W = TERMS + 1;
  localparam int unsigned COLS = TERMS + 2;
  localparam int unsigned FCR_POWER = TERMS;
  localparam int unsigned POWERS = TERMS + 1;
  localparam int unsigned CHAIN_HALF = T_MAX / 2;
  localparam int unsigned HORNER_STAGES = T_MAX - 1;
  localparam int unsigned INV_LATENCY = cbt_gf_pkg::GF_INV_LATENCY;
  localparam int unsigned INV_FEED = HORNER_STAGES - INV_LATENCY;
  localparam int unsigned SLOT_W = $clog2(T_MAX);
  localparam int unsigned PREROLL_STEPS = LANE_W;
  localparam logic [1:0] SETUP_LAST = 2'd1;
  localparam logic [1:0] PREROLL_LAST = 2'(PREROLL_STEPS - 1);

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_SETUP   = 3'd1,
    ST_PREROLL = 3'd2,
    ST_SCAN    = 3'd3,
    ST_DRAIN   = 3'd4,
    ST_DONE    = 3'd5
  } state_e;

  // Multiply by alpha^-1: a right shift, folding in p(x) when bit 0 is set
  function automatic gf_t times_alpha_inv(input gf_t value, input gf_t fold);
    return {1'b0, value[SYM_W-1:1]} ^ (value[0] ? fold : '0);
  endfunction

  // Pre-roll step that writes a lane: lane m is written at step floor(log2 m)
  function automatic int unsigned lane_step(input int unsigned lane);
    return $clog2(lane + 1) - 1;
  endfunction

  state_e                                    state_q;
  logic       [              1:0]            step_q;

  word_ctx_t                                 ctx_q;
  syndromes_t                                syndromes_q;
  evaluator_t                                omega_q;
  logic       [         NK_W-1:0]            length_q;
  logic                                      degree_ok_q;
  gf_red_t                                   red;
  gf_t                                       alpha_inv;

  gf_t                                       power_q       [         POWERS];
  gf_t                                       power_d       [         POWERS];

  gf_t                                       lane_q        [          LANES] [COLS];
  logic                                      lane_enable   [          LANES];

  logic       [        POS_W-1:0]            scan_index_q;
  logic                                      scan_last;
  logic                                      scan_advance;

  logic       [        LANES-1:0]            lane_hit;
  gf_t                                       lane_odd      [          LANES];
  logic       [        LANES-1:0]            block_mask_q;
  logic       [        POS_W-1:0]            block_index_q;
  gf_t                                       block_y_q     [          LANES];
  gf_t                                       block_w_q     [          LANES];
  gf_t                                       block_odd_q   [          LANES];

  logic       [        LANES-1:0]            pending;
  logic       [        LANES-1:0]            pending_rest;
  logic       [       LANE_W-1:0]            serve_lane;
  logic                                      serve_any;
  logic                                      serve_root;
  logic                                      block_free;
  logic       [          T_W-1:0]            served_q;
  logic       [       SLOT_W-1:0]            serve_slot;

  logic                                      root_valid_q;
  logic       [       SLOT_W-1:0]            root_slot_q;
  gf_t                                       root_y_q;
  gf_t                                       root_w_q;
  gf_t                                       root_odd_q;

  logic                                      horner_valid_q[1:HORNER_STAGES];
  logic       [       SLOT_W-1:0]            horner_slot_q [1:HORNER_STAGES];
  gf_t                                       horner_y_q    [1:HORNER_STAGES];
  gf_t                                       horner_acc_q  [1:HORNER_STAGES];
  gf_t                                       horner_acc_d  [1:HORNER_STAGES];
  gf_t                                       horner_product[1:HORNER_STAGES];
  gf_t                                       horner_den_q  [     1:INV_FEED];
  gf_t                                       den_product;
  logic       [HORNER_STAGES-1:0]            horner_busy;

  // Inverter status, read by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      inv_valid;
  gf_red_t                                   inv_red;
  logic       [       SLOT_W-1:0]            inv_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t                                       inv_value;
  gf_t                                       error_value;

  logic                                      drained;
  logic                                      accepted_q;
  logic       [          T_W-1:0]            count_q;
  logic       [        T_MAX-1:0][POS_W-1:0] list_index_q;
  logic       [        T_MAX-1:0][SYM_W-1:0] list_value_q;

  logic                                      load;

  assign load            = kes_chien_ready && kes_chien_valid;
  assign kes_chien_ready = (state_q == ST_IDLE);
  assign red             = ctx_q.hdr.prof.red;
  assign alpha_inv       = {1'b1, ctx_q.hdr.prof.user.poly[SYM_W-1:1]};

  // Word state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q  <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (load) begin
            state_q <= ST_SETUP;
            step_q  <= '0;
          end
        end
        ST_SETUP: begin
          if (step_q == SETUP_LAST) begin
            state_q <= ST_PREROLL;
            step_q  <= '0;
          end else begin
            step_q <= step_q + 1'b1;
          end
        end
        ST_PREROLL: begin
          if (step_q == PREROLL_LAST) begin
            state_q <= ST_SCAN;
            step_q  <= '0;
          end else begin
            step_q <= step_q + 1'b1;
          end
        end
        ST_SCAN: begin
          if (scan_advance && scan_last) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (drained) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (chien_correct_ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      ctx_q       <= kes_chien_ctx;
      syndromes_q <= kes_chien_syndromes;
      omega_q     <= kes_chien_evaluator;
      length_q    <= kes_chien_length;
    end
  end

  // Locator degree must equal L, and L must be within t
  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP && step_q == '0) begin
      degree_ok_q <= 1'b0;
      if (length_q <= NK_W'(ctx_q.hdr.prof.t) && length_q <= NK_W'(T_MAX)) begin
        degree_ok_q <= 1'b1;
        for (int unsigned j = 0; j < TERMS; j++) begin
          if (NK_W'(j) == length_q && lane_q[0][j] == '0) begin
            degree_ok_q <= 1'b0;
          end
          if (NK_W'(j) > length_q && lane_q[0][j] != '0) begin
            degree_ok_q <= 1'b0;
          end
        end
      end
    end
  end

  // Powers of alpha: alpha^-j for term j, alpha^fcr for the Forney factor.
  // The chain runs in two halves to keep each setup cycle near one multiply;
  // each pre-roll step then squares every power in place.
  always_comb begin
    gf_t chain;
    chain = '0;
    for (int unsigned j = 0; j < POWERS; j++) begin
      power_d[j] = power_q[j];
    end
    if (state_q == ST_SETUP && step_q == '0) begin
      chain = 8'h01;
      for (int unsigned j = 1; j <= CHAIN_HALF; j++) begin
        chain      = times_alpha_inv(chain, alpha_inv);
        power_d[j] = chain;
      end
      power_d[FCR_POWER] = ctx_q.hdr.prof.alpha_fcr;
    end else if (state_q == ST_SETUP) begin
      chain = power_q[CHAIN_HALF];
      for (int unsigned j = CHAIN_HALF + 1; j <= T_MAX; j++) begin
        chain      = times_alpha_inv(chain, alpha_inv);
        power_d[j] = chain;
      end
    end else begin
      for (int unsigned j = 0; j < POWERS; j++) begin
        power_d[j] = cbt_gf_pkg::gf_sq_f(power_q[j], red);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP || state_q == ST_PREROLL) begin
      power_q <= power_d;
    end
  end

  // Locator lanes. Lane m holds the terms for position 8c+m. Pre-roll step g
  // fills lanes 2^g to 2^(g+1)-1 from lanes 0 to 2^g-1 times alpha^(-j 2^g),
  // and the scan steps every lane by alpha^(-8j).
  for (genvar m = 0; m < LANES; m++) begin : g_lane
    localparam int unsigned STEP = (m == 0) ? 0 : lane_step(m);
    localparam int unsigned SOURCE = (m == 0) ? 0 : m - (1 << STEP);

    gf_t lane_d[COLS];

    if (m == 0) begin : g_first
      assign lane_enable[m] = load || scan_advance;
    end else begin : g_rest
      assign lane_enable[m] = scan_advance || (state_q == ST_PREROLL && step_q == 2'(STEP));
    end

    for (genvar c = 0; c < COLS; c++) begin : g_col
      gf_t source;
      gf_t product;

      assign source = (state_q == ST_PREROLL) ? lane_q[SOURCE][c] : lane_q[m][c];

      if (c == 0) begin : g_constant
        assign product = source;
      end else begin : g_multiply
        gf_t factor;

        if (c < TERMS) begin : g_term
          assign factor = power_q[c];
        end else if (c == COL_Y) begin : g_position
          assign factor = power_q[1];
        end else begin : g_fcr
          assign factor = power_q[FCR_POWER];
        end

        cbt_gf_mul u_gf_mul (
            .a_in       (source),
            .b_in       (factor),
            .red_in     (red),
            .product_out(product)
        );
      end

      if (m == 0) begin : g_load
        if (c < TERMS) begin : g_term_load
          assign lane_d[c] = load ? kes_chien_locator[c] : product;
        end else begin : g_one_load
          assign lane_d[c] = load ? 8'h01 : product;
        end
      end else begin : g_step
        assign lane_d[c] = product;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_enable[m]) begin
        lane_q[m] <= lane_d;
      end
    end

    // Evaluation of the lane; lanes past position n-1 never hit
    logic lane_live;

    if (m == 0) begin : g_live_first
      assign lane_live = 1'b1;
    end else begin : g_live_rest
      assign lane_live = (scan_index_q >= POS_W'(m));
    end

    always_comb begin
      gf_t sum;
      gf_t odd;
      sum = '0;
      odd = '0;
      for (int unsigned j = 0; j < TERMS; j++) begin
        sum ^= lane_q[m][j];
        if (j % 2 == 1) begin
          odd ^= lane_q[m][j];
        end
      end
      lane_odd[m] = odd;
      lane_hit[m] = (sum == '0) && lane_live && degree_ok_q;
    end
  end

  // Scan position, index of lane 0 in the current block
  assign scan_last    = (scan_index_q < POS_W'(LANES));
  assign scan_advance = (state_q == ST_SCAN) && block_free;

  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP && step_q == '0) begin
      scan_index_q <= ctx_q.hdr.prof.user.n - 1'b1;
    end else if (scan_advance) begin
      scan_index_q <= scan_index_q - POS_W'(LANES);
    end
  end

  // Root block and serializer. A block with several roots holds the scan
  // while they leave one per cycle. Hits are gated by the degree check, and
  // a nonzero locator of degree L has at most L roots, so the list never
  // overflows.
  always_comb begin
    serve_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (pending[lane]) begin
        serve_lane = LANE_W'(lane);
      end
    end
  end

  assign pending      = block_mask_q;
  assign pending_rest = pending & (pending - 1'b1);
  assign serve_any    = (pending != '0);
  assign serve_root   = serve_any;
  assign block_free   = (pending_rest == '0);
  assign serve_slot   = SLOT_W'(length_q - NK_W'(served_q) - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_mask_q <= '0;
    end else if (load) begin
      block_mask_q <= '0;
    end else if (scan_advance) begin
      block_mask_q <= lane_hit;
    end else if (serve_any) begin
      block_mask_q <= pending_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_advance) begin
      block_index_q <= scan_index_q;
      for (int unsigned m = 0; m < LANES; m++) begin
        block_y_q[m]   <= lane_q[m][COL_Y];
        block_w_q[m]   <= lane_q[m][COL_W];
        block_odd_q[m] <= lane_odd[m];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= '0;
    end else if (load) begin
      served_q <= '0;
    end else if (serve_root) begin
      served_q <= served_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q <= 1'b0;
    end else begin
      root_valid_q <= serve_root;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_root) begin
      root_slot_q <= serve_slot;
      root_y_q    <= block_y_q[serve_lane];
      root_w_q    <= block_w_q[serve_lane];
      root_odd_q  <= block_odd_q[serve_lane];
    end
  end

  // Forney. Lambda'(X^-1) = X Lambda_odd(X^-1), so the value is
  // Omega(X^-1) / (X^fcr Lambda_odd(X^-1)). Omega is evaluated by Horner's
  // rule, and the denominator enters the inverter at the stage that makes its
  // inverse come out beside the last Horner stage.
  cbt_gf_mul u_den_mul (
      .a_in       (root_odd_q),
      .b_in       (root_w_q),
      .red_in     (red),
      .product_out(den_product)
  );

  for (genvar s = 1; s <= HORNER_STAGES; s++) begin : g_horner
    if (s == 1) begin : g_head
      cbt_gf_mul u_gf_mul (
          .a_in       (omega_q[T_MAX-1]),
          .b_in       (root_y_q),
          .red_in     (red),
          .product_out(horner_product[s])
      );
    end else begin : g_body
      cbt_gf_mul u_gf_mul (
          .a_in       (horner_acc_q[s-1]),
          .b_in       (horner_y_q[s-1]),
          .red_in     (red),
          .product_out(horner_product[s])
      );
    end

    assign horner_acc_d[s]  = horner_product[s] ^ omega_q[T_MAX-1-s];
    assign horner_busy[s-1] = horner_valid_q[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        horner_valid_q[s] <= 1'b0;
      end else if (s == 1) begin
        horner_valid_q[s] <= root_valid_q;
      end else begin
        horner_valid_q[s] <= horner_valid_q[s-1];
      end
    end

    if (s == 1) begin : g_head_data
      always_ff @(posedge clk) begin
        if (root_valid_q) begin
          horner_slot_q[s] <= root_slot_q;
          horner_y_q[s]    <= root_y_q;
          horner_acc_q[s]  <= horner_acc_d[s];
          horner_den_q[s]  <= den_product;
        end
      end
    end else begin : g_body_data
      always_ff @(posedge clk) begin
        if (horner_valid_q[s-1]) begin
          horner_slot_q[s] <= horner_slot_q[s-1];
          horner_y_q[s]    <= horner_y_q[s-1];
          horner_acc_q[s]  <= horner_acc_d[s];
        end
      end

      if (s <= INV_FEED) begin : g_den
        always_ff @(posedge clk) begin
          if (horner_valid_q[s-1]) begin
            horner_den_q[s] <= horner_den_q[s-1];
          end
        end
      end
    end
  end

  cbt_gf_inv #(
      .TAG_W(SLOT_W)
  ) u_gf_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (horner_valid_q[INV_FEED]),
      .in_operand (horner_den_q[INV_FEED]),
      .in_red     (red),
      .in_tag     (horner_slot_q[INV_FEED]),
      .out_valid  (inv_valid),
      .out_inverse(inv_value),
      .out_red    (inv_red),
      .out_tag    (inv_slot),
      .clear      (1'b0)
  );

  cbt_gf_mul u_value_mul (
      .a_in       (horner_acc_q[HORNER_STAGES]),
      .b_in       (inv_value),
      .red_in     (red),
      .product_out(error_value)
  );

  // Error list, ascending stream index
  always_ff @(posedge clk) begin
    if (load) begin
      list_index_q <= '0;
      list_value_q <= '0;
    end else begin
      if (serve_root) begin
        list_index_q[serve_slot] <= block_index_q - POS_W'(serve_lane);
      end
      if (horner_valid_q[HORNER_STAGES]) begin
        list_value_q[horner_slot_q[HORNER_STAGES]] <= error_value;
      end
    end
  end

  assign drained = !serve_any && !root_valid_q && (horner_busy == '0);

  always_ff @(posedge clk) begin
    if (state_q == ST_DRAIN && drained) begin
      accepted_q <= degree_ok_q && (NK_W'(served_q) == length_q);
      count_q    <= (degree_ok_q && (NK_W'(served_q) == length_q)) ? served_q : '0;
    end
  end

  assign chien_correct_valid           = (state_q == ST_DONE);
  assign chien_correct_errors.accepted = accepted_q;
  assign chien_correct_errors.count    = count_q;
  assign chien_correct_errors.index    = list_index_q;
  assign chien_correct_errors.value    = list_value_q;
  assign chien_correct_syndromes       = syndromes_q;
  assign chien_correct_ctx             = ctx_q;

endmodule
