// Basis plan and multiplicity rows of one pass. The plan is formed from the
// assigner's result in one cycle. The rows then stream out of the assigner,
// a three-stage pipeline counts the interpolation items of each row, and only
// the rows with items are kept, in rank order, in the row RAM for the feeder.
// A pass is marked for reuse when it repeats the previous pass of the word.
module cbt_soft_rows
  import cbt_pkg::*;
  import cbt_soft_pkg::*;
  import cbt_soft_engine_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ctrl_rows_word,
    input  logic                        ctrl_rows_plan,
    input  logic                        ctrl_rows_active,
    input  logic                        ctrl_rows_pass_done,
    input  logic           [ POS_W-1:0] k,
    input  logic           [LIST_W-1:0] list_size,
    // The pass budget, the stop cause and the parity flag are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  assign_result_t              assign_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        assign_mult_valid,
    output logic                        assign_mult_ready,
    input  mult_row_t                   assign_mult_row,
    output engine_plan_t                rows_plan,
    output logic                        rows_reuse,
    output logic                        rows_ctrl_done,
    output logic           [   POS_W:0] rows_count,
    output logic           [CONS_W-1:0] rows_issued,
    input  logic                        feed_rows_rd_en,
    input  logic           [ POS_W-1:0] feed_rows_rd_addr,
    output feed_row_t                   rows_feed_rd_data,
    output logic                        rows_feed_rd_parity_error,
    input  logic                        clear
);

  localparam int unsigned COUNT_PART_W = 9;
  localparam int unsigned PLAN_W = 11;
  localparam int unsigned ISSUED_W = 11;

  // Plan and the previous pass
  engine_plan_t plan_q;
  engine_plan_t plan_d;
  logic reuse_q;
  logic prev_valid_q;
  logic [STEP_W-1:0] prev_steps_q;
  logic [COST_W-1:0] prev_cost_q;
  logic [LIST_MAX:0] prev_instantiated_q;

  // Row pipeline
  logic row_accept;
  logic row_a_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  mult_row_t row_a_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic row_b_valid_q;
  feed_row_t row_b_q;
  logic [CANDIDATES-1:0][COUNT_PART_W-1:0] row_part;
  logic [CANDIDATES-1:0][COUNT_PART_W-1:0] row_b_part_q;
  logic [ISSUED_W-1:0] row_b_total;
  logic rows_last_q;
  logic [POS_W:0] rows_count_q;
  logic [ISSUED_W-1:0] issued_q;
  logic compact_write;

  assign rows_plan = plan_q;
  assign rows_reuse = reuse_q;
  assign rows_count = rows_count_q;
  assign rows_issued = CONS_W'(issued_q);
  assign rows_ctrl_done = rows_last_q && !row_a_valid_q && !row_b_valid_q;
  assign assign_mult_ready = ctrl_rows_active;

  // Basis plan: element j is instantiated when j <= m_R and j + K >= min(L, m_R),
  // or when j > m_R and (k - 1)(j - m_R) <= K
  always_comb begin
    logic [PLAN_W-1:0] floor_level;
    logic [PLAN_W-1:0] step;
    logic [PLAN_W-1:0] above;
    floor_level = (PLAN_W'(assign_result.m_r) < PLAN_W'(list_size)) ?
        PLAN_W'(assign_result.m_r) : PLAN_W'(list_size);
    step = PLAN_W'(k) - 1'b1;
    plan_d = '0;
    for (int unsigned j = 0; j <= LIST_MAX; j++) begin
      above = '0;
      if (PLAN_W'(j) > PLAN_W'(assign_result.m_r)) begin
        case (PLAN_W'(j) - PLAN_W'(assign_result.m_r))
          PLAN_W'(1): above = step;
          PLAN_W'(2): above = step << 1;
          PLAN_W'(3): above = (step << 1) + step;
          default:    above = step << 2;
        endcase
      end
      if (PLAN_W'(j) <= PLAN_W'(list_size)) begin
        if (PLAN_W'(j) <= PLAN_W'(assign_result.m_r)) begin
          plan_d.instantiated[j] = PLAN_W'(j) + PLAN_W'(assign_result.constraints) >= floor_level;
        end else begin
          plan_d.instantiated[j] = above <= PLAN_W'(assign_result.constraints);
          if (above <= PLAN_W'(assign_result.constraints)) begin
            plan_d.roots = 1'b1;
          end
        end
        if (plan_d.instantiated[j]) begin
          plan_d.top = LIST_W'(j);
        end
      end
    end
  end

  // A pass equals the previous one when the greedy took as many steps and the
  // basis is the same: the greedy is one sequence that L only cuts short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (ctrl_rows_word) begin
      prev_valid_q <= 1'b0;
    end else if (ctrl_rows_pass_done) begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_rows_plan) begin
      plan_q <= plan_d;
      reuse_q <= prev_valid_q && assign_result.steps == prev_steps_q
          && assign_result.cost == prev_cost_q && plan_d.instantiated == prev_instantiated_q;
    end
    if (ctrl_rows_pass_done) begin
      prev_steps_q        <= assign_result.steps;
      prev_cost_q         <= assign_result.cost;
      prev_instantiated_q <= plan_q.instantiated;
    end
  end

  // Item count of each row
  assign row_accept = assign_mult_valid && assign_mult_ready;

  always_comb begin
    logic [MULT_W-1:0] m;
    logic [MULT_W-1:0] excess;
    logic [MULT_W-1:0] low;
    row_part = '0;
    m        = '0;
    excess   = '0;
    low      = '0;
    if (row_a_q.rank < k) begin
      m      = row_a_q.mult[0];
      excess = m - assign_result.m_r;
      for (int unsigned j = 0; j <= LIST_MAX; j++) begin
        low = (MULT_W'(j) > assign_result.m_r) ? MULT_W'(j) - assign_result.m_r : '0;
        if (plan_q.instantiated[j] && MULT_W'(j) < m && m > assign_result.m_r && excess > low) begin
          row_part[0] = row_part[0] + COUNT_PART_W'(excess - low);
        end
      end
    end else begin
      for (int unsigned c = 0; c < CANDIDATES; c++) begin
        m = row_a_q.mult[c];
        for (int unsigned s = 0; s <= LIST_MAX; s++) begin
          if (LIST_W'(s) <= plan_q.top && m > MULT_W'(s)) begin
            row_part[c] = row_part[c] + COUNT_PART_W'(m - MULT_W'(s));
          end
        end
      end
    end
  end

  assign row_b_total = ISSUED_W'(row_b_part_q[0]) + ISSUED_W'(row_b_part_q[1])
      + ISSUED_W'(row_b_part_q[2]) + ISSUED_W'(row_b_part_q[3]);
  assign compact_write = row_b_valid_q && row_b_total != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_a_valid_q <= 1'b0;
      row_b_valid_q <= 1'b0;
      rows_last_q   <= 1'b0;
    end else if (clear) begin
      row_a_valid_q <= 1'b0;
      row_b_valid_q <= 1'b0;
      rows_last_q   <= 1'b0;
    end else begin
      row_a_valid_q <= row_accept;
      row_b_valid_q <= row_a_valid_q;
      if (ctrl_rows_plan) begin
        rows_last_q <= 1'b0;
      end else if (row_accept && assign_mult_row.last) begin
        rows_last_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_accept) begin
      row_a_q <= assign_mult_row;
    end
    if (row_a_valid_q) begin
      row_b_q.rank <= row_a_q.rank;
      row_b_q.mult <= row_a_q.mult;
      row_b_part_q <= row_part;
    end
    if (ctrl_rows_plan) begin
      rows_count_q <= '0;
      issued_q     <= '0;
    end else if (compact_write) begin
      rows_count_q <= rows_count_q + 1'b1;
      issued_q     <= issued_q + row_b_total;
    end
  end

  // Rows with items, by order of arrival
  cbt_ram_1r1w #(
      .WIDTH($bits(feed_row_t)),
      .DEPTH(N_MAX + 1)
  ) u_row_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (compact_write),
      .write_address(rows_count_q[POS_W-1:0]),
      .write_data   (row_b_q),
      .read_enable  (feed_rows_rd_en),
      .read_address (feed_rows_rd_addr),
      .read_data    (rows_feed_rd_data),
      .parity_error (rows_feed_rd_parity_error),
      .clear        (clear)
  );

endmodule
