// Sorted queue of greedy entries, smallest first. Every slot compares its
// entry with the one offered for insertion, so a pop, an insert or both take
// one cycle whatever the fill, and the head is always the entry the greedy
// takes next. The compares are also registered, so an insert that the user
// offers one cycle early (insert_compared) takes its slot from flops and the
// compare tree stays off the path of its late control.
module cbt_mult_queue
  import cbt_soft_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          pop,
    input  logic          insert_valid,
    input  greedy_entry_t insert_entry,
    input  logic          insert_compared,
    output logic          head_valid,
    output greedy_entry_t head_entry,
    output logic          full,
    input  logic          clear
);

  greedy_entry_t [DEPTH-1:0] slot_q;
  logic          [DEPTH-1:0] slot_valid_q;
  logic          [DEPTH-1:0] ahead_now;
  logic          [DEPTH-1:0] ahead_q;
  logic          [DEPTH-1:0] ahead;
  greedy_entry_t [DEPTH-1:0] slot_d;
  logic          [DEPTH-1:0] slot_valid_d;
  logic                      update;

  // Slots that stay ahead of the offered entry
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      ahead_now[slot] = slot_valid_q[slot]
          && ({slot_q[slot].key, slot_q[slot].open, slot_q[slot].index}
              < {insert_entry.key, insert_entry.open, insert_entry.index});
    end
  end

  // The registered compare holds only while the queue and the offered entry
  // stay as they were, which the user guarantees for insert_compared
  always_ff @(posedge clk) begin
    ahead_q <= ahead_now;
  end

  assign ahead = insert_compared ? ahead_q : ahead_now;

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      slot_d[slot]       = slot_q[slot];
      slot_valid_d[slot] = slot_valid_q[slot];
      if (pop && insert_valid) begin
        if (slot + 1 < DEPTH && ahead[(slot+1)%DEPTH]) begin
          slot_d[slot] = slot_q[(slot+1)%DEPTH];
        end else if (slot == 0 || ahead[slot]) begin
          slot_d[slot]       = insert_entry;
          slot_valid_d[slot] = 1'b1;
        end
      end else if (insert_valid) begin
        if (!ahead[slot]) begin
          if (slot == 0 || ahead[(slot+DEPTH-1)%DEPTH]) begin
            slot_d[slot]       = insert_entry;
            slot_valid_d[slot] = 1'b1;
          end else begin
            slot_d[slot]       = slot_q[(slot+DEPTH-1)%DEPTH];
            slot_valid_d[slot] = slot_valid_q[(slot+DEPTH-1)%DEPTH];
          end
        end
      end else if (pop) begin
        if (slot + 1 < DEPTH) begin
          slot_d[slot]       = slot_q[(slot+1)%DEPTH];
          slot_valid_d[slot] = slot_valid_q[(slot+1)%DEPTH];
        end else begin
          slot_valid_d[slot] = 1'b0;
        end
      end
    end
  end

  assign update = pop || insert_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else if (clear) begin
      slot_valid_q <= '0;
    end else if (update) begin
      slot_valid_q <= slot_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      slot_q <= slot_d;
    end
  end

  assign head_valid = slot_valid_q[0];
  assign head_entry = slot_q[0];
  assign full       = slot_valid_q[DEPTH-1];

endmodule
