// Hard word buffer: one single-port bank per hard slot, and a 1R1W ring for
// words of n <= HARD_RING_N. Word entry only writes a slot whose credit has
// come back, so it never meets a read of the correction stream in the same
// bank, and it writes the ring only over entries that the correction stream
// has given back.
module cbt_hard_buf
  import cbt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write_enable,
    input  logic                        write_ring,
    input  logic      [HARD_SLOT_W-1:0] write_slot,
    input  logic      [      POS_W-1:0] write_address,
    input  hard_sym_t                   write_data,
    input  logic                        read_enable,
    input  logic                        read_ring,
    input  logic      [HARD_SLOT_W-1:0] read_slot,
    input  logic      [      POS_W-1:0] read_address,
    output hard_sym_t                   read_data,
    output logic                        parity_error
);

  localparam int unsigned DEPTH = 1 << POS_W;

  logic                        read_ring_q;
  logic      [HARD_SLOT_W-1:0] read_slot_q;
  hard_sym_t                   bank_data   [HARD_SLOTS];
  logic                        bank_parity [HARD_SLOTS];
  hard_sym_t                   ring_data;
  logic                        ring_parity;

  for (genvar s = 0; s < HARD_SLOTS; s++) begin : g_bank
    logic             bank_write;
    logic             bank_read;
    logic [POS_W-1:0] bank_address;

    assign bank_write   = write_enable && !write_ring && (write_slot == HARD_SLOT_W'(s));
    assign bank_read    = read_enable && !read_ring && (read_slot == HARD_SLOT_W'(s));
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

  // Ring of short words, 2,304 bits with parity, so it stays in flops
  cbt_ram_1r1w #(
      .WIDTH(HARD_BUF_W),
      .DEPTH(HARD_RING)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (write_enable && write_ring),
      .write_address(HARD_RING_W'(write_address)),
      .write_data   (write_data),
      .read_enable  (read_enable && read_ring),
      .read_address (HARD_RING_W'(read_address)),
      .read_data    (ring_data),
      .parity_error (ring_parity),
      .clear        (1'b0)
  );

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_slot_q <= read_slot;
      read_ring_q <= read_ring;
    end
  end

  assign read_data    = read_ring_q ? ring_data : bank_data[read_slot_q];
  assign parity_error = read_ring_q ? ring_parity : bank_parity[read_slot_q];

endmodule
