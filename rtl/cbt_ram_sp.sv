// Single-port RAM with one even-parity bit per word. A write takes priority,
// and a read asked for in the same cycle is dropped, so read_data is
// undefined after such a cycle and parity_error stays low.
// Arrays over 4,096 bits map to the PDK's SRAM macros under CBT_SRAM_MACROS.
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
    output logic              parity_error,
    input  logic              clear
);

  // Parity in the MSB; tests flip bits here by hierarchical name
  logic [WIDTH:0] mem          [DEPTH];

  logic           read_valid_q;
  logic [WIDTH:0] read_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (clear) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_enable && !write_enable;
    end
  end

`ifdef CBT_SRAM_MACROS
  localparam bit SRAM = (WIDTH + 1) * DEPTH > 4096;
`else
  localparam bit SRAM = 1'b0;
`endif

  if (SRAM) begin : g_sram
    // Width slices of one macro shape, parity bit included. The macro's own
    // output register stands in for read_word_q and holds while ce_in is low.
    localparam int unsigned SLICE_W = (DEPTH <= 256) ? 34 : 8;
    localparam int unsigned SLICES = (WIDTH + SLICE_W) / SLICE_W;
    localparam int unsigned SRAM_W = SLICES * SLICE_W;

    logic [SRAM_W-1:0] sram_write_word;
    logic [SRAM_W-1:0] sram_read_word;

    assign sram_write_word = SRAM_W'({^write_data, write_data});

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      if (DEPTH <= 256) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (read_enable || write_enable),
            .we_in  (write_enable),
            .addr_in(8'(address)),
            .wd_in  (sram_write_word[slice*SLICE_W+:SLICE_W]),
            .rd_out (sram_read_word[slice*SLICE_W+:SLICE_W])
        );
      end else if (DEPTH <= 512) begin : g_512x8
        fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (read_enable || write_enable),
            .we_in  (write_enable),
            .addr_in(9'(address)),
            .wd_in  (sram_write_word[slice*SLICE_W+:SLICE_W]),
            .rd_out (sram_read_word[slice*SLICE_W+:SLICE_W])
        );
      end else begin : g_no_shape
        $error("cbt_ram_sp: no SRAM macro for %0d words", DEPTH);
      end
    end

    assign read_word_q = sram_read_word[WIDTH:0];
  end else begin : g_flops
    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem[address] <= {^write_data, write_data};
      end else if (read_enable) begin
        read_word_q <= mem[address];
      end
    end
  end

  assign read_data    = read_word_q[WIDTH-1:0];
  assign parity_error = read_valid_q && (^read_word_q);

endmodule
