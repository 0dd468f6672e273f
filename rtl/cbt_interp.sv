// Interpolation engine of the soft pass. The basis elements live in flops,
// one 256-coefficient memory per element with the components packed by the
// spec's layout, and every element has 32 GF multipliers that serve both the
// discrepancy sweep and the update sweep, one 32-coefficient chunk per cycle.
// Each constraint takes a discrepancy sweep, the pivot choice, one pass
// through the pipelined inverter and an update sweep, while the weight unit
// prepares the next item. Roots of v come first and multiply the elements
// above m_R into their initial form.
module cbt_interp
  import cbt_pkg::*;
  import cbt_interp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ctrl_interp_valid,
    output logic                           ctrl_interp_ready,
    input  interp_cmd_t                    ctrl_interp_cmd,
    input  logic                           ctrl_interp_item_valid,
    output logic                           ctrl_interp_item_ready,
    input  interp_item_t                   ctrl_interp_item,
    output logic                           interp_ctrl_valid,
    input  logic                           interp_ctrl_ready,
    output interp_result_t                 interp_ctrl_result,
    input  logic                           fact_interp_rd_en,
    input  logic           [ELEMENT_W-1:0] fact_interp_rd_element,
    input  logic           [  CHUNK_W-1:0] fact_interp_rd_chunk,
    output chunk_t                         interp_fact_rd_data,
    input  logic                           clear
);

  localparam int unsigned ITEMS_W = POS_W + 1;
  localparam int unsigned SWEEPS_W = ELEMENT_W;
  localparam int unsigned LENGTH_SUM_W = BASE_W + 1;

  typedef enum logic [3:0] {
    INTERP_IDLE,
    INTERP_PLAN,
    INTERP_LAYOUT,
    INTERP_INIT,
    INTERP_FETCH,
    INTERP_ROOT,
    INTERP_SWEEP,
    INTERP_PIVOT,
    INTERP_INVERT,
    INTERP_UPDATE,
    INTERP_CHOOSE,
    INTERP_DONE
  } interp_state_e;

  interp_state_e                                      state_q;
  logic          [       POS_W-1:0]                   k_q;
  logic          [ ORDER_MAX_W-1:0]                   m_r_q;
  logic          [      LIST_W-1:0]                   list_size_q;
  logic          [CONS_COUNT_W-1:0]                   constraints_q;
  logic          [    ELEMENTS-1:0]                   plan_mask_q;
  gf_red_t                                            red_q;
  logic                                               cmd_fire;
  logic                                               item_fire;

  // Plan and layout
  logic          [    ELEMENTS-1:0]                   instantiated_q;
  logic          [    ELEMENTS-1:0][      BASE_W-1:0] base_q;
  span_t         [    ELEMENTS-1:0]                   length_q;
  wdeg_t         [    ELEMENTS-1:0]                   wdeg_q;
  span_t         [    ELEMENTS-1:0]                   offset_q;
  span_t         [    ELEMENTS-1:0]                   limit_q;
  logic          [    SWEEPS_W-1:0]                   root_sweeps_q;
  logic          [    ELEMENTS-1:0]                   above_floor_q;
  logic          [    ELEMENTS-1:0][    SWEEPS_W-1:0] excess_q;
  logic          [    ELEMENTS-1:0][LENGTH_SUM_W-1:0] length_sum;
  span_t         [    ELEMENTS-1:0]                   offset_sum;
  logic          [     CHUNK_W-1:0]                   layout_top;
  logic          [     CHUNK_W-1:0]                   top_chunk_q;
  logic          [    ELEMENTS-1:0]                   plan_instantiated;
  logic          [    ELEMENTS-1:0]                   plan_above;
  logic          [    ELEMENTS-1:0][    SWEEPS_W-1:0] plan_excess;
  logic          [    ELEMENTS-1:0][      BASE_W-1:0] plan_base;
  logic          [    SWEEPS_W-1:0]                   plan_sweeps;

  // Item counts
  logic          [     ITEMS_W-1:0]                   accept_left_q;
  logic          [       POS_W-1:0]                   roots_left_q;
  logic          [CONS_COUNT_W-1:0]                   issued_left_q;
  logic          [CONS_COUNT_W-1:0]                   pivots_q;

  // Weight unit
  logic                                               load_enable;
  logic                                               held_valid;
  item_kind_e                                         held_kind;
  gf_t                                                held_x;
  logic                                               sweep_start;
  logic                                               root_release;
  logic                                               weight_valid_w;
  logic          [     CHUNK_W-1:0]                   weight_chunk_w;
  logic                                               weight_last_w;
  chunk_t                                             weight_lanes_w;

  // Polynomial memories and their shared read index
  chunk_t        [    ELEMENTS-1:0][      CHUNKS-1:0] memory_q;
  logic          [     CHUNK_W-1:0]                   read_chunk;
  chunk_t        [    ELEMENTS-1:0]                   read_data;

  // Multipliers, 32 per element
  chunk_t        [    ELEMENTS-1:0]                   mul_a;
  chunk_t        [    ELEMENTS-1:0]                   mul_b;
  chunk_t        [    ELEMENTS-1:0]                   mul_product;

  // Discrepancy
  chunk_t        [    ELEMENTS-1:0]                   product_m;
  logic                                               product_valid_m;
  logic                                               product_last_m;
  gf_t           [    ELEMENTS-1:0]                   delta_q;
  logic          [    ELEMENTS-1:0]                   live;
  logic          [   ELEMENT_W-1:0]                   pivot;
  logic          [   ELEMENT_W-1:0]                   pivot_q;
  logic          [    ELEMENTS-1:0]                   live_q;
  gf_t                                                pivot_delta;
  gf_t                                                pivot_delta_q;
  logic                                               inverse_start_q;
  chunk_t                                             pivot_source;
  chunk_t                                             port_data;

  // Inverter
  logic                                               inverse_valid;
  gf_t                                                inverse;
  /* verilator lint_off UNUSEDSIGNAL */
  gf_red_t                                            inverse_red;
  logic                                               inverse_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t           [    ELEMENTS-1:0]                   factor_q;
  gf_t                                                update_x_q;

  // Update
  logic                                               issue_u0_q;
  logic                                               stall_u0;
  logic                                               step_u0;
  logic          [     CHUNK_W-1:0]                   chunk_u0_q;
  logic          [    SWEEPS_W-1:0]                   sweep_u0_q;
  logic                                               last_u0;
  logic                                               valid_u1_q;
  logic          [     CHUNK_W-1:0]                   chunk_u1_q;
  logic                                               last_u1_q;
  chunk_t        [    ELEMENTS-1:0]                   source_u1_q;
  chunk_t        [    ELEMENTS-1:0]                   own_u1_q;
  logic          [    ELEMENTS-1:0]                   shift_u1_q;
  logic          [    ELEMENTS-1:0]                   add_u1_q;
  gf_t           [    ELEMENTS-1:0]                   carry_q;
  chunk_t        [    ELEMENTS-1:0]                   written_u1;
  // Overflow flag of the shift, read by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               overflow_u1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Result
  logic          [   ELEMENT_W-1:0]                   chosen;
  logic          [   ELEMENT_W-1:0]                   chosen_q;
  logic                                               result_fire;

  function automatic gf_t lane_sum(input chunk_t lanes);
    gf_t sum;
    sum = '0;
    for (int unsigned lane = 0; lane < CHUNK_LANES; lane++) begin
      sum ^= lanes[lane];
    end
    return sum;
  endfunction

  assign cmd_fire          = ctrl_interp_valid && ctrl_interp_ready;
  assign ctrl_interp_ready = state_q == INTERP_IDLE;
  assign item_fire         = ctrl_interp_item_valid && ctrl_interp_item_ready;
  assign result_fire       = interp_ctrl_valid && interp_ctrl_ready;
  assign interp_ctrl_valid = state_q == INTERP_DONE;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= INTERP_IDLE;
    end else if (clear) begin
      state_q <= INTERP_IDLE;
    end else begin
      case (state_q)
        INTERP_IDLE: if (cmd_fire) state_q <= INTERP_PLAN;
        INTERP_PLAN: state_q <= INTERP_LAYOUT;
        INTERP_LAYOUT: state_q <= INTERP_INIT;
        INTERP_INIT: state_q <= INTERP_FETCH;
        INTERP_FETCH: begin
          if (roots_left_q == '0 && issued_left_q == '0) begin
            state_q <= INTERP_CHOOSE;
          end else if (held_valid && held_kind == ITEM_ROOT) begin
            if (root_sweeps_q != '0) state_q <= INTERP_ROOT;
          end else if (held_valid) begin
            state_q <= INTERP_SWEEP;
          end
        end
        INTERP_ROOT: if (valid_u1_q && last_u1_q) state_q <= INTERP_FETCH;
        INTERP_SWEEP: if (product_valid_m && product_last_m) state_q <= INTERP_PIVOT;
        INTERP_PIVOT: state_q <= (live != '0) ? INTERP_INVERT : INTERP_FETCH;
        INTERP_INVERT: if (inverse_valid) state_q <= INTERP_UPDATE;
        INTERP_UPDATE: if (valid_u1_q && last_u1_q) state_q <= INTERP_FETCH;
        INTERP_CHOOSE: state_q <= INTERP_DONE;
        INTERP_DONE: if (result_fire) state_q <= INTERP_IDLE;
        default: state_q <= INTERP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      k_q           <= ctrl_interp_cmd.k;
      m_r_q         <= ctrl_interp_cmd.m_r;
      list_size_q   <= ctrl_interp_cmd.list_size;
      constraints_q <= ctrl_interp_cmd.constraints;
      plan_mask_q   <= ctrl_interp_cmd.instantiated;
      red_q         <= cbt_gf_pkg::gf_red_from_poly(ctrl_interp_cmd.poly);
    end
  end

  // Item counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_left_q <= '0;
      roots_left_q  <= '0;
      issued_left_q <= '0;
      pivots_q      <= '0;
    end else if (clear) begin
      accept_left_q <= '0;
      roots_left_q  <= '0;
      issued_left_q <= '0;
      pivots_q      <= '0;
    end else if (cmd_fire) begin
      accept_left_q <= ITEMS_W'(ctrl_interp_cmd.roots) + ITEMS_W'(ctrl_interp_cmd.issued);
      roots_left_q  <= ctrl_interp_cmd.roots;
      issued_left_q <= ctrl_interp_cmd.issued;
      pivots_q      <= '0;
    end else begin
      if (item_fire) begin
        accept_left_q <= accept_left_q - 1'b1;
      end
      if (root_release) begin
        roots_left_q <= roots_left_q - 1'b1;
      end
      if ((state_q == INTERP_PIVOT && live == '0)
          || (state_q == INTERP_UPDATE && valid_u1_q && last_u1_q)) begin
        issued_left_q <= issued_left_q - 1'b1;
      end
      if (state_q == INTERP_INVERT && inverse_valid) begin
        pivots_q <= pivots_q + 1'b1;
      end
    end
  end

  // Plan: b_j, initial weighted degrees and the number of root sweeps
  always_comb begin
    plan_sweeps = '0;
    for (int unsigned j = 0; j < ELEMENTS; j++) begin
      plan_instantiated[j] = plan_mask_q[j] && LIST_W'(j) <= list_size_q;
      plan_above[j] = j > 32'(m_r_q);
      plan_excess[j] = plan_above[j] ? SWEEPS_W'(j - 32'(m_r_q)) : '0;
      plan_base[j] = '0;
      for (int unsigned power = 1; power < ELEMENTS; power++) begin
        if (plan_excess[j] >= SWEEPS_W'(power)) begin
          plan_base[j] = plan_base[j] + BASE_W'(k_q);
        end
      end
      if (plan_instantiated[j] && plan_excess[j] > plan_sweeps) begin
        plan_sweeps = plan_excess[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == INTERP_PLAN) begin
      instantiated_q <= plan_instantiated;
      above_floor_q  <= plan_above;
      excess_q       <= plan_excess;
      base_q         <= plan_base;
      root_sweeps_q  <= plan_sweeps;
    end
  end

  for (genvar j = 0; j < ELEMENTS; j++) begin : g_wdeg
    always_ff @(posedge clk) begin
      if (state_q == INTERP_PLAN) begin
        wdeg_q[j] <= plan_above[j] ? wdeg_t'(plan_base[j]) - wdeg_t'(j) : -wdeg_t'(j);
      end else if (state_q == INTERP_INVERT && inverse_valid && pivot_q == ELEMENT_W'(j)) begin
        wdeg_q[j] <= wdeg_q[j] + 1'b1;
      end
    end
  end

  for (genvar j = 0; j < ELEMENTS; j++) begin : g_length
    always_ff @(posedge clk) begin
      if (state_q == INTERP_LAYOUT) begin
        length_q[j] <= instantiated_q[j] ? span_t'(length_sum[j]) : '0;
      end
    end
    assign length_sum[j] = LENGTH_SUM_W'(base_q[j]) + LENGTH_SUM_W'(constraints_q) + 1'b1;
  end

  // Layout: components in j order, each b_j + K + 1 coefficients
  assign offset_sum[0] = '0;
  for (genvar j = 1; j < ELEMENTS; j++) begin : g_offset
    assign offset_sum[j] = offset_sum[j-1] + length_q[j-1];
  end

  // Sweeps stop at the last chunk the layout uses
  assign layout_top = CHUNK_W'((offset_sum[ELEMENTS-1] + length_q[ELEMENTS-1] - 1'b1) >> LANE_IDX_W);

  always_ff @(posedge clk) begin
    if (state_q == INTERP_INIT) begin
      top_chunk_q <= layout_top;
      for (int unsigned j = 0; j < ELEMENTS; j++) begin
        offset_q[j] <= offset_sum[j];
        limit_q[j]  <= offset_sum[j] + length_q[j];
      end
    end
  end

  // Weight unit
  assign load_enable = accept_left_q != '0 && (state_q == INTERP_FETCH || state_q == INTERP_ROOT
      || state_q == INTERP_SWEEP || state_q == INTERP_PIVOT || state_q == INTERP_INVERT
      || state_q == INTERP_UPDATE);
  assign sweep_start = state_q == INTERP_FETCH && held_valid && held_kind != ITEM_ROOT
      && !(roots_left_q == '0 && issued_left_q == '0);
  assign root_release = (state_q == INTERP_FETCH && held_valid && held_kind == ITEM_ROOT
      && root_sweeps_q == '0 && roots_left_q != '0)
      || (state_q == INTERP_ROOT && valid_u1_q && last_u1_q);

  cbt_interp_weight u_weight (
      .clk           (clk),
      .rst_n         (rst_n),
      .red           (red_q),
      .flush         (state_q == INTERP_PLAN),
      .offset        (offset_q),
      .limit         (limit_q),
      .instantiated  (instantiated_q),
      .top_chunk     (top_chunk_q),
      .load_enable   (load_enable),
      .item_valid    (ctrl_interp_item_valid),
      .item_ready    (ctrl_interp_item_ready),
      .item          (ctrl_interp_item),
      .held_valid    (held_valid),
      .held_kind     (held_kind),
      .held_x        (held_x),
      .sweep_start   (sweep_start),
      .root_release  (root_release),
      .weight_valid_w(weight_valid_w),
      .weight_chunk_w(weight_chunk_w),
      .weight_last_w (weight_last_w),
      .weight_lanes_w(weight_lanes_w),
      .clear         (clear)
  );

  // Shared read index: discrepancy, update or the factorizer's port
  always_comb begin
    read_chunk = fact_interp_rd_chunk;
    if (weight_valid_w) begin
      read_chunk = weight_chunk_w;
    end else if (issue_u0_q) begin
      read_chunk = chunk_u0_q;
    end
    for (int unsigned e = 0; e < ELEMENTS; e++) begin
      read_data[e] = memory_q[e][read_chunk];
    end
  end

  // Multiplier operands
  for (genvar e = 0; e < ELEMENTS; e++) begin : g_element
    for (genvar lane = 0; lane < CHUNK_LANES; lane++) begin : g_lane
      assign mul_a[e][lane] = weight_valid_w ? read_data[e][lane] : source_u1_q[e][lane];
      assign mul_b[e][lane] = weight_valid_w ? weight_lanes_w[lane]
          : (shift_u1_q[e] ? update_x_q : factor_q[e]);

      cbt_gf_mul u_gf_mul (
          .a_in       (mul_a[e][lane]),
          .b_in       (mul_b[e][lane]),
          .red_in     (red_q),
          .product_out(mul_product[e][lane])
      );

      // (x + x_a) g for a shift, g + f g_p for an add
      if (lane == 0) begin : g_first
        assign written_u1[e][lane] = shift_u1_q[e] ? carry_q[e] ^ mul_product[e][lane]
            : own_u1_q[e][lane] ^ mul_product[e][lane];
      end else begin : g_next
        assign written_u1[e][lane] = shift_u1_q[e]
            ? source_u1_q[e][lane-1] ^ mul_product[e][lane]
            : own_u1_q[e][lane] ^ mul_product[e][lane];
      end
    end

    // Memory chunks: initial element, then the update writes
    for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
      always_ff @(posedge clk) begin
        if (state_q == INTERP_INIT) begin
          for (int unsigned lane = 0; lane < CHUNK_LANES; lane++) begin
            memory_q[e][chunk][lane] <= (instantiated_q[e]
                && offset_sum[e] == span_t'(chunk * CHUNK_LANES + lane)) ? SYM_W'(1) : '0;
          end
        end else if (valid_u1_q && chunk_u1_q == CHUNK_W'(chunk)
                     && (shift_u1_q[e] || add_u1_q[e])) begin
          memory_q[e][chunk] <= written_u1[e];
        end
      end
    end

    // Discrepancy products and their sum
    always_ff @(posedge clk) begin
      if (weight_valid_w) begin
        product_m[e] <= mul_product[e];
      end
    end

    always_ff @(posedge clk) begin
      if (sweep_start) begin
        delta_q[e] <= '0;
      end else if (product_valid_m) begin
        delta_q[e] <= delta_q[e] ^ lane_sum(product_m[e]);
      end
    end

    always_ff @(posedge clk) begin
      if (state_q == INTERP_INVERT && inverse_valid) begin
        factor_q[e] <= cbt_gf_pkg::gf_mul_f(delta_q[e], inverse, red_q);
      end
    end

    // Shift carry across chunks, cleared after the last chunk
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        carry_q[e] <= '0;
      end else if (clear) begin
        carry_q[e] <= '0;
      end else if (valid_u1_q && chunk_u1_q != top_chunk_q) begin
        carry_q[e] <= source_u1_q[e][CHUNK_LANES-1];
      end else begin
        carry_q[e] <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_m <= 1'b0;
      product_last_m  <= 1'b0;
    end else if (clear) begin
      product_valid_m <= 1'b0;
      product_last_m  <= 1'b0;
    end else begin
      product_valid_m <= weight_valid_w;
      product_last_m  <= weight_last_w;
    end
  end

  // Element e is a candidate and no other candidate has a smaller weighted
  // degree, nor an equal one at a lower index
  function automatic logic beats_all(input int e, input logic [ELEMENTS-1:0] candidate);
    logic wins;
    wins = candidate[e];
    for (int f = 0; f < ELEMENTS; f++) begin
      if (f < e && candidate[f] && !(wdeg_q[e] < wdeg_q[f])) wins = 1'b0;
      if (f > e && candidate[f] && !(wdeg_q[e] <= wdeg_q[f])) wins = 1'b0;
    end
    return wins;
  endfunction

  // Pivot: smallest weighted degree among nonzero discrepancies, lower index on ties.
  // Every pair is compared at once and the winner is the element that beats
  // all others, so the choice is one compare deep instead of a chain.
  always_comb begin
    for (int e = 0; e < ELEMENTS; e++) begin
      live[e] = instantiated_q[e] && delta_q[e] != '0;
    end
    pivot = '0;
    for (int e = ELEMENTS - 1; e >= 0; e--) begin
      if (beats_all(e, live)) pivot = ELEMENT_W'(e);
    end
  end

  // Element selects, written out so that no index passes the fifth element
  always_comb begin
    pivot_delta  = '0;
    pivot_source = '0;
    port_data    = '0;
    for (int unsigned e = 0; e < ELEMENTS; e++) begin
      if (pivot == ELEMENT_W'(e)) pivot_delta = delta_q[e];
      if (pivot_q == ELEMENT_W'(e)) pivot_source = read_data[e];
      if (fact_interp_rd_element == ELEMENT_W'(e)) port_data = read_data[e];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == INTERP_PIVOT) begin
      pivot_q       <= pivot;
      live_q        <= live;
      pivot_delta_q <= pivot_delta;
    end
    if (state_q == INTERP_FETCH && held_valid) begin
      update_x_q <= held_x;
    end
  end

  // The pivot choice and the first squaring do not fit one cycle, so the
  // chosen discrepancy enters the inverter from a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_start_q <= 1'b0;
    end else if (clear) begin
      inverse_start_q <= 1'b0;
    end else begin
      inverse_start_q <= state_q == INTERP_PIVOT && live != '0;
    end
  end

  cbt_gf_inv #(
      .TAG_W(1)
  ) u_gf_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (inverse_start_q),
      .in_operand (pivot_delta_q),
      .in_red     (red_q),
      .in_tag     (1'b0),
      .out_valid  (inverse_valid),
      .out_inverse(inverse),
      .out_red    (inverse_red),
      .out_tag    (inverse_tag),
      .clear      (clear)
  );

  // Update issue: one sweep per pivot, or one per power of v for a root
  assign last_u0 = chunk_u0_q == top_chunk_q
      && (state_q != INTERP_ROOT || sweep_u0_q == root_sweeps_q);

  // A layout of one chunk would read that chunk in the cycle its previous
  // root sweep writes it, so the next sweep waits a cycle.
  assign stall_u0 = valid_u1_q && chunk_u1_q == chunk_u0_q;
  assign step_u0 = issue_u0_q && !stall_u0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_u0_q <= 1'b0;
      chunk_u0_q <= '0;
      sweep_u0_q <= '0;
      valid_u1_q <= 1'b0;
      last_u1_q  <= 1'b0;
      chunk_u1_q <= '0;
    end else if (clear) begin
      issue_u0_q <= 1'b0;
      chunk_u0_q <= '0;
      sweep_u0_q <= '0;
      valid_u1_q <= 1'b0;
      last_u1_q  <= 1'b0;
      chunk_u1_q <= '0;
    end else begin
      if ((state_q == INTERP_FETCH && held_valid && held_kind == ITEM_ROOT
           && root_sweeps_q != '0) || (state_q == INTERP_INVERT && inverse_valid)) begin
        issue_u0_q <= 1'b1;
        chunk_u0_q <= '0;
        sweep_u0_q <= SWEEPS_W'(1);
      end else if (step_u0) begin
        chunk_u0_q <= chunk_u0_q + 1'b1;
        if (last_u0) begin
          issue_u0_q <= 1'b0;
        end else if (chunk_u0_q == top_chunk_q) begin
          chunk_u0_q <= '0;
          sweep_u0_q <= sweep_u0_q + 1'b1;
        end
      end
      valid_u1_q <= step_u0;
      last_u1_q  <= step_u0 && last_u0;
      if (step_u0) begin
        chunk_u1_q <= chunk_u0_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_u0) begin
      for (int unsigned e = 0; e < ELEMENTS; e++) begin
        own_u1_q[e] <= read_data[e];
        if (state_q == INTERP_ROOT) begin
          source_u1_q[e] <= read_data[e];
          shift_u1_q[e]  <= instantiated_q[e] && above_floor_q[e] && excess_q[e] >= sweep_u0_q;
          add_u1_q[e]    <= 1'b0;
        end else begin
          source_u1_q[e] <= pivot_source;
          shift_u1_q[e]  <= ELEMENT_W'(e) == pivot_q;
          add_u1_q[e]    <= live_q[e] && ELEMENT_W'(e) != pivot_q;
        end
      end
    end
  end

  // A nonzero coefficient at the top of a component would leave its share
  always_comb begin
    overflow_u1 = 1'b0;
    for (int unsigned e = 0; e < ELEMENTS; e++) begin
      for (int unsigned lane = 0; lane < CHUNK_LANES; lane++) begin
        for (int unsigned j = 0; j < ELEMENTS; j++) begin
          if (valid_u1_q && shift_u1_q[e] && instantiated_q[j]
              && limit_q[j] == span_t'({chunk_u1_q, LANE_IDX_W'(lane)}) + 1'b1
              && source_u1_q[e][lane] != '0) begin
            overflow_u1 = 1'b1;
          end
        end
      end
    end
  end

  // Chosen element: smallest weighted degree, lower index on ties
  always_comb begin
    chosen = '0;
    for (int e = ELEMENTS - 1; e >= 0; e--) begin
      if (beats_all(e, instantiated_q)) chosen = ELEMENT_W'(e);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == INTERP_CHOOSE) begin
      chosen_q <= chosen;
    end
  end

  assign interp_ctrl_result = '{
          chosen: chosen_q,
          weighted_degree: wdeg_q,
          offset: offset_q,
          length: length_q,
          pivots: pivots_q
      };

  // Factorizer read port, data one cycle later
  always_ff @(posedge clk) begin
    if (fact_interp_rd_en) begin
      interp_fact_rd_data <= port_data;
    end
  end

endmodule
