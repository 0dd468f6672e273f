// Checks for cbt_rob

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_rob_sva
  import cbt_pkg::*;
#(
    parameter  int unsigned NUM_SRC   = 3,
    parameter  int unsigned PENDING_W = 6,
    localparam int unsigned COUNT_W   = ROB_IDX_W + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   rob_entry_alloc_ready,
    input logic                                   entry_rob_alloc_valid,
    input logic    [    SEQ_W-1:0]                rob_entry_seq,
    input logic    [ROB_IDX_W-1:0]                rob_entry_idx,
    input logic                                   hard_rob_valid,
    input logic    [ROB_IDX_W-1:0]                hard_rob_idx,
    input logic                                   soft_rob_valid,
    input logic    [ROB_IDX_W-1:0]                soft_rob_idx,
    input logic                                   word_ok,
    input logic                                   word_failed,
    input logic                                   word_aborted,
    input logic                                   irq_record,
    input logic                                   irq_failed,
    input logic    [  NUM_SRC-1:0]                dma_rob_enq_valid,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx,
    input logic    [  NUM_SRC-1:0]                dma_rob_ext_enq_valid,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx,
    input logic                                   rob_dma_rec_ext_valid,
    input logic                                   dma_rob_resp_valid,
    input logic    [ROB_IDX_W-1:0]                dma_rob_resp_idx,
    input logic                                   rob_dma_rec_valid,
    input logic                                   dma_rob_rec_ready,
    input logic    [    SEQ_W-1:0]                rob_dma_rec_seq,
    input logic    [    SYM_W-1:0]                rob_dma_rec_corrected,
    input status_e                                rob_dma_rec_status,
    input logic    [         15:0]                rob_dma_rec_reserved4,
    input logic    [ERASE_CNT_W-1:0]              rob_dma_rec_erasures,
    input logic                                   rob_dma_rec_erase_limit,
    input logic                                   rob_dma_rec_reserved_copies,
    input logic    [          1:0]                rob_dma_rec_reserved_bits,
    input logic                                   dma_rob_rec_done,
    input logic                                   dma_rob_rewind,
    input logic    [  COUNT_W-1:0]                count_q,
    input logic    [  COUNT_W-1:0]                alloc_seq_q,
    input logic    [  COUNT_W-1:0]                issue_seq_q,
    input logic    [  COUNT_W-1:0]                retire_seq_q,
    input logic    [ROB_DEPTH-1:0]                final_q,
    input logic    [PENDING_W-1:0]                pending_q                [ROB_DEPTH]
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(ROB_DEPTH);
  // Two data writes and 2 x 16 extrinsic chunks per word
  localparam logic [PENDING_W-1:0] PENDING_MAX = PENDING_W'(2 + 2 * EXT_CHUNK_SYMS);

  logic                 alloc_fire;
  logic                 rec_fire;
  logic [ROB_IDX_W-1:0] hard_age;
  logic [ROB_IDX_W-1:0] soft_age;
  logic                 hard_in_flight;
  logic                 soft_in_flight;
  logic [  COUNT_W-1:0] unissued;
  logic [  COUNT_W-1:0] issued;
  logic                 fired_any_q;
  logic [    SEQ_W-1:0] last_fired_seq_q;

  assign alloc_fire     = entry_rob_alloc_valid && rob_entry_alloc_ready;
  assign rec_fire       = rob_dma_rec_valid && dma_rob_rec_ready;

  // An entry is in flight when it lies less than count_q past the oldest one
  assign hard_age       = hard_rob_idx - retire_seq_q[ROB_IDX_W-1:0];
  assign soft_age       = soft_rob_idx - retire_seq_q[ROB_IDX_W-1:0];
  assign hard_in_flight = COUNT_W'(hard_age) < count_q;
  assign soft_in_flight = COUNT_W'(soft_age) < count_q;
  assign unissued       = alloc_seq_q - issue_seq_q;
  assign issued         = issue_seq_q - retire_seq_q;

  // Last record handed over, forgotten at a rewind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_any_q      <= 1'b0;
      last_fired_seq_q <= '0;
    end else if (dma_rob_rewind) begin
      fired_any_q <= 1'b0;
    end else if (rec_fire) begin
      fired_any_q      <= 1'b1;
      last_fired_seq_q <= rob_dma_rec_seq;
    end
  end

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rob_entry_alloc_ready,
        entry_rob_alloc_valid,
        hard_rob_valid,
        soft_rob_valid,
        dma_rob_enq_valid,
        dma_rob_resp_valid,
        rob_dma_rec_valid,
        dma_rob_rec_ready,
        dma_rob_rec_done,
        dma_rob_rewind
      }
  ));

  // Occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL_COUNT);

  a_count_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == alloc_seq_q - retire_seq_q);

  a_issue_between :
  assert property (@(posedge clk) disable iff (!rst_n) unissued + issued == count_q);

  a_entry_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_entry_idx == rob_entry_seq[ROB_IDX_W-1:0]);

  a_entry_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |=> rob_entry_seq == $past(
      rob_entry_seq
  ) + 1'b1);

  // Results only for words in flight, once, and after their data was queued
  a_hard_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_rob_valid |-> hard_in_flight && !final_q[hard_rob_idx]);

  a_soft_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_rob_valid |-> soft_in_flight && !final_q[soft_rob_idx]);

  a_results_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_rob_valid && soft_rob_valid |-> hard_rob_idx != soft_rob_idx);

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_enq
    a_enq_before_final :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_rob_enq_valid[s] |-> !final_q[dma_rob_enq_idx[s]]);

    a_ext_enq_before_final :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_rob_ext_enq_valid[s] |-> !final_q[dma_rob_ext_enq_idx[s]]);

    a_ext_enq_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_rob_ext_enq_valid[s] |-> pending_q[dma_rob_ext_enq_idx[s]] < PENDING_MAX);

    a_enq_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_rob_enq_valid[s] |-> pending_q[dma_rob_enq_idx[s]] < PENDING_MAX);
  end

  a_resp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_rob_resp_valid |-> pending_q[dma_rob_resp_idx] != '0);

  // Records held while offered, in sequence order, with no data outstanding
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_dma_rec_valid && !dma_rob_rec_ready && !dma_rob_rewind |=>
      rob_dma_rec_valid && $stable(
      rob_dma_rec_seq
  ) && $stable(
      rob_dma_rec_status
  ) && $stable(
      rob_dma_rec_corrected
  ));

  a_rec_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire && fired_any_q |-> rob_dma_rec_seq == last_fired_seq_q + 1'b1);

  a_rec_data_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire |-> final_q[rob_dma_rec_seq[ROB_IDX_W-1:0]] &&
      (pending_q[rob_dma_rec_seq[ROB_IDX_W-1:0]] == '0));

  a_rec_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_dma_rec_valid |-> (rob_dma_rec_reserved4 == '0) && (rob_dma_rec_reserved_copies == 1'b0) &&
      (rob_dma_rec_reserved_bits == '0));

  a_rec_corrected_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_dma_rec_valid && (rob_dma_rec_status != STATUS_OK) |-> rob_dma_rec_corrected == '0);

  // An ABORTED record carries no erasure count
  a_rec_aborted_erasures :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_dma_rec_valid && (rob_dma_rec_status == STATUS_ABORTED) |->
      (rob_dma_rec_erasures == '0) && !rob_dma_rec_erase_limit);

  a_ext_valid_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_dma_rec_valid && rob_dma_rec_ext_valid |-> rob_dma_rec_status == STATUS_OK);

  a_done_issued :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rob_rec_done |-> issued != '0);

  // Events
  a_stat_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(word_ok && word_failed) && !(word_ok && word_aborted) && !(word_failed && word_aborted));

  a_stat_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (word_ok || word_failed || word_aborted) |-> $past(
      dma_rob_rec_done
  ));

  a_irq_record :
  assert property (@(posedge clk) disable iff (!rst_n) irq_record == $past(dma_rob_rec_done));

  a_irq_failed :
  assert property (@(posedge clk) disable iff (!rst_n) irq_failed == word_failed);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_q == FULL_COUNT);

  c_two_enq :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_rob_resp_valid && (dma_rob_enq_valid != '0));

endmodule

bind cbt_rob cbt_rob_sva #(
    .NUM_SRC  (NUM_SRC),
    .PENDING_W(PENDING_W)
) u_cbt_rob_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rob_entry_alloc_ready(rob_entry_alloc_ready),
    .entry_rob_alloc_valid(entry_rob_alloc_valid),
    .rob_entry_seq(rob_entry_seq),
    .rob_entry_idx(rob_entry_idx),
    .hard_rob_valid(hard_rob_valid),
    .hard_rob_idx(hard_rob_result.rob_idx),
    .soft_rob_valid(soft_rob_valid),
    .soft_rob_idx(soft_rob_result.rob_idx),
    .word_ok(word_ok),
    .word_failed(word_failed),
    .word_aborted(word_aborted),
    .irq_record(irq_record),
    .irq_failed(irq_failed),
    .dma_rob_enq_valid(dma_rob_enq_valid),
    .dma_rob_enq_idx(dma_rob_enq_idx),
    .dma_rob_ext_enq_valid(dma_rob_ext_enq_valid),
    .dma_rob_ext_enq_idx(dma_rob_ext_enq_idx),
    .rob_dma_rec_ext_valid(rob_dma_rec.ext_valid),
    .dma_rob_resp_valid(dma_rob_resp_valid),
    .dma_rob_resp_idx(dma_rob_resp_idx),
    .rob_dma_rec_valid(rob_dma_rec_valid),
    .dma_rob_rec_ready(dma_rob_rec_ready),
    .rob_dma_rec_seq(rob_dma_rec.seq),
    .rob_dma_rec_corrected(rob_dma_rec.corrected),
    .rob_dma_rec_status(rob_dma_rec.status),
    .rob_dma_rec_reserved4(rob_dma_rec.reserved4),
    .rob_dma_rec_erasures(rob_dma_rec.erasures),
    .rob_dma_rec_erase_limit(rob_dma_rec.erase_limit),
    .rob_dma_rec_reserved_copies(rob_dma_rec.reserved_copies),
    .rob_dma_rec_reserved_bits({
      rob_dma_rec.reserved1, rob_dma_rec.reserved_cw
    }),
    .dma_rob_rec_done(dma_rob_rec_done),
    .dma_rob_rewind(dma_rob_rewind),
    .count_q(count_q),
    .alloc_seq_q(alloc_seq_q[COUNT_W-1:0]),
    .issue_seq_q(issue_seq_q[COUNT_W-1:0]),
    .retire_seq_q(retire_seq_q[COUNT_W-1:0]),
    .final_q(final_q),
    .pending_q(pending_q)
);

/* verilator lint_on SYNCASYNCNET */
