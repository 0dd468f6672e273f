// Checks for cbt_fifo

module cbt_fifo_sva #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic               clear
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_next;

  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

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

  // Known control
  a_control_known :
  assert property (!$isunknown({in_valid, in_ready, out_valid, out_ready, count}));

  // Handshakes
  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));

  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // Occupancy. At a depth of 2^n - 1 the bound is the counter's whole range.
  /* verilator lint_off CMPCONST */
  a_count_range :
  assert property (count <= FULL_COUNT);
  /* verilator lint_on CMPCONST */

  a_out_valid_count :
  assert property (out_valid == (count != '0));

  a_no_overflow :
  assert property (push && (count == FULL_COUNT) |-> pop);

  a_count_step :
  assert property (1'b1 |=> count == $past(count_next));

  a_clear_empty :
  assert property (disable iff (!rst_n) clear |=> count == '0 && !out_valid);

  c_full_push_pop :
  cover property (push && pop && (count == FULL_COUNT));

endmodule

bind cbt_fifo cbt_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cbt_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .clear    (clear)
);
