// Assertions for cbt_mult_limit
module cbt_mult_limit_sva
  import cbt_pkg::*;
  import cbt_soft_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   start,
    input logic        [    POS_W-1:0]            k,
    input logic        [   LIST_W-1:0]            list_size,
    input logic        [   LIST_W-1:0]            floor_level,
    input logic                                   busy,
    input logic                                   done,
    input logic        [          2:0]            state,
    input logic        [    POS_W-1:0]            k_q,
    input logic        [    POS_W-1:0]            k_minus_q,
    input logic        [   LIST_W-1:0]            above_max_q,
    input logic        [   LIST_W-1:0]            below_max_q,
    input logic        [   LIST_MAX:0][POS_W+3:0] k_sum_q,
    input logic        [ LIST_MAX-1:0][POS_W+1:0] threshold_q,
    input logic signed [2**LIST_W-1:0][POS_W+4:0] room_q,
    input logic        [   CONS_W-1:0]            acc_q,
    input logic        [   CONS_W-1:0]            try_value,
    input logic        [   LIST_W-1:0]            above,
    input logic        [   LIST_W-1:0]            below,
    input logic        [   LIST_W-1:0]            above_q,
    input logic        [   LIST_W-1:0]            elements_q,
    input logic        [     CONS_W:0]            try_plus_q,
    input logic        [   CONS_W+3:0]            product,
    input logic        [   CONS_W+3:0]            product_q,
    input logic signed [    POS_W+4:0]            room_sel_q,
    input logic                                   clear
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

  localparam int unsigned ROOM_W = POS_W + 5;

  // States idle, prep, table, count, product and test are 0 to 5
  logic searching;

  assign searching = state >= 3'd3 && state <= 3'd5;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // Handshake and state
  a_limit_state :
  assert property (state <= 3'd5);

  a_limit_start :
  assert property (start |-> !busy);

  // Idle after a clear
  a_limit_clear_quiet :
  assert property (disable iff (!rst_n) clear |=> !busy && !done);

  // The search works on the floor and command it was started with
  a_limit_inputs :
  assert property (busy || done |-> k_q == k && below_max_q == floor_level &&
                   above_max_q == list_size - floor_level);

  // Tables of the search
  a_limit_sums :
  assert property (state >= 3'd2 |-> k_minus_q == k_q - 1'b1 &&
                   32'(k_sum_q[0]) == 0 && 32'(k_sum_q[1]) == 32'(k_q) &&
                   32'(k_sum_q[2]) == 3 * 32'(k_q) && 32'(k_sum_q[3]) == 6 * 32'(k_q) &&
                   32'(k_sum_q[4]) == 10 * 32'(k_q));

  a_limit_tables :
  assert property (searching |-> 32'(threshold_q[0]) == 32'(k_minus_q) &&
                   32'(threshold_q[1]) == 2 * 32'(k_minus_q) &&
                   32'(threshold_q[2]) == 3 * 32'(k_minus_q) &&
                   32'(threshold_q[3]) == 4 * 32'(k_minus_q) &&
                   room_q[0] == ROOM_W'(POLY_COEFFS) &&
                   room_q[1] == ROOM_W'(POLY_COEFFS - 32'(k_q)) &&
                   room_q[2] == ROOM_W'(POLY_COEFFS - 3 * 32'(k_q)) &&
                   room_q[3] == ROOM_W'(POLY_COEFFS - 6 * 32'(k_q)) &&
                   room_q[4] == ROOM_W'(POLY_COEFFS - 10 * 32'(k_q)));

  // The count and product stages see the trial value of the current bit
  a_limit_count :
  assert property (state >= 3'd4 |-> above_q == above && elements_q == below + above + 1'b1 &&
                   try_plus_q == (CONS_W + 1)'(try_value) + 1'b1);

  a_limit_product :
  assert property (state == 3'd5 |-> product_q == product && room_sel_q == room_q[above_q]);

  // Every value the search keeps fits the memory, so the limit it gives does
  a_limit_fits :
  assert property (searching || done |-> capacity_need(
      32'(k_q), 32'(above_max_q) + 32'(below_max_q), 32'(below_max_q), 32'(acc_q)
  ) <= POLY_COEFFS);

endmodule

bind cbt_mult_limit cbt_mult_limit_sva u_cbt_mult_limit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .k(k),
    .list_size(list_size),
    .floor_level(floor_level),
    .busy(busy),
    .done(done),
    .state(state_q),
    .k_q(k_q),
    .k_minus_q(k_minus_q),
    .above_max_q(above_max_q),
    .below_max_q(below_max_q),
    .k_sum_q(k_sum_q),
    .threshold_q(threshold_q),
    .room_q(room_q),
    .acc_q(acc_q),
    .try_value(try_value),
    .above(above),
    .below(below),
    .above_q(above_q),
    .elements_q(elements_q),
    .try_plus_q(try_plus_q),
    .product(product),
    .product_q(product_q),
    .room_sel_q(room_sel_q),
    .clear(clear)
);
