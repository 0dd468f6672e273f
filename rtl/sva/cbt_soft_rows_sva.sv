// Assertions for cbt_soft_rows
module cbt_soft_rows_sva
  import cbt_pkg::*;
  import cbt_soft_pkg::*;
  import cbt_soft_engine_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ctrl_rows_plan,
    input logic                      ctrl_rows_active,
    input logic         [ POS_W-1:0] k,
    input logic         [LIST_W-1:0] list_size,
    input logic         [MULT_W-1:0] m_r,
    input logic                      assign_mult_valid,
    input logic                      assign_mult_ready,
    input engine_plan_t              rows_plan,
    input logic                      rows_ctrl_done,
    input logic                      compact_write,
    input logic         [ POS_W-1:0] compact_rank,
    input logic         [   POS_W:0] rows_count_q,
    input logic         [      10:0] issued_q,
    input logic                      feed_rows_rd_en,
    input logic         [ POS_W-1:0] feed_rows_rd_addr,
    input logic                      clear
);

  // Rank of the last kept row of the pass
  logic             kept_any_q;
  logic [POS_W-1:0] kept_rank_q;
  logic             clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_any_q <= 1'b0;
      clear_q    <= 1'b0;
    end else begin
      clear_q <= clear;
      if (clear || ctrl_rows_plan) begin
        kept_any_q <= 1'b0;
      end else if (compact_write) begin
        kept_any_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compact_write) begin
      kept_rank_q <= compact_rank;
    end
  end

  // A clear takes effect at the end of its cycle, so the properties stand
  // down in the clear cycle and the one after it, which covers any attempt
  // that samples the clear cycle
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear || clear_q);

  // Clear
  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> !rows_ctrl_done && !compact_write);

  // Rows are taken only in the rows phase
  a_rows_in_phase :
  assert property (assign_mult_valid && assign_mult_ready |-> ctrl_rows_active);

  // The plan stays inside the list size, and top is its highest element
  a_plan_top :
  assert property (ctrl_rows_active && rows_plan.instantiated != '0
                   |-> rows_plan.top <= list_size && rows_plan.instantiated[rows_plan.top]
                   && (rows_plan.instantiated >> (rows_plan.top + 1'b1)) == '0);

  a_plan_roots :
  assert property (ctrl_rows_active && rows_plan.roots |-> MULT_W'(rows_plan.top) > m_r && k != '0);

  // Kept rows are written in rank order, each with at least one item
  a_kept_order :
  assert property (compact_write && kept_any_q |-> compact_rank > kept_rank_q);

  a_kept_room :
  assert property (compact_write |-> rows_count_q <= (POS_W + 1)'(N_MAX));

  a_items_per_row :
  assert property (compact_write |=> issued_q >= 11'(rows_count_q));

  // The feeder reads only rows kept in this pass
  a_feed_in_range :
  assert property (feed_rows_rd_en |-> (POS_W + 1)'(feed_rows_rd_addr) < rows_count_q);

endmodule

bind cbt_soft_rows cbt_soft_rows_sva u_cbt_soft_rows_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_rows_plan   (ctrl_rows_plan),
    .ctrl_rows_active (ctrl_rows_active),
    .k                (k),
    .list_size        (list_size),
    .m_r              (assign_result.m_r),
    .assign_mult_valid(assign_mult_valid),
    .assign_mult_ready(assign_mult_ready),
    .rows_plan        (rows_plan),
    .rows_ctrl_done   (rows_ctrl_done),
    .compact_write    (compact_write),
    .compact_rank     (row_b_q.rank),
    .rows_count_q     (rows_count_q),
    .issued_q         (issued_q),
    .feed_rows_rd_en  (feed_rows_rd_en),
    .feed_rows_rd_addr(feed_rows_rd_addr),
    .clear            (clear)
);
