// Assertions for cbt_interp
module cbt_interp_sva
  import cbt_pkg::*;
  import cbt_interp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctrl_interp_valid,
    input logic                           ctrl_interp_ready,
    input interp_cmd_t                    ctrl_interp_cmd,
    input logic                           ctrl_interp_item_valid,
    input logic                           ctrl_interp_item_ready,
    input item_kind_e                     ctrl_interp_item_kind,
    input logic                           interp_ctrl_valid,
    input logic                           interp_ctrl_ready,
    input interp_result_t                 interp_ctrl_result,
    input logic                           fact_interp_rd_en,
    input logic                           idle,
    input logic                           done,
    input logic                           overflow_u1,
    input logic                           held_valid,
    input item_kind_e                     held_kind,
    input logic           [    POS_W-1:0] roots_left_q,
    input logic           [ ELEMENTS-1:0] live_q,
    input logic           [ELEMENT_W-1:0] pivot_q,
    input logic                           update_start,
    input logic                           inverse_valid,
    input logic                           invert_state,
    input logic                           clear
);

  // The spec's basis table: initial weighted degree and component degree
  function automatic int weight_of(input int j, input int code_k, input int m_r);
    return (j <= m_r) ? -j : code_k * (j - m_r) - j;
  endfunction

  function automatic int base_of(input int j, input int code_k, input int m_r);
    return (j <= m_r) ? 0 : code_k * (j - m_r);
  endfunction

  function automatic logic [ELEMENTS-1:0] plan_mask(input int code_k, input int m_r,
                                                    input int list_size, input int constraints);
    int lowest;
    logic [ELEMENTS-1:0] mask;
    lowest = 0;
    mask   = '0;
    for (int j = 0; j <= list_size; j++) begin
      if (weight_of(j, code_k, m_r) < lowest) lowest = weight_of(j, code_k, m_r);
    end
    for (int j = 0; j <= list_size; j++) begin
      if (weight_of(j, code_k, m_r) <= lowest + constraints) mask[j] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int plan_need(input int code_k, input int m_r, input int list_size,
                                   input int constraints);
    int need;
    logic [ELEMENTS-1:0] mask;
    mask = plan_mask(code_k, m_r, list_size, constraints);
    need = 0;
    for (int j = 0; j < int'(ELEMENTS); j++) begin
      if (mask[j]) need += base_of(j, code_k, m_r) + constraints + 1;
    end
    return need;
  endfunction

  int cmd_k;
  int cmd_m_r;
  int cmd_list_size;
  int cmd_constraints;

  assign cmd_k = int'(ctrl_interp_cmd.k);
  assign cmd_m_r = int'(ctrl_interp_cmd.m_r);
  assign cmd_list_size = int'(ctrl_interp_cmd.list_size);
  assign cmd_constraints = int'(ctrl_interp_cmd.constraints);

  // Instantiated elements above m_R, which need the roots of v
  logic [ELEMENTS-1:0] cmd_above;
  always_comb begin
    for (int j = 0; j < int'(ELEMENTS); j++) begin
      cmd_above[j] = ctrl_interp_cmd.instantiated[j] && j > cmd_m_r;
    end
  end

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
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> idle && !interp_ctrl_valid);

  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> idle && !interp_ctrl_valid);

  // Handshakes
  a_result_stable :
  assert property (interp_ctrl_valid && !interp_ctrl_ready |=> interp_ctrl_valid && $stable(
      interp_ctrl_result
  ));

  a_item_ready_busy :
  assert property (ctrl_interp_item_ready |-> !idle && !done);

  a_read_idle :
  assert property (fact_interp_rd_en |-> idle || done);

  // The command's plan is the spec's and fits the memories
  a_cmd_plan :
  assert property (ctrl_interp_valid && ctrl_interp_ready |->
      ctrl_interp_cmd.instantiated == plan_mask(
      cmd_k, cmd_m_r, cmd_list_size, cmd_constraints
  ));

  a_cmd_capacity :
  assert property (ctrl_interp_valid && ctrl_interp_ready |-> plan_need(
      cmd_k, cmd_m_r, cmd_list_size, cmd_constraints
  ) <= int'(COEFFS));

  // Roots of v, the constraints the spec issues and a field polynomial with x^0
  a_cmd_roots :
  assert property (ctrl_interp_valid && ctrl_interp_ready |->
      ctrl_interp_cmd.roots == (cmd_above != '0 ? ctrl_interp_cmd.k : '0));

  a_cmd_issued :
  assert property (ctrl_interp_valid && ctrl_interp_ready |->
      ctrl_interp_cmd.issued <= ctrl_interp_cmd.constraints);

  a_cmd_poly :
  assert property (ctrl_interp_valid && ctrl_interp_ready |-> ctrl_interp_cmd.poly[0]);

  // Roots come before every constraint
  a_root_order :
  assert property (held_valid && held_kind == ITEM_ROOT |-> roots_left_q != '0);

  a_constraint_order :
  assert property (held_valid && held_kind != ITEM_ROOT |-> roots_left_q == '0);

  a_item_kind :
  assert property (ctrl_interp_item_valid |-> ctrl_interp_item_kind != item_kind_e'(2'd3));

  // Pivot and inverter
  a_pivot_live :
  assert property (update_start |-> live_q[pivot_q]);

  a_inverse_expected :
  assert property (inverse_valid |-> invert_state);

  // No polynomial overflows its share of the 256 coefficients
  a_no_overflow :
  assert property (!overflow_u1);

endmodule

bind cbt_interp cbt_interp_sva u_cbt_interp_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_interp_valid     (ctrl_interp_valid),
    .ctrl_interp_ready     (ctrl_interp_ready),
    .ctrl_interp_cmd       (ctrl_interp_cmd),
    .ctrl_interp_item_valid(ctrl_interp_item_valid),
    .ctrl_interp_item_ready(ctrl_interp_item_ready),
    .ctrl_interp_item_kind (ctrl_interp_item.kind),
    .interp_ctrl_valid     (interp_ctrl_valid),
    .interp_ctrl_ready     (interp_ctrl_ready),
    .interp_ctrl_result    (interp_ctrl_result),
    .fact_interp_rd_en     (fact_interp_rd_en),
    .idle                  (state_q == INTERP_IDLE),
    .done                  (state_q == INTERP_DONE),
    .overflow_u1           (overflow_u1),
    .held_valid            (held_valid),
    .held_kind             (held_kind),
    .roots_left_q          (roots_left_q),
    .live_q                (live_q),
    .pivot_q               (pivot_q),
    .update_start          (state_q == INTERP_UPDATE && valid_u1_q && chunk_u1_q == '0),
    .inverse_valid         (inverse_valid),
    .invert_state          (state_q == INTERP_INVERT),
    .clear                 (clear)
);
