// Checks for cbt_combine_write

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_combine_write_sva #(
    parameter int unsigned ADDR_W  = 10,
    parameter int unsigned SLOT_W  = 2,
    parameter int unsigned FRAME_W = 2,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned WIDTH   = 65,
    parameter int unsigned ITEM_W  = FRAME_W + 1 + SLOT_W + ADDR_W + 2 * WIDTH
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            push,
    input logic                            pop,
    input logic                            push_ready,
    input logic                            head_valid,
    input logic [  DEPTH-1:0]              valid_q,
    input logic [  DEPTH-1:0][ ITEM_W-1:0] items,
    input logic                            older_pending,
    input logic [FRAME_W-1:0]              symbol_frame
);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  logic [DEPTH-1:0][FRAME_W-1:0] frames;
  logic [DEPTH-1:0][ SLOT_W-1:0] slots;
  logic [DEPTH-1:0][ ADDR_W-1:0] addresses;

  // Fields of the queue entries, most significant first
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      frames[entry]    = items[entry][ITEM_W-1-:FRAME_W];
      slots[entry]     = items[entry][2*WIDTH+ADDR_W+:SLOT_W];
      addresses[entry] = items[entry][2*WIDTH+:ADDR_W];
    end
  end

  // Words of one frame are queued in address order into one slot, and at
  // most the previous frame and the current one have words queued
  for (genvar entry = 1; entry < DEPTH; entry++) begin : g_entry
    a_frame_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[entry] && (frames[entry] == frames[entry-1])
          |-> (slots[entry] == slots[entry-1])
              && (addresses[entry] == addresses[entry-1] + 1'b1));

    a_two_frames :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[entry] && (frames[entry] != frames[entry-1])
          |-> (frames[entry-1] == frames[0]) && (frames[entry] == symbol_frame)
              && (frames[0] == symbol_frame - 1'b1));
  end

  a_older_is_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
    older_pending |-> valid_q[0] && (frames[0] == symbol_frame - 1'b1));

  c_two_frames :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_q[1] && (frames[1] != frames[0]));

endmodule

bind cbt_combine_write cbt_combine_write_sva #(
    .ADDR_W (ADDR_W),
    .SLOT_W (SLOT_W),
    .FRAME_W(FRAME_W),
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH)
) u_cbt_combine_write_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .pop          (pop),
    .push_ready   (push_ready),
    .head_valid   (head_valid),
    .valid_q      (valid_q),
    .items        (item_q),
    .older_pending(older_pending),
    .symbol_frame (symbol_frame)
);

/* verilator lint_on SYNCASYNCNET */
