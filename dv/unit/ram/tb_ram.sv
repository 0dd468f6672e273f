// Testbench top for both RAM wrappers
module tb_ram #(
    parameter  int unsigned WIDTH  = 13,
    parameter  int unsigned DEPTH  = 40,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    // Single port
    input  logic              sp_read_enable,
    input  logic              sp_write_enable,
    input  logic [ADDR_W-1:0] sp_address,
    input  logic [ WIDTH-1:0] sp_write_data,
    output logic [ WIDTH-1:0] sp_read_data,
    output logic              sp_parity_error,
    // One read, one write
    input  logic              dp_write_enable,
    input  logic [ADDR_W-1:0] dp_write_address,
    input  logic [ WIDTH-1:0] dp_write_data,
    input  logic              dp_read_enable,
    input  logic [ADDR_W-1:0] dp_read_address,
    output logic [ WIDTH-1:0] dp_read_data,
    output logic              dp_parity_error
);

  cbt_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_sp (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (sp_read_enable),
      .write_enable(sp_write_enable),
      .address     (sp_address),
      .write_data  (sp_write_data),
      .read_data   (sp_read_data),
      .parity_error(sp_parity_error),
      .clear       (1'b0)
  );

  cbt_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1r1w (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (dp_write_enable),
      .write_address(dp_write_address),
      .write_data   (dp_write_data),
      .read_enable  (dp_read_enable),
      .read_address (dp_read_address),
      .read_data    (dp_read_data),
      .parity_error (dp_parity_error),
      .clear        (1'b0)
  );

endmodule
