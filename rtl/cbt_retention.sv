// Retention store: each word's LLR sums, kept until the word is final.
// Every slot is its own single-port RAM, so word entry writes one slot while
// the correction retry, the soft engines and the test-pattern fallback read
// others in the same cycle.
// A slot is owned by one word from allocation to release, and only that
// word's single reader ever addresses it, so no port arbitration is needed.
module cbt_retention
  import cbt_pkg::*;
#(
    parameter int unsigned NUM_RD = 3
) (
    input logic clk,
    input logic rst_n,

    // slot allocation at word entry
    output logic                  ret_entry_slot_valid,
    output logic [RET_SLOT_W-1:0] ret_entry_slot,
    input  logic                  entry_ret_alloc,

    // slot release when the word is final, from the hard path and the
    // escalation scheduler, possibly in the same cycle
    input logic                  final_ret_free_valid,
    input logic [RET_SLOT_W-1:0] final_ret_free_slot,
    input logic                  soft_ret_free_valid,
    input logic [RET_SLOT_W-1:0] soft_ret_free_slot,

    // symbol writes from word entry
    input logic                      entry_ret_wr_en,
    input logic     [RET_SLOT_W-1:0] entry_ret_wr_slot,
    input logic     [     POS_W-1:0] entry_ret_wr_addr,
    input sym_llr_t                  entry_ret_wr_data,

    // readers
    input  logic     [NUM_RD-1:0]                 reader_ret_rd_en,
    input  logic     [NUM_RD-1:0][RET_SLOT_W-1:0] reader_ret_rd_slot,
    input  logic     [NUM_RD-1:0][     POS_W-1:0] reader_ret_rd_addr,
    output logic     [NUM_RD-1:0]                 ret_reader_rd_valid,
    output sym_llr_t [NUM_RD-1:0]                 ret_reader_rd_data,
    output logic     [NUM_RD-1:0]                 ret_reader_rd_parity_error
);

  logic [RET_SLOTS-1:0] slot_free_q;
  logic [RET_SLOTS-1:0] slot_free_d;
  logic [RET_SLOTS-1:0] slot_alloc_mask;
  logic [RET_SLOTS-1:0] slot_release_mask;

  logic [RET_SLOTS-1:0] bank_read_en;
  logic [RET_SLOTS-1:0] bank_write_en;
  logic [RET_SLOTS-1:0][POS_W-1:0] bank_address;
  sym_llr_t [RET_SLOTS-1:0] bank_read_data;
  logic [RET_SLOTS-1:0] bank_parity_error;

  logic [NUM_RD-1:0] reader_valid_q;
  logic [NUM_RD-1:0][RET_SLOT_W-1:0] reader_slot_q;

  // lowest free slot
  always_comb begin
    ret_entry_slot_valid = 1'b0;
    ret_entry_slot = '0;
    for (int slot = RET_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_free_q[slot]) begin
        ret_entry_slot_valid = 1'b1;
        ret_entry_slot = RET_SLOT_W'(slot);
      end
    end
  end

  // free mask
  always_comb begin
    slot_alloc_mask   = '0;
    slot_release_mask = '0;
    if (entry_ret_alloc) slot_alloc_mask[ret_entry_slot] = 1'b1;
    if (final_ret_free_valid) slot_release_mask[final_ret_free_slot] = 1'b1;
    if (soft_ret_free_valid) slot_release_mask[soft_ret_free_slot] = 1'b1;
    slot_free_d = (slot_free_q & ~slot_alloc_mask) | slot_release_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= '1;
    end else if (entry_ret_alloc || final_ret_free_valid || soft_ret_free_valid) begin
      slot_free_q <= slot_free_d;
    end
  end

  // bank port steering
  always_comb begin
    for (int slot = 0; slot < RET_SLOTS; slot++) begin
      bank_write_en[slot] = entry_ret_wr_en && (entry_ret_wr_slot == RET_SLOT_W'(slot));
      bank_read_en[slot]  = 1'b0;
      bank_address[slot]  = entry_ret_wr_addr;
      for (int reader = 0; reader < NUM_RD; reader++) begin
        if (reader_ret_rd_en[reader] && (reader_ret_rd_slot[reader] == RET_SLOT_W'(slot))) begin
          bank_read_en[slot] = 1'b1;
          bank_address[slot] = reader_ret_rd_addr[reader];
        end
      end
      if (bank_write_en[slot]) begin
        bank_read_en[slot] = 1'b0;
        bank_address[slot] = entry_ret_wr_addr;
      end
    end
  end

  for (genvar slot = 0; slot < RET_SLOTS; slot++) begin : g_bank
    cbt_ram_sp #(
        .WIDTH(RET_SYM_W),
        .DEPTH(N_MAX + 1)
    ) u_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_enable (bank_read_en[slot]),
        .write_enable(bank_write_en[slot]),
        .address     (bank_address[slot]),
        .write_data  (entry_ret_wr_data),
        .read_data   (bank_read_data[slot]),
        .parity_error(bank_parity_error[slot]),
        .clear       (1'b0)
    );
  end

  // read return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_valid_q <= '0;
      reader_slot_q  <= '0;
    end else begin
      reader_valid_q <= reader_ret_rd_en;
      for (int reader = 0; reader < NUM_RD; reader++) begin
        if (reader_ret_rd_en[reader]) reader_slot_q[reader] <= reader_ret_rd_slot[reader];
      end
    end
  end

  // RET_SLOTS is not a power of two, so the slot is compared rather than used
  // as an index, and a code past the last slot reads zero.
  always_comb begin
    for (int reader = 0; reader < NUM_RD; reader++) begin
      ret_reader_rd_valid[reader] = reader_valid_q[reader];
      ret_reader_rd_data[reader] = '0;
      ret_reader_rd_parity_error[reader] = 1'b0;
      for (int slot = 0; slot < RET_SLOTS; slot++) begin
        if (reader_slot_q[reader] == RET_SLOT_W'(slot)) begin
          ret_reader_rd_data[reader] = bank_read_data[slot];
          ret_reader_rd_parity_error[reader] = reader_valid_q[reader] && bank_parity_error[slot];
        end
      end
    end
  end

endmodule
