// Testbench top for the FIFO, the register slice and the reset synchronizer
module tb_fifo #(
    parameter  int unsigned WIDTH       = 16,
    parameter  int unsigned DEPTH       = 5,
    parameter  int unsigned SMALL_DEPTH = 2,
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned SMALL_W     = $clog2(SMALL_DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    // FIFO of DEPTH entries
    input  logic               fifo_in_valid,
    output logic               fifo_in_ready,
    input  logic [  WIDTH-1:0] fifo_in_data,
    output logic               fifo_out_valid,
    input  logic               fifo_out_ready,
    output logic [  WIDTH-1:0] fifo_out_data,
    output logic [COUNT_W-1:0] fifo_count,
    // FIFO of SMALL_DEPTH entries
    input  logic               small_in_valid,
    output logic               small_in_ready,
    input  logic [  WIDTH-1:0] small_in_data,
    output logic               small_out_valid,
    input  logic               small_out_ready,
    output logic [  WIDTH-1:0] small_out_data,
    output logic [SMALL_W-1:0] small_count,
    // Register slice
    input  logic               slice_in_valid,
    output logic               slice_in_ready,
    input  logic [  WIDTH-1:0] slice_in_data,
    output logic               slice_out_valid,
    input  logic               slice_out_ready,
    output logic [  WIDTH-1:0] slice_out_data,
    // Reset synchronizer
    output logic               sync_rst_n
);

  cbt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count),
      .clear    (1'b0)
  );

  cbt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(SMALL_DEPTH)
  ) u_fifo_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (small_in_valid),
      .in_ready (small_in_ready),
      .in_data  (small_in_data),
      .out_valid(small_out_valid),
      .out_ready(small_out_ready),
      .out_data (small_out_data),
      .count    (small_count),
      .clear    (1'b0)
  );

  cbt_reg_slice #(
      .WIDTH(WIDTH)
  ) u_reg_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid),
      .in_ready (slice_in_ready),
      .in_data  (slice_in_data),
      .out_valid(slice_out_valid),
      .out_ready(slice_out_ready),
      .out_data (slice_out_data)
  );

  cbt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(sync_rst_n)
  );

endmodule
