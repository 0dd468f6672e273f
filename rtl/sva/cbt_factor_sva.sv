// Assertions for cbt_factor
module cbt_factor_sva
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic           [ROW_COUNT_W-1:0]                  parity_errors,
    input logic           [ COMPONENTS-1:0]                  ram_parity_error,
    input logic                                              ctrl_factor_valid,
    input logic                                              ctrl_factor_ready,
    input factor_cmd_t                                       ctrl_factor_cmd,
    input logic                                              factor_select_valid,
    input logic                                              factor_select_ready,
    input factor_series_t                                    factor_select_series,
    input logic           [       NK_W-1:0]                  cmd_nk,
    input logic           [     LIST_W-1:0]                  cmd_top_component,
    input logic           [    LEVEL_W-1:0]                  level_q,
    input logic           [    STRIP_W-1:0]                  strip_q,
    input logic           [   COLUMN_W-1:0]                  shift_column_q,
    input logic           [   COLUMN_W-1:0]                  window_q,
    input logic           [   COLUMN_W-1:0]                  strip_run_q,
    input logic                                              pass_end,
    input logic                                              load_write,
    input logic           [COMPONENT_W-1:0]                  component_q,
    input logic                                              shift_start,
    input logic                                              shift_issue_q,
    input logic                                              search_start,
    input logic                                              search_busy,
    input logic           [ COMPONENTS-1:0]                  ram_read_enable,
    input logic           [ COMPONENTS-1:0]                  ram_write_enable,
    input logic           [ COMPONENTS-1:0][NODE_ADDR_W-1:0] ram_read_address,
    input logic           [ COMPONENTS-1:0][NODE_ADDR_W-1:0] ram_write_address,
    input logic                                              clear
);

  // A clear takes effect at the end of its cycle, so the properties stand
  // down in the clear cycle and the one after it, which covers any attempt
  // that samples the clear cycle
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear || clear_q);

  // Reset and clear
  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |=> ctrl_factor_ready && !factor_select_valid);

  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> ctrl_factor_ready && !factor_select_valid);

  // Handshakes
  a_cmd_stable :
  assert property (ctrl_factor_valid && !ctrl_factor_ready |=> ctrl_factor_valid && $stable(
      ctrl_factor_cmd
  ));

  a_series_stable :
  assert property (factor_select_valid && !factor_select_ready |=> factor_select_valid && $stable(
      factor_select_series
  ));

  // A root of multiplicity r strips at most r powers of u, and r never
  // exceeds the z-degree, so the window argument holds
  a_strip_bounded :
  assert property (pass_end |-> strip_run_q <= COLUMN_W'(cmd_top_component));

  // Never more series than the z-degree
  a_series_count :
  assert property (factor_select_valid && !factor_select_series.done |->
                   factor_select_series.count < cmd_top_component);

  a_end_count :
  assert property (factor_select_valid && factor_select_series.done |->
                   factor_select_series.count <= cmd_top_component);

  // Shifts run above the leaves, and series leave from a leaf
  a_shift_above_leaf :
  assert property (shift_issue_q |-> level_q < cmd_nk);

  a_child_level_range :
  assert property (pass_end |-> 32'(level_q) + 1 < LEVELS);

  a_load_component_range :
  assert property (load_write |-> 32'(component_q) < COMPONENTS);

  a_series_at_leaf :
  assert property (factor_select_valid && !factor_select_series.done |-> level_q == cmd_nk);

  // A shift covers at least the columns that decide the child's strip
  a_window_wide :
  assert property (shift_start |=> window_q > COLUMN_W'(cmd_top_component));

  a_shift_single :
  assert property (shift_start |-> !shift_issue_q);

  a_search_idle :
  assert property (search_start |-> !search_busy);

  // Reads stay in the parent bank and never meet the child's writes
  for (genvar row = 0; row < COMPONENTS; row++) begin : g_row
    a_read_in_window :
    assert property (ram_read_enable[row] |-> ram_read_address[row] < NODE_ADDR_W'(NODE_DEPTH));

    // Row j of column c lies at c + strip - j of the parent bank, which is
    // the root bank at depth one
    a_read_address :
    assert property (ram_read_enable[row] |-> ram_read_address[row]
        == NODE_ADDR_W'(((level_q == LEVEL_W'(1)) ? 2 : 32'(level_q[0])) * WINDOW_MAX)
        + NODE_ADDR_W'(shift_column_q) + NODE_ADDR_W'(strip_q) - NODE_ADDR_W'(row));

    a_no_collision :
    assert property (ram_read_enable[row] && ram_write_enable[row] |->
                     ram_read_address[row] != ram_write_address[row]);
  end

  // Every node RAM with a bad read counts. The check also runs in the cycle
  // that a clear follows, which is the cycle of a restarting error.
  a_parity_count :
  assert property (disable iff (!rst_n) parity_errors == ROW_COUNT_W'($countones(
      ram_parity_error
  )));

endmodule

bind cbt_factor cbt_factor_sva u_cbt_factor_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .parity_errors       (parity_errors),
    .ram_parity_error    (ram_parity_error),
    .ctrl_factor_valid   (ctrl_factor_valid),
    .ctrl_factor_ready   (ctrl_factor_ready),
    .ctrl_factor_cmd     (ctrl_factor_cmd),
    .factor_select_valid (factor_select_valid),
    .factor_select_ready (factor_select_ready),
    .factor_select_series(factor_select_series),
    .cmd_nk              (cmd_q.nk),
    .cmd_top_component   (cmd_q.top_component),
    .level_q             (level_q),
    .strip_q             (strip_q),
    .shift_column_q      (shift_column_q),
    .window_q            (window_q),
    .strip_run_q         (strip_run_q),
    .pass_end            (pass_end),
    .load_write          (state_q == FACTOR_LOAD_WRITE),
    .component_q         (component_q),
    .shift_start         (shift_start),
    .shift_issue_q       (shift_issue_q),
    .search_start        (search_start),
    .search_busy         (search_busy),
    .ram_read_enable     (ram_read_enable),
    .ram_write_enable    (ram_write_enable),
    .ram_read_address    (ram_read_address),
    .ram_write_address   (ram_write_address),
    .clear               (clear)
);
