// Root search of P(0, z) for the factorizer. We evaluate the polynomial of
// z-degree up to four at ROOT_LANES consecutive values per cycle by a Horner
// pipeline of one multiply-add per stage, starting at the block of the lower
// bound and ascending. The search stops once it holds the smallest root at or
// above the bound and knows whether a second one exists. A polynomial of
// degree one has at most one root, so it enters stage 0 as c1 z + c0 and its
// result is taken there, three cycles earlier.
module cbt_factor_roots
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    factor_roots_start,
    input  z_coeffs_t               factor_roots_coeffs,
    input  logic      [BOUND_W-1:0] factor_roots_bound,
    input  gf_red_t                 factor_roots_red,
    output logic                    roots_factor_busy,
    output logic                    roots_factor_first_valid,
    output gf_t                     roots_factor_first,
    output logic                    roots_factor_second_valid,
    input  logic                    clear
);

  localparam int unsigned HORNER_STAGES = COMPONENTS - 2;
  localparam logic [ROOT_BLOCK_W-1:0] LAST_BLOCK = '1;

  z_coeffs_t                                                 coeffs_q;
  gf_red_t                                                   red_q;
  logic      [     BOUND_W-1:0]                              bound_q;
  logic      [ROOT_BLOCK_W-1:0]                              block_q;
  logic                                                      issue_q;
  logic                                                      want_two_q;
  logic      [             1:0]                              found_q;

  logic      [ HORNER_STAGES:0]                              stage_valid_q;
  logic      [ HORNER_STAGES:0][ROOT_BLOCK_W-1:0]            stage_block_q;
  logic      [ HORNER_STAGES:0][  ROOT_LANES-1:0][SYM_W-1:0] stage_acc_q;

  logic      [  ROOT_LANES-1:0]                              zero_lanes;
  logic      [  ROOT_LANES-1:0]                              live_lanes;
  logic      [  ROOT_LANES-1:0]                              later_lanes;
  logic                                                      lane_hit;
  logic                                                      tap_valid;
  logic      [ROOT_BLOCK_W-1:0]                              tap_block;
  logic      [  ROOT_LANES-1:0][       SYM_W-1:0]            tap_acc;
  gf_t                                                       entry_top;
  gf_t                                                       entry_next;
  logic                                                      lane_second;
  logic      [ ROOT_LANE_W-1:0]                              lane_first;
  logic                                                      enough;
  logic                                                      start_empty;
  logic      [ COMPONENT_W-1:0]                              start_degree;

  // Degree of the polynomial at the start
  always_comb begin
    start_degree = '0;
    for (int unsigned s = 1; s < COMPONENTS; s++) begin
      if (factor_roots_coeffs[s] != '0) begin
        start_degree = COMPONENT_W'(s);
      end
    end
  end

  assign start_empty = (start_degree == '0) || factor_roots_bound[SYM_W];

  // Issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else if (clear) begin
      issue_q <= 1'b0;
    end else if (factor_roots_start) begin
      issue_q <= !start_empty;
    end else if (issue_q && (block_q == LAST_BLOCK || enough)) begin
      issue_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (factor_roots_start) begin
      coeffs_q   <= factor_roots_coeffs;
      red_q      <= factor_roots_red;
      bound_q    <= factor_roots_bound;
      block_q    <= factor_roots_bound[SYM_W-1:ROOT_LANE_W];
      want_two_q <= start_degree > COMPONENT_W'(1);
    end else if (issue_q) begin
      block_q <= block_q + 1'b1;
    end
  end

  // Horner stages, the top coefficient enters at stage 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (clear) begin
      stage_valid_q <= '0;
    end else begin
      // A new search drops the blocks still in flight from the last one
      stage_valid_q <= factor_roots_start ? '0 :
          {stage_valid_q[HORNER_STAGES-1:0], issue_q && !enough};
    end
  end

  assign entry_top  = want_two_q ? coeffs_q[COMPONENTS-1] : coeffs_q[1];
  assign entry_next = want_two_q ? coeffs_q[COMPONENTS-2] : coeffs_q[0];

  always_ff @(posedge clk) begin
    if (issue_q) begin
      stage_block_q[0] <= block_q;
      for (int unsigned lane = 0; lane < ROOT_LANES; lane++) begin
        stage_acc_q[0][lane] <=
            cbt_gf_pkg::gf_mul_f(entry_top, {block_q, ROOT_LANE_W'(lane)}, red_q) ^ entry_next;
      end
    end
  end

  for (genvar stage = 1; stage <= HORNER_STAGES; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (stage_valid_q[stage-1]) begin
        stage_block_q[stage] <= stage_block_q[stage-1];
        for (int unsigned lane = 0; lane < ROOT_LANES; lane++) begin
          stage_acc_q[stage][lane] <= cbt_gf_pkg::gf_mul_f(
              stage_acc_q[stage-1][lane], {stage_block_q[stage-1], ROOT_LANE_W'(lane)}, red_q) ^
              coeffs_q[HORNER_STAGES-stage];
        end
      end
    end
  end

  // Zero lanes at or above the bound, lowest two first
  assign tap_valid = want_two_q ? stage_valid_q[HORNER_STAGES] : stage_valid_q[0];
  assign tap_block = want_two_q ? stage_block_q[HORNER_STAGES] : stage_block_q[0];
  assign tap_acc   = want_two_q ? stage_acc_q[HORNER_STAGES] : stage_acc_q[0];

  always_comb begin
    for (int unsigned lane = 0; lane < ROOT_LANES; lane++) begin
      zero_lanes[lane] = (tap_acc[lane] == '0) && ({1'b0, tap_block, ROOT_LANE_W'(lane)} >= bound_q);
    end
    live_lanes = tap_valid ? zero_lanes : '0;
    lane_hit   = live_lanes != '0;
    lane_first = '0;
    for (int lane = ROOT_LANES - 1; lane >= 0; lane--) begin
      if (live_lanes[lane]) begin
        lane_first = ROOT_LANE_W'(lane);
      end
    end
    later_lanes = live_lanes & ~(ROOT_LANES'(1) << lane_first);
    lane_second = later_lanes != '0;
  end

  assign enough = (found_q == 2'd2) || (found_q == 2'd1 && !want_two_q);

  // Results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= '0;
    end else if (clear) begin
      found_q <= '0;
    end else if (factor_roots_start) begin
      found_q <= '0;
    end else if (lane_hit && !enough) begin
      if (found_q == 2'd0 && lane_second) begin
        found_q <= 2'd2;
      end else begin
        found_q <= found_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_hit && found_q == 2'd0) begin
      roots_factor_first <= {tap_block, lane_first};
    end
  end

  assign roots_factor_busy = !enough
      && (issue_q || (want_two_q ? stage_valid_q != '0 : stage_valid_q[0]));
  assign roots_factor_first_valid = found_q != 2'd0;
  assign roots_factor_second_valid = found_q == 2'd2;

endmodule
