// Synchronous flop FIFO with first-word-fall-through output. A clear empties
// it in one cycle and drops a push of that cycle. When it is full
// a push is still taken in a cycle that also pops, so in_ready depends on
// out_ready; put a register slice in front where that path is too long.
module cbt_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count,
    input  logic               clear
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign out_valid = (count_q != '0);
  assign in_ready  = (count_q != FULL_COUNT) || out_ready;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  // The read pointer wraps at DEPTH - 1, so the spare codes of a depth that
  // is not a power of two never occur. We still give them a value, so that
  // synthesis does not read past the array.
  if (DEPTH == (1 << PTR_W)) begin : g_read_full
    assign out_data = entry_q[read_ptr_q];
  end else begin : g_read_short
    assign out_data = (read_ptr_q <= LAST_PTR) ? entry_q[read_ptr_q] : '0;
  end
  assign count = count_q;

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear) begin
      {write_ptr_q, read_ptr_q, count_q} <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= in_data;
    end
  end

endmodule
