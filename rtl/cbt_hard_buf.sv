// Hard word buffer with one single-port bank per hard slot. Word entry only
// writes a slot whose credit has come back, so it never meets a read of the
// correction stream in the same bank.
module cbt_hard_buf
  import cbt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write_enable,
    input  logic      [HARD_SLOT_W-1:0] write_slot,
    input  logic      [      POS_W-1:0] write_address,
    input  hard_sym_t                   write_data,
    input  logic                        read_enable,
    input  logic      [HARD_SLOT_W-1:0] read_slot,
    input  logic      [      POS_W-1:0] read_address,
    output hard_sym_t                   read_data,
    output logic                        parity_error
);

  localparam int unsigned DEPTH = 1 << POS_W;

  logic      [HARD_SLOT_W-1:0] read_slot_q;
  hard_sym_t                   bank_data   [HARD_SLOTS];
  logic                        bank_parity [HARD_SLOTS];

  for (genvar s = 0; s < HARD_SLOTS; s++) begin : g_bank
    logic             bank_write;
    logic             bank_read;
    logic [POS_W-1:0] bank_address;

    assign bank_write   = write_enable && (write_slot == HARD_SLOT_W'(s));
    assign bank_read    = read_enable && (read_slot == HARD_SLOT_W'(s));
    assign bank_address = bank_write ? write_address : read_address;

    cbt_ram_sp #(
        .WIDTH(HARD_BUF_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_enable (bank_read),
        .write_enable(bank_write),
        .address     (bank_address),
        .write_data  (write_data),
        .read_data   (bank_data[s]),
        .parity_error(bank_parity[s]),
        .clear       (1'b0)
    );
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_slot_q <= read_slot;
    end
  end

  assign read_data    = bank_data[read_slot_q];
  assign parity_error = bank_parity[read_slot_q];

endmodule
