// Stand-in for cbt_ram_1r1w in lockstep miters, whose reads return a free word

// Replaced by a new free value every cycle (yosys cutpoint -blackbox)
(* blackbox *)
module cbt_free_word #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    output logic [WIDTH-1:0] word
);
endmodule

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
    output logic              parity_error,
    input  logic              clear
);

  logic           read_valid_q;
  logic [WIDTH:0] read_word_q;
  logic [WIDTH:0] free_word;

  // Ports as the miter compares them, addresses and data only while enabled
  (* keep *) logic [2 * ADDR_W + WIDTH + 2:0] port_view;

  cbt_free_word #(
      .WIDTH(WIDTH + 1)
  ) u_free (
      .clk (clk),
      .word(free_word)
  );

  assign port_view = {
    clear,
    write_enable,
    write_enable ? write_address : ADDR_W'(0),
    write_enable ? write_data : WIDTH'(0),
    read_enable,
    read_enable ? read_address : ADDR_W'(0)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (clear) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_word_q <= free_word;
    end
  end

  assign read_data    = read_word_q[WIDTH-1:0];
  assign parity_error = read_valid_q && (^read_word_q);

endmodule
