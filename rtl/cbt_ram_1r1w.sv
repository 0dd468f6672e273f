// RAM with one read and one write port on the same clock and one even-parity
// bit per word. A read of the address being written in the same cycle
// returns the old word.
// Arrays over 4,096 bits map to the PDK's SRAM macros at layout.
module cbt_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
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
      read_valid_q <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem[write_address] <= {^write_data, write_data};
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_word_q <= mem[read_address];
    end
  end

  assign read_data    = read_word_q[WIDTH-1:0];
  assign parity_error = read_valid_q && (^read_word_q);

endmodule
