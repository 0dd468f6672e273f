// Checks for cbt_reg_slice

module cbt_reg_slice_sva #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Known control
  a_control_known :
  assert property (!$isunknown({in_valid, in_ready, out_valid, out_ready}));

  // Handshakes
  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));

  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // A stalled input means both entries are full
  a_stall_full :
  assert property (!in_ready |-> out_valid);

  // Ready falls only after a stalled output
  a_ready_drop :
  assert property (in_ready && !(out_valid && !out_ready) |=> in_ready);

  c_skid_used :
  cover property (!in_ready ##1 in_ready);

endmodule

bind cbt_reg_slice cbt_reg_slice_sva #(
    .WIDTH(WIDTH)
) u_cbt_reg_slice_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
