// Single-port RAM with one even-parity bit per word. A write takes priority,
// and a read asked for in the same cycle is dropped, so read_data is
// undefined after such a cycle and parity_error stays low.
// Arrays over 4,096 bits map to the PDK's SRAM macros at layout.
module cbt_ram_sp #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              read_enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data,
    output logic              parity_error
);

  // Parity in the MSB; tests flip bits here by hierarchical name
  logic [WIDTH:0] mem          [DEPTH];

  logic           read_valid_q;
  logic [WIDTH:0] read_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_enable && !write_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem[address] <= {^write_data, write_data};
    end else if (read_enable) begin
      read_word_q <= mem[address];
    end
  end

  assign read_data    = read_word_q[WIDTH-1:0];
  assign parity_error = read_valid_q && (^read_word_q);

endmodule
