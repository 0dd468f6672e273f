// Consumer window test of a sequence number that steps by at most one per
// cycle. We test the number and the two after it from its value two cycles
// back, then pick the result by the steps taken since, so the result for the
// number's current value is ready in the cycle it takes that value. After a
// reset or a restart the number did not get there by its steps, and the
// result is trusted again two cycles later.
module cbt_seq_window
  import cbt_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic [SEQ_W-1:0] seq,
    input  logic             seq_step,
    input  logic             seq_restart,
    input  logic [SEQ_W-1:0] cons_idx,
    input  logic [SEQ_W-1:0] outside_mask,
    output logic             window_trusted,
    output logic             window_open
);

  localparam int unsigned AHEAD = 3;

  logic [SEQ_W-1:0] distance_q;
  logic [AHEAD-1:0] in_window_q;
  logic [      1:0] step_q;
  logic [      1:0] trusted_q;

  // Distance, then the bits from RING_LOG2 up of it and of the two after it.
  // The offsets are added in the second stage, because CONS_IDX and the
  // number can arrive late in the cycle.
  always_ff @(posedge clk) begin
    distance_q <= seq - cons_idx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_window_q <= '0;
      step_q      <= '0;
      trusted_q   <= '0;
    end else begin
      for (int k = 0; k < AHEAD; k++) begin
        in_window_q[k] <= !(|((distance_q + $unsigned(k)) & outside_mask));
      end
      step_q    <= {step_q[0], seq_step};
      trusted_q <= seq_restart ? 2'b00 : {trusted_q[0], 1'b1};
    end
  end

  // Steps in the last two cycles
  always_comb begin
    case (step_q)
      2'b00:   window_open = in_window_q[0];
      2'b11:   window_open = in_window_q[2];
      default: window_open = in_window_q[1];
    endcase
  end

  assign window_trusted = trusted_q[1];

endmodule
