// Retention store checks
module cbt_retention_sva
  import cbt_pkg::*;
#(
    parameter int unsigned NUM_RD = 3
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ret_entry_slot_valid,
    input logic                                 entry_ret_alloc,
    input logic                                 final_ret_free_valid,
    input logic [RET_SLOT_W-1:0]                final_ret_free_slot,
    input logic                                 soft_ret_free_valid,
    input logic [RET_SLOT_W-1:0]                soft_ret_free_slot,
    input logic [RET_SLOTS-1:0]                 slot_free_q,
    input logic                                 entry_ret_wr_en,
    input logic [RET_SLOT_W-1:0]                entry_ret_wr_slot,
    input logic [NUM_RD-1:0]                    reader_ret_rd_en,
    input logic [NUM_RD-1:0][RET_SLOT_W-1:0]    reader_ret_rd_slot
);

  // Allocation only from a free slot
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ret_alloc |-> ret_entry_slot_valid);

  // Release only of a held slot
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_ret_free_valid |-> !slot_free_q[final_ret_free_slot]);

  a_soft_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_ret_free_valid |-> !slot_free_q[soft_ret_free_slot]);

  // The two release ports never name one slot together
  a_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_ret_free_valid && soft_ret_free_valid |-> final_ret_free_slot != soft_ret_free_slot);

  // Writes only into a held slot
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_ret_wr_en |-> !slot_free_q[entry_ret_wr_slot]);

  // RET_SLOTS is not a power of two, so the slot codes above it must never
  // show up on a port
  a_write_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_ret_wr_en |-> 32'(entry_ret_wr_slot) < RET_SLOTS);

  a_release_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (final_ret_free_valid |-> 32'(final_ret_free_slot) < RET_SLOTS)
      and (soft_ret_free_valid |-> 32'(soft_ret_free_slot) < RET_SLOTS));

  // No read meets the write or another read on one slot
  for (genvar reader = 0; reader < NUM_RD; reader++) begin : g_reader
    a_read_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        reader_ret_rd_en[reader] |-> 32'(reader_ret_rd_slot[reader]) < RET_SLOTS);

    a_read_not_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        reader_ret_rd_en[reader] && entry_ret_wr_en |-> reader_ret_rd_slot[reader] != entry_ret_wr_slot);
    for (genvar other = reader + 1; other < NUM_RD; other++) begin : g_other
      a_read_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n)
          reader_ret_rd_en[reader] && reader_ret_rd_en[other]
          |-> reader_ret_rd_slot[reader] != reader_ret_rd_slot[other]);
    end
  end

endmodule

bind cbt_retention cbt_retention_sva #(.NUM_RD(NUM_RD)) u_cbt_retention_sva (.*);
