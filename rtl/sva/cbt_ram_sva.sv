// Checks for cbt_ram_sp and cbt_ram_1r1w. The single-port wrapper binds its
// one address to both address inputs and sets SINGLE_PORT, because there a
// write cycle drops the read.
module cbt_ram_sva #(
    parameter  int unsigned DEPTH       = 256,
    parameter  bit          SINGLE_PORT = 1'b0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_address,
    input logic              parity_error,
    input logic              clear
);

  logic read_taken;

  assign read_taken = read_enable && !(SINGLE_PORT && write_enable);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Known control
  a_enable_known :
  assert property (!$isunknown({read_enable, write_enable}));

  a_write_address_known :
  assert property (write_enable |-> !$isunknown(write_address));

  a_read_address_known :
  assert property (read_enable |-> !$isunknown(read_address));

  // Addresses inside the array
  a_write_address_range :
  assert property (write_enable |-> 32'(write_address) < DEPTH);

  a_read_address_range :
  assert property (read_enable |-> 32'(read_address) < DEPTH);

  // Parity errors only on read data. An X here means a read of a word that
  // was never written.
  a_parity_known :
  assert property (!$isunknown(parity_error));

  a_parity_after_read :
  assert property (!read_taken || clear |=> !parity_error);

  c_read_during_write :
  cover property (read_enable && write_enable && (read_address == write_address));

endmodule

bind cbt_ram_sp cbt_ram_sva #(
    .DEPTH      (DEPTH),
    .SINGLE_PORT(1'b1)
) u_cbt_ram_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_enable (write_enable),
    .write_address(address),
    .read_enable  (read_enable),
    .read_address (address),
    .parity_error (parity_error),
    .clear        (clear)
);

bind cbt_ram_1r1w cbt_ram_sva #(
    .DEPTH      (DEPTH),
    .SINGLE_PORT(1'b0)
) u_cbt_ram_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address),
    .parity_error (parity_error),
    .clear        (clear)
);
