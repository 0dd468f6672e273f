// Proof harness for cbt_rob with an abstract output DMA
module cbt_rob_formal
  import cbt_pkg::*;
#(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned NUM_SRC   = 3,
    localparam int unsigned ENTRY_W   = $clog2(DEPTH),
    localparam int unsigned FLIGHT_W  = ENTRY_W + 2,
    localparam int unsigned PENDING_W = 6
) (
    input logic                                   clk,
    // Word entry
    input logic                                   entry_rob_alloc_valid,
    input logic    [    TAG_W-1:0]                entry_rob_tag,
    input logic    [ CW_IDX_W-1:0]                entry_rob_cw_index,
    input logic    [PROF_IDX_W-1:0]               entry_rob_profile,
    input logic    [    SYM_W-1:0]                entry_rob_k,
    input rec_flags_t                             entry_rob_flags,
    input logic    [          2:0]                entry_rob_copies,
    input logic                                   entry_rob_ext_en,
    // Flush
    input logic                                   flush_mark,
    input logic                                   flush_active,
    // Final results
    input logic                                   hard_rob_valid,
    input word_result_t                           hard_rob_result,
    input logic                                   soft_rob_valid,
    input word_result_t                           soft_rob_result,
    // Data writes
    input logic    [  NUM_SRC-1:0]                dma_rob_enq_valid,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx,
    input logic    [  NUM_SRC-1:0]                dma_rob_ext_enq_valid,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx,
    input logic                                   dma_rob_resp_valid,
    input logic    [ROB_IDX_W-1:0]                dma_rob_resp_idx,
    input logic                                   dma_rob_resp_bus_error,
    input logic                                   dma_rob_resp_poisoned,
    // Record side choices
    input logic                                   dma_accept,
    input logic                                   dma_answer,
    input logic                                   dma_answer_error,
    input logic                                   dma_restart
);

  localparam logic [SEQ_W-1:0] DEPTH_SEQ = DEPTH;
  // Two data writes and 2 x 16 extrinsic chunks per word
  localparam logic [PENDING_W-1:0] PENDING_CAPACITY = PENDING_W'(2 + 2 * EXT_CHUNK_SYMS);

  function automatic logic in_range(logic [ROB_IDX_W-1:0] idx);
    return 32'(idx) < DEPTH;
  endfunction

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under proof

  logic                 rob_entry_alloc_ready;
  logic [    SEQ_W-1:0] rob_entry_seq;
  logic [ROB_IDX_W-1:0] rob_entry_idx;
  logic                 word_ok;
  logic                 word_failed;
  logic                 word_aborted;
  logic                 word_poisoned;
  logic                 irq_record;
  logic                 irq_failed;
  logic                 rob_dma_rec_valid;
  logic                 dma_rob_rec_ready;
  record_t              rob_dma_rec;
  logic                 dma_rob_rec_done;
  logic                 dma_rob_rewind;

  cbt_rob #(
      .NUM_SRC(NUM_SRC),
      .DEPTH  (DEPTH)
  ) u_rob (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rob_entry_alloc_ready (rob_entry_alloc_ready),
      .entry_rob_alloc_valid (entry_rob_alloc_valid),
      .rob_entry_seq         (rob_entry_seq),
      .rob_entry_idx         (rob_entry_idx),
      .entry_rob_tag         (entry_rob_tag),
      .entry_rob_cw_index    (entry_rob_cw_index),
      .entry_rob_profile     (entry_rob_profile),
      .entry_rob_k           (entry_rob_k),
      .entry_rob_flags       (entry_rob_flags),
      .entry_rob_copies      (entry_rob_copies),
      .entry_rob_ext_en      (entry_rob_ext_en),
      .flush_mark            (flush_mark),
      .flush_active          (flush_active),
      .hard_rob_valid        (hard_rob_valid),
      .hard_rob_result       (hard_rob_result),
      .soft_rob_valid        (soft_rob_valid),
      .soft_rob_result       (soft_rob_result),
      .word_ok               (word_ok),
      .word_failed           (word_failed),
      .word_aborted          (word_aborted),
      .word_poisoned         (word_poisoned),
      .irq_record            (irq_record),
      .irq_failed            (irq_failed),
      .dma_rob_enq_valid     (dma_rob_enq_valid),
      .dma_rob_enq_idx       (dma_rob_enq_idx),
      .dma_rob_ext_enq_valid (dma_rob_ext_enq_valid),
      .dma_rob_ext_enq_idx   (dma_rob_ext_enq_idx),
      .dma_rob_resp_valid    (dma_rob_resp_valid),
      .dma_rob_resp_idx      (dma_rob_resp_idx),
      .dma_rob_resp_bus_error(dma_rob_resp_bus_error),
      .dma_rob_resp_poisoned (dma_rob_resp_poisoned),
      .rob_dma_rec_valid     (rob_dma_rec_valid),
      .dma_rob_rec_ready     (dma_rob_rec_ready),
      .rob_dma_rec           (rob_dma_rec),
      .dma_rob_rec_done      (dma_rob_rec_done),
      .dma_rob_rewind        (dma_rob_rewind)
  );

  // Abstract output DMA for records
  // Records are taken while the output runs, and each one is answered later
  // in order, OKAY or not. A failed answer halts the output and the answers
  // that follow are dropped. A rewind may come at any time when no record
  // is in flight, the halt lasts through it, and no record is taken in that
  // cycle. cbt_out_dma rewinds only once halted, but a restart held over
  // the rewind cycle gives a second rewind just after the halt ends, so
  // rewinds are allowed while running too.

  logic                rec_fire;
  logic                rec_answer;
  logic                halted_q;
  logic                rec_done_q;
  logic                rewind_q;
  logic [FLIGHT_W-1:0] in_flight_q;

  assign dma_rob_rec_ready = rob_dma_rec_valid && dma_accept && !halted_q && !rewind_q;
  assign rec_fire = rob_dma_rec_valid && dma_rob_rec_ready;
  assign rec_answer = dma_answer && (in_flight_q != '0);
  assign dma_rob_rec_done = rec_done_q;
  assign dma_rob_rewind = rewind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q    <= 1'b0;
      rec_done_q  <= 1'b0;
      rewind_q    <= 1'b0;
      in_flight_q <= '0;
    end else begin
      rec_done_q <= rec_answer && !dma_answer_error && !halted_q;
      rewind_q   <= dma_restart && !rec_fire && (in_flight_q == '0);
      if (rec_answer && dma_answer_error) begin
        halted_q <= 1'b1;
      end else if (rewind_q) begin
        halted_q <= 1'b0;
      end
      if (rec_fire != rec_answer) begin
        in_flight_q <= rec_fire ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
      end
    end
  end

  // Scoreboard of the words in flight, one row per entry

  logic                 alloc_fire;
  logic [    SEQ_W-1:0] alloc_count_q;
  logic [    SEQ_W-1:0] retired_count_q;
  logic [    SEQ_W-1:0] next_rec_seq_q;
  logic [    SEQ_W-1:0] in_use;
  logic [    SEQ_W-1:0] offered;

  logic [    DEPTH-1:0] owned_q;
  logic [    DEPTH-1:0] final_q;
  logic [    DEPTH-1:0] failed_q;
  logic [    DEPTH-1:0] bus_error_q;
  logic [    DEPTH-1:0] aborted_q;
  logic [    DEPTH-1:0] taken_q;
  logic [    SEQ_W-1:0] seq_q           [DEPTH];
  logic [    DEPTH-1:0] ext_en_q;
  logic [    TAG_W-1:0] tag_q           [DEPTH];
  status_e              status_q        [DEPTH];
  logic [ERASE_CNT_W-1:0] erasures_q    [DEPTH];
  logic [    DEPTH-1:0] erase_limit_q;
  logic [PENDING_W-1:0] pending_q       [DEPTH];

  logic [    DEPTH-1:0] alloc_hit;
  logic [    DEPTH-1:0] result_hit;
  logic [    DEPTH-1:0] resp_hit;
  logic [    DEPTH-1:0] rec_hit;
  logic [    DEPTH-1:0] retire_hit;
  logic [    DEPTH-1:0] head_hit;
  logic [    DEPTH-1:0] following_hit;
  logic [    SEQ_W-1:0] following_seq;
  logic [    DEPTH-1:0] entry_done;
  logic [    DEPTH-1:0] rec_fields_match;
  logic [    DEPTH-1:0] enq_within_capacity;
  logic [PENDING_W-1:0] enq_count       [DEPTH];

  assign alloc_fire    = entry_rob_alloc_valid && rob_entry_alloc_ready;
  assign in_use        = alloc_count_q - retired_count_q;
  assign offered       = next_rec_seq_q - retired_count_q;
  assign following_seq = next_rec_seq_q + SEQ_W'(rec_fire);

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    status_e                expected_status;
    logic [ERASE_CNT_W-1:0] expected_erasures;
    logic                   expected_erase_limit;

    assign alloc_hit[e]  = alloc_fire && (rob_entry_idx == ROB_IDX_W'(e));
    assign result_hit[e] = (hard_rob_valid && (hard_rob_result.rob_idx == ROB_IDX_W'(e))) ||
        (soft_rob_valid && (soft_rob_result.rob_idx == ROB_IDX_W'(e)));
    assign resp_hit[e] = dma_rob_resp_valid && (dma_rob_resp_idx == ROB_IDX_W'(e));
    assign rec_hit[e] = rec_fire && owned_q[e] && (seq_q[e] == rob_dma_rec.seq);
    assign retire_hit[e] = dma_rob_rec_done && owned_q[e] && (seq_q[e] == retired_count_q);
    assign head_hit[e] = owned_q[e] && (seq_q[e] == next_rec_seq_q);
    assign following_hit[e] = owned_q[e] && (seq_q[e] == following_seq);
    assign entry_done[e] = final_q[e] && (pending_q[e] == '0);

    // A bus error beats a flush abort, which beats a poisoned read
    always_comb begin
      if (bus_error_q[e]) begin
        expected_status = STATUS_FAILED;
      end else if (aborted_q[e] || (status_q[e] == STATUS_ABORTED)) begin
        expected_status = STATUS_ABORTED;
      end else if (failed_q[e]) begin
        expected_status = STATUS_FAILED;
      end else begin
        expected_status = status_q[e];
      end
    end
    // A word that a flush or the scheduler aborted carries no erasure count
    assign expected_erasures = (aborted_q[e] || (status_q[e] == STATUS_ABORTED)) ? '0 : erasures_q[e];
    assign expected_erase_limit = !aborted_q[e] && (status_q[e] != STATUS_ABORTED) && erase_limit_q[e];
    assign rec_fields_match[e] = (rob_dma_rec.tag == tag_q[e]) &&
        (rob_dma_rec.status == expected_status) &&
        (rob_dma_rec.ext_valid == ((expected_status == STATUS_OK) && ext_en_q[e])) &&
        (rob_dma_rec.erasures == expected_erasures) &&
        (rob_dma_rec.erase_limit == expected_erase_limit);

    always_comb begin
      enq_count[e] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (dma_rob_enq_valid[s] && (dma_rob_enq_idx[s] == ROB_IDX_W'(e))) begin
          enq_count[e] = enq_count[e] + 1'b1;
        end
        if (dma_rob_ext_enq_valid[s] && (dma_rob_ext_enq_idx[s] == ROB_IDX_W'(e))) begin
          enq_count[e] = enq_count[e] + 1'b1;
        end
      end
    end

    assign enq_within_capacity[e] =
        (pending_q[e] + enq_count[e] - PENDING_W'(resp_hit[e])) <= PENDING_CAPACITY;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owned_q[e]   <= 1'b0;
        final_q[e]   <= 1'b0;
        failed_q[e]  <= 1'b0;
        bus_error_q[e] <= 1'b0;
        aborted_q[e] <= 1'b0;
        taken_q[e]   <= 1'b0;
        seq_q[e]     <= '0;
        tag_q[e]     <= '0;
        ext_en_q[e]  <= 1'b0;
        status_q[e]  <= STATUS_OK;
        erasures_q[e] <= '0;
        erase_limit_q[e] <= 1'b0;
        pending_q[e] <= '0;
      end else if (alloc_hit[e]) begin
        owned_q[e]   <= 1'b1;
        final_q[e]   <= 1'b0;
        failed_q[e]  <= 1'b0;
        bus_error_q[e] <= 1'b0;
        aborted_q[e] <= flush_active;
        taken_q[e]   <= 1'b0;
        seq_q[e]     <= rob_entry_seq;
        tag_q[e]     <= entry_rob_tag;
        ext_en_q[e]  <= entry_rob_ext_en;
        pending_q[e] <= '0;
      end else begin
        if (retire_hit[e]) begin
          owned_q[e] <= 1'b0;
        end
        if (hard_rob_valid && (hard_rob_result.rob_idx == ROB_IDX_W'(e))) begin
          final_q[e]  <= 1'b1;
          status_q[e] <= hard_rob_result.status;
          erasures_q[e] <= hard_rob_result.erasures;
          erase_limit_q[e] <= hard_rob_result.erase_limit;
        end else if (soft_rob_valid && (soft_rob_result.rob_idx == ROB_IDX_W'(e))) begin
          final_q[e]  <= 1'b1;
          status_q[e] <= soft_rob_result.status;
          erasures_q[e] <= soft_rob_result.erasures;
          erase_limit_q[e] <= soft_rob_result.erase_limit;
        end
        if (resp_hit[e] && (dma_rob_resp_bus_error || dma_rob_resp_poisoned)) begin
          failed_q[e] <= 1'b1;
        end
        if (resp_hit[e] && dma_rob_resp_bus_error) begin
          bus_error_q[e] <= 1'b1;
        end
        if (flush_mark && !final_q[e]) begin
          aborted_q[e] <= 1'b1;
        end
        if (rec_hit[e]) begin
          taken_q[e] <= 1'b1;
        end
        pending_q[e] <= pending_q[e] + enq_count[e] - PENDING_W'(resp_hit[e]);
      end
    end
  end

  // Sequence counters. A rewind starts the records again at the oldest one
  // not answered OKAY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q   <= '0;
      retired_count_q <= '0;
      next_rec_seq_q  <= '0;
    end else begin
      if (alloc_fire) begin
        alloc_count_q <= alloc_count_q + 1'b1;
      end
      if (dma_rob_rec_done) begin
        retired_count_q <= retired_count_q + 1'b1;
      end
      if (dma_rob_rewind) begin
        next_rec_seq_q <= retired_count_q;
      end else if (rec_fire) begin
        next_rec_seq_q <= next_rec_seq_q + 1'b1;
      end
    end
  end

  // Progress
  // head_ready_q marks a cycle whose next record belongs to a word that was
  // already done in the cycle before, with no rewind in between. That holds
  // right after a record leaves too, so records go back to back. wait_q
  // counts the cycles in which the next record could have left to a DMA
  // willing to take it and did not.

  logic             head_ready;
  logic             following_ready;
  logic             head_ready_q;
  logic             head_waits;
  logic [      2:0] wait_q;

  assign head_ready      = |(head_hit & entry_done);
  assign following_ready = |(following_hit & entry_done);
  assign head_waits = head_ready && dma_accept && !halted_q && !rewind_q && !rec_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_q <= 1'b0;
      wait_q       <= '0;
    end else begin
      head_ready_q <= following_ready && !dma_rob_rewind;
      if (!head_waits) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Environment
  // Results and data writes only name words in flight. A result comes once,
  // a data write or extrinsic chunk is queued before its word is final and
  // answered after, and no entry has more writes outstanding than a word
  // can make.

  a_hard_live :
  assume property (@(posedge clk) !hard_rob_valid ||
      (in_range(hard_rob_result.rob_idx) &&
       owned_q[hard_rob_result.rob_idx[ENTRY_W-1:0]] &&
       !final_q[hard_rob_result.rob_idx[ENTRY_W-1:0]]));

  a_soft_live :
  assume property (@(posedge clk) !soft_rob_valid ||
      (in_range(soft_rob_result.rob_idx) &&
       owned_q[soft_rob_result.rob_idx[ENTRY_W-1:0]] &&
       !final_q[soft_rob_result.rob_idx[ENTRY_W-1:0]]));

  a_results_distinct :
  assume property (@(posedge clk) !(hard_rob_valid && soft_rob_valid) ||
      (hard_rob_result.rob_idx != soft_rob_result.rob_idx));

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    a_enq_live :
    assume property (@(posedge clk) !dma_rob_enq_valid[s] ||
        (in_range(dma_rob_enq_idx[s]) &&
         owned_q[dma_rob_enq_idx[s][ENTRY_W-1:0]] &&
         !final_q[dma_rob_enq_idx[s][ENTRY_W-1:0]]));

    a_ext_enq_live :
    assume property (@(posedge clk) !dma_rob_ext_enq_valid[s] ||
        (in_range(dma_rob_ext_enq_idx[s]) &&
         owned_q[dma_rob_ext_enq_idx[s][ENTRY_W-1:0]] &&
         !final_q[dma_rob_ext_enq_idx[s][ENTRY_W-1:0]]));
  end

  a_resp_outstanding :
  assume property (@(posedge clk) !dma_rob_resp_valid ||
      (in_range(dma_rob_resp_idx) &&
       owned_q[dma_rob_resp_idx[ENTRY_W-1:0]] &&
       (pending_q[dma_rob_resp_idx[ENTRY_W-1:0]] != '0)));

  a_enq_capacity :
  assume property (@(posedge clk) &enq_within_capacity);

  // Properties

  // Exclusive ownership: an entry is given out only when free, and the
  // sequence numbers run without a gap
  p_alloc_free :
  assert property (@(posedge clk) !rst_n || !alloc_fire ||
      (in_range(rob_entry_idx) && !owned_q[rob_entry_idx[ENTRY_W-1:0]]));

  p_alloc_seq :
  assert property (@(posedge clk) !rst_n || (rob_entry_seq == alloc_count_q));

  // Occupancy
  p_in_use :
  assert property (@(posedge clk) !rst_n || (in_use <= DEPTH_SEQ));

  p_alloc_ready :
  assert property (@(posedge clk) !rst_n || (rob_entry_alloc_ready == (in_use != DEPTH_SEQ)));

  // Order
  p_rec_order :
  assert property (@(posedge clk) !rst_n || !rec_fire || (rob_dma_rec.seq == next_rec_seq_q));

  // Nothing invented, and a record only once its word is done
  p_rec_live :
  assert property (@(posedge clk) !rst_n || !rec_fire || (rec_hit != '0));

  p_rec_done :
  assert property (@(posedge clk) !rst_n || ((rec_hit & ~entry_done) == '0));

  p_rec_fields :
  assert property (@(posedge clk) !rst_n || ((rec_hit & ~rec_fields_match) == '0));

  // Nothing lost or duplicated: the word retired is the oldest one in
  // flight, its record was taken, and it is then forgotten. Records on
  // offer never run past the words allocated.
  p_retire_live :
  assert property (@(posedge clk) !rst_n || !dma_rob_rec_done || ((retire_hit & taken_q) != '0));

  p_offered :
  assert property (@(posedge clk) !rst_n || (offered <= in_use));

  // Progress within the bound
  p_offer_next :
  assert property (@(posedge clk) !rst_n || !head_ready_q ||
      (rob_dma_rec_valid && (rob_dma_rec.seq == next_rec_seq_q)));

  p_leave_bound :
  assert property (@(posedge clk) !rst_n || (wait_q <= 3'd1));

  // Reachability

  logic [DEPTH-1:0] reissue_hit;
  logic [DEPTH-1:0] late_data_hit;
  logic [DEPTH-1:0] pending_full;

  for (genvar e = 0; e < DEPTH; e++) begin : g_reach
    assign reissue_hit[e]   = rec_hit[e] && taken_q[e];
    assign late_data_hit[e] = result_hit[e] && (enq_count[e] != '0);
    assign pending_full[e]  = pending_q[e] == PENDING_CAPACITY;
  end

  c_full :
  cover property (@(posedge clk) rst_n && (in_use == DEPTH_SEQ) && alloc_fire == 1'b0 &&
      entry_rob_alloc_valid);

  c_reissue :
  cover property (@(posedge clk) rst_n && (reissue_hit != '0));

  c_second_lap :
  cover property (@(posedge clk) rst_n && dma_rob_rec_done && (retired_count_q == DEPTH_SEQ));

  c_data_with_result :
  cover property (@(posedge clk) rst_n && (late_data_hit != '0));

  c_pending_full :
  cover property (@(posedge clk) rst_n && (pending_full != '0));

  c_ext_valid_record :
  cover property (@(posedge clk) rst_n && rec_fire && rob_dma_rec.ext_valid);

  c_failed_record :
  cover property (@(posedge clk) rst_n && rec_fire && (rob_dma_rec.status == STATUS_FAILED) &&
      (rec_hit & failed_q) != '0);

`ifndef CBT_FORMAL_NO_HELPERS

  // Induction helpers
  // These tie the reorder buffer's state to the scoreboard so that
  // k-induction closes at a small depth. Each one is proved like the rest.

  localparam int unsigned COUNT_W = ENTRY_W + 1;

  logic [SEQ_W-1:0] issued;

  assign issued = next_rec_seq_q - retired_count_q;

  h_alloc_seq :
  assert property (@(posedge clk) !rst_n || (u_rob.alloc_seq_q == alloc_count_q));

  h_retire_seq :
  assert property (@(posedge clk) !rst_n || (u_rob.retire_seq_q == retired_count_q));

  h_count :
  assert property (@(posedge clk) !rst_n || (u_rob.count_q == in_use[COUNT_W-1:0]));

  h_issue_seq :
  assert property (@(posedge clk) !rst_n ||
      (u_rob.issue_seq_q == next_rec_seq_q + SEQ_W'(u_rob.rec_valid_q)));

  h_rec_seq :
  assert property (@(posedge clk) !rst_n || !u_rob.rec_valid_q ||
      (u_rob.rec_q.seq == next_rec_seq_q));

  h_rec_fields :
  assert property (@(posedge clk) !rst_n || !u_rob.rec_valid_q || ((head_hit & entry_done) != '0));

  h_rec_match :
  assert property (@(posedge clk) !rst_n || !u_rob.rec_valid_q ||
      ((head_hit & ~rec_fields_match) == '0));

  h_issue_within :
  assert property (@(posedge clk) !rst_n || (issued + SEQ_W'(u_rob.rec_valid_q) <= in_use));

  h_running :
  assert property (@(posedge clk) !rst_n || halted_q ||
      (issued == SEQ_W'(in_flight_q) + SEQ_W'(rec_done_q)));

  h_halted :
  assert property (@(posedge clk) !rst_n || !halted_q ||
      (!rec_done_q && (SEQ_W'(in_flight_q) < issued)));

  h_wait_ready :
  assert property (@(posedge clk) !rst_n || (wait_q == '0) || head_ready_q);

  for (genvar e = 0; e < DEPTH; e++) begin : g_helper
    logic [ENTRY_W-1:0] age;
    logic               in_window;

    assign age       = ENTRY_W'(e) - retired_count_q[ENTRY_W-1:0];
    assign in_window = SEQ_W'(age) < in_use;

    h_owned :
    assert property (@(posedge clk) !rst_n || (owned_q[e] == in_window));

    h_seq :
    assert property (@(posedge clk) !rst_n || !owned_q[e] ||
        ((seq_q[e][ENTRY_W-1:0] == ENTRY_W'(e)) && (seq_q[e] - retired_count_q == SEQ_W'(age))));

    h_taken :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || (SEQ_W'(age) >= issued) ||
        taken_q[e]);

    h_final :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || (u_rob.final_q[e] == final_q[e]));

    h_pending :
    assert property (@(posedge clk) !rst_n || !owned_q[e] ||
        ((pending_q[e] <= PENDING_CAPACITY) && (u_rob.pending_q[e] == pending_q[e])));

    h_ext_en :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || (u_rob.info_q[e].ext_en == ext_en_q[e]));

    h_failed :
    assert property (@(posedge clk) !rst_n || !owned_q[e] ||
        ((u_rob.bus_error_q[e] || u_rob.poisoned_q[e]) == failed_q[e]));

    h_bus_error :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || (u_rob.bus_error_q[e] == bus_error_q[e]));

    h_aborted :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || (u_rob.aborted_q[e] == aborted_q[e]));

    h_tag :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || (u_rob.info_q[e].tag == tag_q[e]));

    h_status :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || !final_q[e] ||
        (u_rob.result_q[e].status == status_q[e]));

    h_erasures :
    assert property (@(posedge clk) !rst_n || !owned_q[e] || !final_q[e] ||
        ((u_rob.result_q[e].erasures == erasures_q[e]) &&
         (u_rob.result_q[e].erase_limit == erase_limit_q[e])));
  end

`endif

endmodule
