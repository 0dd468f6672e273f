// Assertions for cbt_mult_assign
module cbt_mult_assign_sva
  import cbt_pkg::*;
  import cbt_soft_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic           [           1:0]             parity_errors,
    input logic                                        list_bad,
    input logic                                        rel_bad,
    input logic                                        ctrl_assign_valid,
    input logic                                        ctrl_assign_ready,
    input assign_cmd_t                                 ctrl_assign_cmd,
    input logic                                        list_read,
    input logic                                        rel_read,
    input logic                                        assign_ctrl_valid,
    input logic                                        assign_ctrl_ready,
    input assign_result_t                              assign_ctrl_result,
    input logic                                        assign_mult_valid,
    input logic                                        assign_mult_ready,
    input mult_row_t                                   assign_mult_row,
    input logic                                        live,
    input logic                                        head_stage,
    input logic           [     POS_W-1:0]             k,
    input logic           [    LIST_W-1:0]             list_size,
    input logic           [  BUDGET_W-1:0]             budget,
    input logic           [NEW_COST_W-1:0]             cost_q,
    input logic           [    COST_W-1:0]             pass_budget_q,
    input logic           [    MULT_W-1:0]             m_r_q,
    input logic           [  MULT_MAX+2:1][ POS_W-1:0] level_count_q,
    input logic                                        take_accept,
    input logic           [    MULT_W-1:0]             head_mult_q,
    input logic                                        queue_pop,
    input logic                                        queue_insert,
    input logic                                        queue_full,
    input logic                                        queue_head_valid,
    input logic                                        limit_start_q,
    input logic                                        limit_busy,
    input logic                                        queue_compared,
    input greedy_entry_t                               queue_entry,
    input logic                                        setup_stage,
    input logic                                        prepare_stage,
    input logic                                        take_stage,
    input logic                                        limit_chain_q,
    input logic                                        limit_done,
    input logic           [    LIST_W-1:0]             limit_floor_q,
    input logic           [ 2**LIST_W-1:0]             limit_valid_q,
    input logic           [ 2**LIST_W-1:0][CONS_W-1:0] limit_q,
    input logic           [    LIST_W-1:0]             floor_q,
    input logic           [    LIST_W-1:0]             floor_up_q,
    input logic           [ UNIFORM_W-1:0]             uniform_q,
    input logic           [ UNIFORM_W-1:0]             uniform_step_q,
    input logic           [ UNIFORM_W-1:0]             uniform_next_q,
    input logic                                        fit_same_valid_q,
    input logic                                        fit_same_q,
    input logic                                        fit_raise_valid_q,
    input logic                                        fit_raise_q,
    input logic           [ UNIFORM_W-1:0]             constraints_same,
    input logic           [ UNIFORM_W-1:0]             constraints_raise,
    input logic                                        clear
);

  // Coefficients the interpolation basis needs, from the spec's basis table
  function automatic int unsigned capacity_need(
      input int unsigned r_size, input int unsigned z_degree, input int unsigned floor_mult,
      input int unsigned constraints);
    int weight[LIST_MAX+1];
    int base[LIST_MAX+1];
    int lowest;
    int unsigned need;
    lowest = 0;
    for (int j = 0; j <= int'(z_degree); j++) begin
      if (j <= int'(floor_mult)) begin
        weight[j] = -j;
        base[j]   = 0;
      end else begin
        weight[j] = int'(r_size) * (j - int'(floor_mult)) - j;
        base[j]   = int'(r_size) * (j - int'(floor_mult));
      end
      if (j == 0 || weight[j] < lowest) lowest = weight[j];
    end
    need = 0;
    for (int j = 0; j <= int'(z_degree); j++) begin
      if (weight[j] <= lowest + int'(constraints)) begin
        need += base[j] + constraints + 1;
      end
    end
    return need;
  endfunction

  function automatic int unsigned uniform_part(input int unsigned r_size,
                                               input int unsigned floor_mult);
    return r_size * floor_mult * (floor_mult + 1) / 2;
  endfunction

  int unsigned k_value;
  int unsigned list_value;
  int unsigned m_r_value;
  int unsigned constraints_value;
  int unsigned result_constraints;

  assign k_value = 32'(k);
  assign list_value = 32'(list_size);
  assign m_r_value = 32'(m_r_q);
  assign constraints_value = 32'(cost_q) - uniform_part(k_value, m_r_value);
  assign result_constraints = 32'(assign_ctrl_result.cost) - uniform_part(
      k_value, 32'(assign_ctrl_result.m_r)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // Handshakes
  a_cmd_stable :
  assert property (ctrl_assign_valid && !ctrl_assign_ready |=> ctrl_assign_valid && $stable(
      ctrl_assign_cmd
  ));

  // A result or row that waits in a clear cycle is withdrawn by the clear.
  // The engine's clear is a flop that falls at that very edge, where disable
  // iff no longer sees it, so the antecedent leaves the clear cycle out.
  a_result_stable :
  assert property (assign_ctrl_valid && !assign_ctrl_ready && !clear |=> assign_ctrl_valid && $stable(
      assign_ctrl_result
  ));

  a_row_stable :
  assert property (assign_mult_valid && !assign_mult_ready && !clear |=> assign_mult_valid && $stable(
      assign_mult_row
  ));

  // Idle after a clear
  a_clear_quiet :
  assert property (disable iff (!rst_n) clear |=> ctrl_assign_ready && !assign_ctrl_valid
                   && !assign_mult_valid && !list_read && !rel_read && !limit_start_q && !limit_busy);

  // Pass budget C_L = min(B, (k - 1)(L + 1)(L + 2)/2 - 1), or B when k = 1
  int unsigned budget_bound;
  int unsigned budget_value;

  assign budget_bound = (k_value - 1) * (list_value + 1) * (list_value + 2) / 2 - 1;
  assign budget_value = (k_value == 1 || 32'(budget) <= budget_bound) ? 32'(budget) : budget_bound;

  a_budget_value :
  assert property (live |-> 32'(pass_budget_q) == budget_value);

  a_result_budget :
  assert property (assign_ctrl_valid |-> assign_ctrl_result.cost <= assign_ctrl_result.pass_budget);

  // Budget and capacity hold after every step of the pass
  a_cost_in_budget :
  assert property (live |-> cost_q <= NEW_COST_W'(pass_budget_q));

  a_constraints_in_capacity :
  assert property (live |-> capacity_need(
      k_value, list_value, m_r_value, constraints_value
  ) <= POLY_COEFFS);

  a_result_constraints :
  assert property (assign_ctrl_valid |-> 32'(assign_ctrl_result.constraints) == result_constraints);

  // No multiplicity reaches 64
  a_take_below_max :
  assert property (take_accept |-> head_mult_q < MULT_W'(MULT_MAX));

  // The R staircase never rises, and m_R is the level that holds all of R
  for (genvar level = 1; level <= MULT_MAX + 1; level++) begin : g_level
    a_staircase :
    assert property (live |-> level_count_q[level+1] <= level_count_q[level]);
  end

  a_m_r_floor :
  assert property (live && m_r_q != '0 |-> level_count_q[m_r_q] == k);

  a_m_r_top :
  assert property (live |-> level_count_q[m_r_q+1'b1] < k);

  // Queue
  a_queue_room :
  assert property (queue_insert && !queue_pop |-> !queue_full);

  a_queue_head :
  assert property (head_stage |-> queue_head_valid);

  // An insert on the registered compare finds the queue and the entry as
  // they were compared one cycle before
  a_queue_compared :
  assert property (queue_compared |-> $past(
      !queue_pop && !queue_insert && !clear
  ) && $stable(
      queue_entry
  ));

  a_limit_start_idle :
  assert property (limit_start_q |-> !limit_busy);

  // Capacity limits of the pass. The chain runs upward from its first floor
  // to L, on the command of its pass, and every limit it stores fits.
  a_limit_chain :
  assert property (limit_busy || limit_done || limit_start_q |-> limit_chain_q &&
                   limit_floor_q <= list_size && !limit_valid_q[limit_floor_q]);

  a_limit_order :
  assert property (limit_chain_q |-> (limit_valid_q >> limit_floor_q) == '0);

  a_limit_cmd :
  assert property (limit_chain_q |-> k != '0 && list_size != '0 && list_size <= LIST_W'(LIST_MAX));

  a_limit_quiet :
  assert property (setup_stage |-> !(limit_chain_q || limit_busy || limit_done || limit_start_q));

  for (genvar f = 0; f <= LIST_MAX; f++) begin : g_floor
    a_stored_limit :
    assert property (live && limit_valid_q[f] |-> f <= int'(list_value) && capacity_need(
        k_value, list_value, f, 32'(limit_q[f])
    ) <= POLY_COEFFS);
  end

  a_limit_valid_range :
  assert property (live |-> limit_valid_q[2**LIST_W-1:LIST_MAX+1] == '0);

  // Floors and the uniform part follow m_R
  int unsigned floor_value;
  int unsigned floor_up_value;

  assign floor_value = m_r_value < list_value ? m_r_value : list_value;
  assign floor_up_value = m_r_value + 1 < list_value ? m_r_value + 1 : list_value;

  a_floor :
  assert property (live |-> 32'(floor_q) == floor_value && 32'(floor_up_q) == floor_up_value);

  a_uniform :
  assert property (live |-> 32'(uniform_q) == uniform_part(
      k_value, m_r_value
  ) && 32'(uniform_step_q) == k_value * (m_r_value + 1) && uniform_part(
      k_value, m_r_value
  ) <= 32'(cost_q));

  a_uniform_next :
  assert property (prepare_stage || take_stage |-> uniform_next_q == uniform_q + uniform_step_q);

  // Once a step is taken, the constraints stay within the limit of the floor
  a_constraints_in_limit :
  assert property (live && constraints_value != 0 |-> limit_valid_q[floor_q] &&
                   constraints_value <= 32'(limit_q[floor_q]));

  // The take stage tests against the stored limits
  a_fit_same :
  assert property (take_stage && fit_same_valid_q |-> limit_valid_q[floor_q] &&
                   fit_same_q == (constraints_same <= UNIFORM_W'(limit_q[floor_q])));

  a_fit_raise :
  assert property (take_stage && fit_raise_valid_q |-> limit_valid_q[floor_up_q] &&
                   fit_raise_q == (constraints_raise <= UNIFORM_W'(limit_q[floor_up_q])));

  // One count per memory with a bad read, in the next cycle
  logic [1:0] parity_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_expected_q <= '0;
    end else begin
      parity_expected_q <= clear ? '0 : 2'(list_bad) + 2'(rel_bad);
    end
  end

  a_parity_count :
  assert property (disable iff (!rst_n) parity_errors == parity_expected_q);

endmodule

bind cbt_mult_assign cbt_mult_assign_sva u_cbt_mult_assign_sva (
    .clk(clk),
    .rst_n(rst_n),
    .parity_errors(parity_errors),
    .list_bad(list_bad),
    .rel_bad(rel_bad),
    .ctrl_assign_valid(ctrl_assign_valid),
    .ctrl_assign_ready(ctrl_assign_ready),
    .ctrl_assign_cmd(ctrl_assign_cmd),
    .list_read(assign_list_rd_en),
    .rel_read(assign_rel_rd_en),
    .assign_ctrl_valid(assign_ctrl_valid),
    .assign_ctrl_ready(assign_ctrl_ready),
    .assign_ctrl_result(assign_ctrl_result),
    .assign_mult_valid(assign_mult_valid),
    .assign_mult_ready(assign_mult_ready),
    .assign_mult_row(assign_mult_row),
    .live             (state_q != ASSIGN_IDLE && state_q != ASSIGN_BOUND
        && state_q != ASSIGN_BUDGET && state_q != ASSIGN_START),
    .head_stage(state_q == ASSIGN_HEAD),
    .k(cmd_q.k),
    .list_size(cmd_q.list_size),
    .budget(cmd_q.budget),
    .cost_q(cost_q),
    .pass_budget_q(pass_budget_q),
    .m_r_q(m_r_q),
    .level_count_q(level_count_q),
    .take_accept(take_accept),
    .head_mult_q(head_mult_q),
    .queue_pop(queue_pop),
    .queue_insert(queue_insert),
    .queue_full(queue_full),
    .queue_head_valid(queue_head_valid),
    .limit_start_q(limit_start_q),
    .limit_busy(limit_busy),
    .queue_compared(queue_compared),
    .queue_entry(queue_entry_q),
    .setup_stage(state_q == ASSIGN_BOUND || state_q == ASSIGN_BUDGET || state_q == ASSIGN_START),
    .prepare_stage(state_q == ASSIGN_PREPARE),
    .take_stage(state_q == ASSIGN_TAKE),
    .limit_chain_q(limit_chain_q),
    .limit_done(limit_done),
    .limit_floor_q(limit_floor_q),
    .limit_valid_q(limit_valid_q),
    .limit_q(limit_q),
    .floor_q(floor_q),
    .floor_up_q(floor_up_q),
    .uniform_q(uniform_q),
    .uniform_step_q(uniform_step_q),
    .uniform_next_q(uniform_next_q),
    .fit_same_valid_q(fit_same_valid_q),
    .fit_same_q(fit_same_q),
    .fit_raise_valid_q(fit_raise_valid_q),
    .fit_raise_q(fit_raise_q),
    .constraints_same(constraints_same),
    .constraints_raise(constraints_raise),
    .clear(clear)
);
