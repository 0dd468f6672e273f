// Scoreboard checks for cbt_rob, the concurrent form of its proof properties

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_rob_formal_sva
  import cbt_pkg::*;
#(
    parameter  int unsigned NUM_SRC   = 3,
    parameter  int unsigned DEPTH     = ROB_DEPTH,
    localparam int unsigned ENTRY_W   = $clog2(DEPTH),
    localparam int unsigned PENDING_W = 6
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   rob_entry_alloc_ready,
    input logic                                   entry_rob_alloc_valid,
    input logic    [    SEQ_W-1:0]                rob_entry_seq,
    input logic    [ROB_IDX_W-1:0]                rob_entry_idx,
    input logic    [    TAG_W-1:0]                entry_rob_tag,
    input logic                                   entry_rob_ext_en,
    input logic                                   flush_mark,
    input logic                                   flush_active,
    input logic                                   hard_rob_valid,
    input logic    [ROB_IDX_W-1:0]                hard_rob_idx,
    input status_e                                hard_rob_status,
    input logic                                   soft_rob_valid,
    input logic    [ROB_IDX_W-1:0]                soft_rob_idx,
    input status_e                                soft_rob_status,
    input logic    [  NUM_SRC-1:0]                dma_rob_enq_valid,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx,
    input logic    [  NUM_SRC-1:0]                dma_rob_ext_enq_valid,
    input logic    [  NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx,
    input logic                                   dma_rob_resp_valid,
    input logic    [ROB_IDX_W-1:0]                dma_rob_resp_idx,
    input logic                                   dma_rob_resp_bus_error,
    input logic                                   dma_rob_resp_poisoned,
    input logic                                   rob_dma_rec_valid,
    input logic                                   dma_rob_rec_ready,
    input logic    [    SEQ_W-1:0]                rob_dma_rec_seq,
    input logic    [    TAG_W-1:0]                rob_dma_rec_tag,
    input status_e                                rob_dma_rec_status,
    input logic                                   rob_dma_rec_ext_valid,
    input logic                                   dma_rob_rec_done,
    input logic                                   dma_rob_rewind
);

  localparam logic [SEQ_W-1:0] DEPTH_SEQ = DEPTH;
  // Two data writes and 2 x 16 extrinsic chunks per word
  localparam logic [PENDING_W-1:0] PENDING_CAPACITY = PENDING_W'(2 + 2 * EXT_CHUNK_SYMS);

  function automatic logic in_range(logic [ROB_IDX_W-1:0] idx);
    return 32'(idx) < DEPTH;
  endfunction

  logic                 alloc_fire;
  logic                 rec_fire;
  logic [    SEQ_W-1:0] alloc_count_q;
  logic [    SEQ_W-1:0] retired_count_q;
  logic [    SEQ_W-1:0] next_rec_seq_q;
  logic [    SEQ_W-1:0] following_seq;
  logic [    SEQ_W-1:0] in_use;
  logic [    SEQ_W-1:0] offered;

  // Scoreboard, one row per entry
  logic [    DEPTH-1:0] owned_q;
  logic [    DEPTH-1:0] final_q;
  logic [    DEPTH-1:0] failed_q;
  logic [    DEPTH-1:0] bus_error_q;
  logic [    DEPTH-1:0] aborted_q;
  logic [    DEPTH-1:0] taken_q;
  logic [    SEQ_W-1:0] seq_q                [DEPTH];
  logic [    DEPTH-1:0] ext_en_q;
  logic [    TAG_W-1:0] tag_q                [DEPTH];
  status_e              status_q             [DEPTH];
  logic [PENDING_W-1:0] pending_q            [DEPTH];

  logic [    DEPTH-1:0] alloc_hit;
  logic [    DEPTH-1:0] hard_hit;
  logic [    DEPTH-1:0] soft_hit;
  logic [    DEPTH-1:0] resp_hit;
  logic [    DEPTH-1:0] rec_hit;
  logic [    DEPTH-1:0] retire_hit;
  logic [    DEPTH-1:0] following_hit;
  logic [    DEPTH-1:0] entry_done;
  logic [    DEPTH-1:0] rec_fields_match;
  logic [    DEPTH-1:0] enq_within_capacity;
  logic [    DEPTH-1:0] enq_before_final;
  logic [PENDING_W-1:0] enq_count            [DEPTH];
  logic                 following_ready;

  assign alloc_fire      = entry_rob_alloc_valid && rob_entry_alloc_ready;
  assign rec_fire        = rob_dma_rec_valid && dma_rob_rec_ready;
  assign in_use          = alloc_count_q - retired_count_q;
  assign offered         = next_rec_seq_q - retired_count_q;
  assign following_seq   = next_rec_seq_q + SEQ_W'(rec_fire);
  assign following_ready = |(following_hit & entry_done);

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    status_e expected_status;

    assign alloc_hit[e]     = alloc_fire && (rob_entry_idx == ROB_IDX_W'(e));
    assign hard_hit[e]      = hard_rob_valid && (hard_rob_idx == ROB_IDX_W'(e));
    assign soft_hit[e]      = soft_rob_valid && (soft_rob_idx == ROB_IDX_W'(e));
    assign resp_hit[e]      = dma_rob_resp_valid && (dma_rob_resp_idx == ROB_IDX_W'(e));
    assign rec_hit[e]       = rec_fire && owned_q[e] && (seq_q[e] == rob_dma_rec_seq);
    assign retire_hit[e]    = dma_rob_rec_done && owned_q[e] && (seq_q[e] == retired_count_q);
    assign following_hit[e] = owned_q[e] && (seq_q[e] == following_seq);
    assign entry_done[e]    = final_q[e] && (pending_q[e] == '0);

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
    assign rec_fields_match[e] = (rob_dma_rec_tag == tag_q[e]) &&
        (rob_dma_rec_status == expected_status) &&
        (rob_dma_rec_ext_valid == ((expected_status == STATUS_OK) && ext_en_q[e]));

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
    assign enq_before_final[e] = (enq_count[e] == '0) || (owned_q[e] && !final_q[e]);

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
        if (hard_hit[e]) begin
          final_q[e]  <= 1'b1;
          status_q[e] <= hard_rob_status;
        end else if (soft_hit[e]) begin
          final_q[e]  <= 1'b1;
          status_q[e] <= soft_rob_status;
        end
        if (resp_hit[e] && (dma_rob_resp_bus_error || dma_rob_resp_poisoned)) begin
          failed_q[e] <= 1'b1;
        end
        if (resp_hit[e] && dma_rob_resp_bus_error) begin
          bus_error_q[e] <= 1'b1;
        end
        if (flush_mark && owned_q[e] && !final_q[e]) begin
          aborted_q[e] <= 1'b1;
        end
        if (rec_hit[e]) begin
          taken_q[e] <= 1'b1;
        end
        pending_q[e] <= pending_q[e] + enq_count[e] - PENDING_W'(resp_hit[e]);
      end
    end
  end

  // Sequence counters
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

  // Neighbours' side of the contract, assumed in the proof
  a_hard_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_rob_valid |-> in_range(hard_rob_idx) && ((hard_hit & owned_q & ~final_q) != '0));

  a_soft_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_rob_valid |-> in_range(soft_rob_idx) && ((soft_hit & owned_q & ~final_q) != '0));

  a_results_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_rob_valid && soft_rob_valid |-> hard_rob_idx != soft_rob_idx);

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    a_enq_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_rob_enq_valid[s] |-> in_range(dma_rob_enq_idx[s]));

    a_ext_enq_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_rob_ext_enq_valid[s] |-> in_range(dma_rob_ext_enq_idx[s]));
  end

  a_enq_live :
  assert property (@(posedge clk) disable iff (!rst_n) &enq_before_final);

  a_resp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_rob_resp_valid |-> in_range(dma_rob_resp_idx) &&
      ((resp_hit & owned_q) != '0) &&
      (pending_q[dma_rob_resp_idx[ENTRY_W-1:0]] != '0));

  a_enq_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) &enq_within_capacity);

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rob_rec_ready |-> rob_dma_rec_valid);

  a_rewind_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_rob_rewind |-> !dma_rob_rec_ready && !dma_rob_rec_done);

  // Exclusive ownership and numbering
  p_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_fire |-> in_range(rob_entry_idx) && ((alloc_hit & owned_q) == '0));

  p_alloc_seq :
  assert property (@(posedge clk) disable iff (!rst_n) rob_entry_seq == alloc_count_q);

  // Occupancy
  p_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= DEPTH_SEQ);

  p_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_entry_alloc_ready == (in_use != DEPTH_SEQ));

  // Order
  p_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire |-> rob_dma_rec_seq == next_rec_seq_q);

  // Nothing invented, and a record only once its word is done
  p_rec_live :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> rec_hit != '0);

  p_rec_done :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> (rec_hit & ~entry_done) == '0);

  p_rec_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire |-> (rec_hit & ~rec_fields_match) == '0);

  // Nothing lost or duplicated
  p_retire_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_rob_rec_done |-> (retire_hit & taken_q) != '0);

  p_offered :
  assert property (@(posedge clk) disable iff (!rst_n) offered <= in_use);

  // Progress
  p_offer_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    following_ready && !dma_rob_rewind |=> rob_dma_rec_valid && (rob_dma_rec_seq == next_rec_seq_q));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) in_use == DEPTH_SEQ);

  c_reissue :
  cover property (@(posedge clk) disable iff (!rst_n) (rec_hit & taken_q) != '0);

  c_ext_valid_record :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rob_dma_rec_ext_valid);

  c_failed_record :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rob_dma_rec_status == STATUS_FAILED) && ((rec_hit & failed_q) != '0));

endmodule

bind cbt_rob cbt_rob_formal_sva #(
    .NUM_SRC(NUM_SRC)
) u_cbt_rob_formal_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rob_entry_alloc_ready (rob_entry_alloc_ready),
    .entry_rob_alloc_valid (entry_rob_alloc_valid),
    .rob_entry_seq         (rob_entry_seq),
    .rob_entry_idx         (rob_entry_idx),
    .entry_rob_tag         (entry_rob_tag),
    .entry_rob_ext_en      (entry_rob_ext_en),
    .flush_mark            (flush_mark),
    .flush_active          (flush_active),
    .hard_rob_valid        (hard_rob_valid),
    .hard_rob_idx          (hard_rob_result.rob_idx),
    .hard_rob_status       (hard_rob_result.status),
    .soft_rob_valid        (soft_rob_valid),
    .soft_rob_idx          (soft_rob_result.rob_idx),
    .soft_rob_status       (soft_rob_result.status),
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
    .rob_dma_rec_seq       (rob_dma_rec.seq),
    .rob_dma_rec_tag       (rob_dma_rec.tag),
    .rob_dma_rec_status    (rob_dma_rec.status),
    .rob_dma_rec_ext_valid (rob_dma_rec.ext_valid),
    .dma_rob_rec_done      (dma_rob_rec_done),
    .dma_rob_rewind        (dma_rob_rewind)
);

/* verilator lint_on SYNCASYNCNET */
