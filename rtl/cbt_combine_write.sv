// Write side of the combining store. Symbols are paired into slot words and
// queued for the slot port, and every queued word keeps its slot, its frame
// and whether it is held behind a replay, so that a frame can be judged and
// start reading while the previous frame's last words are still written. The
// per-slot flags tell the store which releases and reads must wait.
module cbt_combine_write
  import cbt_pkg::*;
#(
    parameter  int unsigned WIDTH   = 65,
    parameter  int unsigned ADDR_W  = 10,
    parameter  int unsigned SLOTS   = 4,
    parameter  int unsigned SLOT_W  = 2,
    parameter  int unsigned FRAME_W = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Symbols of the streaming frame
    input  logic                           symbol_valid,
    input  logic                           symbol_word_end,
    input  logic [             ADDR_W-1:0] symbol_address,
    input  logic [              WIDTH-1:0] symbol_data,
    input  logic [             SLOT_W-1:0] symbol_slot,
    input  logic                           symbol_behind,
    input  logic [            FRAME_W-1:0] symbol_frame,
    // Head of the queue
    output logic                           head_valid,
    output logic [             SLOT_W-1:0] head_slot,
    output logic [             ADDR_W-1:0] head_address,
    output logic [            2*WIDTH-1:0] head_data,
    output logic                           head_behind,
    input  logic                           head_issue,
    output logic [            COUNT_W-1:0] count,
    output logic                           push_ready,
    // Pending writes
    output logic                           idle,
    output logic                           older_pending,
    output logic [              SLOTS-1:0] slot_pending,
    output logic [              SLOTS-1:0] slot_content_pending,
    output logic [              SLOTS-1:0] slot_behind_pending,
    // Read check: a read of another frame's slot word that is still queued
    input  logic [             SLOT_W-1:0] read_slot,
    input  logic [             ADDR_W-1:0] read_address,
    input  logic [            FRAME_W-1:0] read_frame,
    output logic                           read_blocked
);

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic               behind;
    logic [SLOT_W-1:0]  slot;
    logic [ADDR_W-1:0]  address;
    logic [WIDTH-1:0]   high;
    logic [WIDTH-1:0]   low;
  } write_item_t;

  logic                     pair_valid_q;
  logic        [WIDTH-1:0]  pair_low_q;
  logic                     push;
  write_item_t              push_item;
  logic                     pop;
  logic        [COUNT_W-1:0] count_q;
  logic        [DEPTH-1:0]  valid_q;
  write_item_t [DEPTH-1:0]  item_q;

  // Pair assembly
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else if (symbol_valid) begin
      pair_valid_q <= !symbol_word_end;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_valid && !symbol_word_end) begin
      pair_low_q <= symbol_data;
    end
  end

  assign push = symbol_valid && symbol_word_end;
  always_comb begin
    push_item.frame   = symbol_frame;
    push_item.behind  = symbol_behind;
    push_item.slot    = symbol_slot;
    push_item.address = symbol_address;
    push_item.low     = pair_valid_q ? pair_low_q : symbol_data;
    push_item.high    = pair_valid_q ? symbol_data : '0;
  end

  // Shift queue, entry 0 at the head
  assign pop = head_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (push && (32'(count_q) - 32'(pop) == entry)) begin
        item_q[entry] <= push_item;
      end else if (pop && (entry < DEPTH - 1)) begin
        item_q[entry] <= item_q[entry+1];
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      valid_q[entry] = (32'(count_q) > entry);
    end
  end

  assign head_valid   = valid_q[0];
  assign head_slot    = item_q[0].slot;
  assign head_address = item_q[0].address;
  assign head_data    = {item_q[0].high, item_q[0].low};
  assign head_behind  = item_q[0].behind;
  assign count        = count_q;
  assign push_ready   = (32'(count_q) < DEPTH) || pop;

  // Pending writes by slot
  always_comb begin
    older_pending        = 1'b0;
    slot_pending         = '0;
    slot_content_pending = '0;
    slot_behind_pending  = '0;
    read_blocked         = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (valid_q[entry]) begin
        slot_pending[item_q[entry].slot] = 1'b1;
        if (item_q[entry].behind) begin
          slot_behind_pending[item_q[entry].slot] = 1'b1;
        end else begin
          slot_content_pending[item_q[entry].slot] = 1'b1;
        end
        if (item_q[entry].frame != symbol_frame) begin
          older_pending = 1'b1;
        end
        if ((item_q[entry].frame != read_frame) && (item_q[entry].slot == read_slot)
            && (item_q[entry].address <= read_address)) begin
          read_blocked = 1'b1;
        end
      end
    end
    if (push && symbol_behind) begin
      slot_behind_pending[symbol_slot] = 1'b1;
    end
  end

  assign idle = !valid_q[0] && !pair_valid_q;

endmodule
