// Checks for cbt_combine_write

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_combine_write_sva #(
    parameter int unsigned ADDR_W  = 10,
    parameter int unsigned SLOT_W  = 2,
    parameter int unsigned FRAME_W = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            push,
    input logic                            pop,
    input logic                            push_ready,
    input logic                            head_valid,
    input logic [                     1:0] valid_q,
    input logic [1:0][FRAME_W-1:0]         frames,
    input logic [1:0][ SLOT_W-1:0]         slots,
    input logic [1:0][ ADDR_W-1:0]         addresses,
    input logic                            older_pending,
    input logic [FRAME_W-1:0]              symbol_frame
);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[1] |-> valid_q[0]);

  // Words of one frame are queued in address order into one slot
  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[1] && (frames[1] == frames[0])
        |-> (slots[1] == slots[0]) && (addresses[1] == addresses[0] + 1'b1));

  // At most the previous frame and the current one have words queued
  a_two_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    older_pending |-> (valid_q[0] && (frames[0] == symbol_frame - 1'b1))
        && (!valid_q[1] || (frames[1] == symbol_frame) || (frames[1] == frames[0])));

  c_two_frames :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_q[1] && (frames[1] != frames[0]));

endmodule

bind cbt_combine_write cbt_combine_write_sva #(
    .ADDR_W (ADDR_W),
    .SLOT_W (SLOT_W),
    .FRAME_W(FRAME_W)
) u_cbt_combine_write_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .pop          (pop),
    .push_ready   (push_ready),
    .head_valid   (head_valid),
    .valid_q      (valid_q),
    .frames       ({item_q[1].frame, item_q[0].frame}),
    .slots        ({item_q[1].slot, item_q[0].slot}),
    .addresses    ({item_q[1].address, item_q[0].address}),
    .older_pending(older_pending),
    .symbol_frame (symbol_frame)
);

/* verilator lint_on SYNCASYNCNET */
