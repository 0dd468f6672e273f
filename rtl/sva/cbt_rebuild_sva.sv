// Assertions for cbt_rebuild

// The power tables fill from entry 1 to the last
module cbt_rebuild_sva
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
#(
    parameter int unsigned STEP_CNT_W = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  table_fill,
    input logic [STEP_CNT_W-1:0] count_q,
    input logic                  result_valid,
    input logic                  erase_en,
    input logic [     POS_W-1:0] distance,
    input logic [     POS_W-1:0] informative
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_table_entry_range :
  assert property (table_fill |-> count_q != '0 && 32'(count_q) < LOCATOR_TERMS);

  // Erased positions only take differences away from the count rule A sees
  a_informative_within :
  assert property (result_valid |-> informative <= distance);

  a_informative_without_erasures :
  assert property (result_valid && !erase_en |-> informative == distance);

endmodule

bind cbt_rebuild cbt_rebuild_sva #(
    .STEP_CNT_W(STEP_CNT_W)
) u_cbt_rebuild_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .table_fill  (state_q == REBUILD_TABLE),
    .count_q     (count_q),
    .result_valid(rebuild_select_valid),
    .erase_en    (select_rebuild_erase_en),
    .distance    (rebuild_select_result.distance),
    .informative (rebuild_select_result.informative)
);
