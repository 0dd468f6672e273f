// Reorder buffer of the 64 words in flight. A word takes the next sequence
// number and its entry at word entry, and the entry then collects the final
// result from the hard or soft path and counts the word's data writes and
// extrinsic chunks that the output DMA has queued and answered. The head
// entry's completion record goes to the DMA once its result is final and none
// of its writes is outstanding, and the entry frees when the DMA reports the
// record answered. A flush marks every entry not yet final, and every entry
// allocated while it runs, to complete ABORTED. A marked entry still waits
// for its result, because the result is what says that no more writes will
// come.
module cbt_rob
  import cbt_pkg::*;
#(
    parameter int unsigned NUM_SRC = 3
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Word entry
    output logic                                         rob_entry_alloc_ready,
    input  logic                                         entry_rob_alloc_valid,
    output logic         [     SEQ_W-1:0]                rob_entry_seq,
    output logic         [ ROB_IDX_W-1:0]                rob_entry_idx,
    input  logic         [     TAG_W-1:0]                entry_rob_tag,
    input  logic         [  CW_IDX_W-1:0]                entry_rob_cw_index,
    input  logic         [PROF_IDX_W-1:0]                entry_rob_profile,
    input  logic         [     SYM_W-1:0]                entry_rob_k,
    input  rec_flags_t                                   entry_rob_flags,
    input  logic         [           2:0]                entry_rob_copies,
    input  logic                                         entry_rob_ext_en,
    // Flush
    input  logic                                         flush_mark,
    input  logic                                         flush_active,
    // Final results
    // The retention slot in a result is not ours to keep
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                         hard_rob_valid,
    input  word_result_t                                 hard_rob_result,
    input  logic                                         soft_rob_valid,
    input  word_result_t                                 soft_rob_result,
    /* verilator lint_on UNUSEDSIGNAL */
    // Statistics and interrupts
    output logic                                         word_ok,
    output logic                                         word_failed,
    output logic                                         word_aborted,
    output logic                                         word_poisoned,
    output logic                                         irq_record,
    output logic                                         irq_failed,
    // Output DMA
    input  logic         [   NUM_SRC-1:0]                dma_rob_enq_valid,
    input  logic         [   NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx,
    input  logic         [   NUM_SRC-1:0]                dma_rob_ext_enq_valid,
    input  logic         [   NUM_SRC-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx,
    input  logic                                         dma_rob_resp_valid,
    input  logic         [ ROB_IDX_W-1:0]                dma_rob_resp_idx,
    input  logic                                         dma_rob_resp_bus_error,
    input  logic                                         dma_rob_resp_poisoned,
    output logic                                         rob_dma_rec_valid,
    input  logic                                         dma_rob_rec_ready,
    output record_t                                      rob_dma_rec,
    input  logic                                         dma_rob_rec_done,
    input  logic                                         dma_rob_rewind
);

  localparam int unsigned COUNT_W = ROB_IDX_W + 1;
  // Two data writes and 2 x 16 extrinsic chunks at most
  localparam int unsigned PENDING_W = 6;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(ROB_DEPTH);

  // Fields taken at allocation
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [CW_IDX_W-1:0]   cw_index;
    logic [PROF_IDX_W-1:0] profile;
    logic [SYM_W-1:0]      k;
    rec_flags_t            flags;
    logic [2:0]            copies;
    logic                  ext_en;
  } entry_info_t;

  // Fields taken from the final result
  typedef struct packed {
    status_e           status;
    path_e             path;
    rec_flags_t        flags;
    logic [SYM_W-1:0]  corrected;
    logic [LIST_W-1:0] list_size;
    logic [PASS_W-1:0] passes;
    logic [ERASE_CNT_W-1:0] erasures;
    logic              erase_limit;
    tp_route_e         tp_route;
    logic [TP_FOUND_W-1:0] tp_found;
  } entry_result_t;

  entry_info_t                   info_q         [ROB_DEPTH];
  entry_result_t                 result_q       [ROB_DEPTH];
  logic          [ROB_DEPTH-1:0] final_q;
  logic          [ROB_DEPTH-1:0] aborted_q;
  logic          [ROB_DEPTH-1:0] entry_aborted;
  logic          [ROB_DEPTH-1:0] bus_error_q;
  logic          [ROB_DEPTH-1:0] poisoned_q;
  logic          [PENDING_W-1:0] pending_q      [ROB_DEPTH];

  logic          [    SEQ_W-1:0] alloc_seq_q;
  logic          [    SEQ_W-1:0] issue_seq_q;
  logic          [    SEQ_W-1:0] retire_seq_q;
  logic          [  COUNT_W-1:0] count_q;
  logic                          alloc_fire;
  logic          [ROB_IDX_W-1:0] alloc_idx;
  entry_info_t                   alloc_info;

  logic          [ROB_IDX_W-1:0] head_idx;
  logic                          head_allocated;
  logic                          head_ready;
  logic                          rec_load;
  entry_info_t                   head_info;
  entry_result_t                 head_result;
  logic                          head_aborted;
  logic                          head_abort_seen;
  status_e                       head_status;
  rec_flags_t                    head_flags;
  record_t                       head_record;
  logic                          rec_valid_q;
  record_t                       rec_q;

  logic          [ROB_IDX_W-1:0] retire_idx;
  logic                          retire_aborted;
  status_e                       retire_status;
  logic                          retire_poisoned;
  logic                          word_poisoned_q;
  logic                          word_ok_q;
  logic                          word_failed_q;
  logic                          word_aborted_q;
  logic                          record_done_q;

  // Allocation

  assign rob_entry_alloc_ready = (count_q != FULL_COUNT);
  assign rob_entry_seq = alloc_seq_q;
  assign rob_entry_idx = alloc_seq_q[ROB_IDX_W-1:0];
  assign alloc_fire = entry_rob_alloc_valid && rob_entry_alloc_ready;
  assign alloc_idx = alloc_seq_q[ROB_IDX_W-1:0];
  assign alloc_info = '{
          tag: entry_rob_tag,
          cw_index: entry_rob_cw_index,
          profile: entry_rob_profile,
          k: entry_rob_k,
          flags: entry_rob_flags,
          copies: entry_rob_copies,
          ext_en: entry_rob_ext_en
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_seq_q  <= '0;
      retire_seq_q <= '0;
      count_q      <= '0;
    end else begin
      if (alloc_fire) begin
        alloc_seq_q <= alloc_seq_q + 1'b1;
      end
      if (dma_rob_rec_done) begin
        retire_seq_q <= retire_seq_q + 1'b1;
      end
      if (alloc_fire != dma_rob_rec_done) begin
        count_q <= alloc_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Entry state

  for (genvar e = 0; e < ROB_DEPTH; e++) begin : g_entry
    logic                 entry_alloc;
    logic                 hard_hit;
    logic                 soft_hit;
    logic                 resp_hit;
    logic [PENDING_W-1:0] enq_hits;

    assign entry_alloc = alloc_fire && (alloc_idx == ROB_IDX_W'(e));
    assign hard_hit    = hard_rob_valid && (hard_rob_result.rob_idx == ROB_IDX_W'(e));
    assign soft_hit    = soft_rob_valid && (soft_rob_result.rob_idx == ROB_IDX_W'(e));
    assign resp_hit    = dma_rob_resp_valid && (dma_rob_resp_idx == ROB_IDX_W'(e));

    always_comb begin
      enq_hits = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (dma_rob_enq_valid[s] && (dma_rob_enq_idx[s] == ROB_IDX_W'(e))) begin
          enq_hits = enq_hits + 1'b1;
        end
        if (dma_rob_ext_enq_valid[s] && (dma_rob_ext_enq_idx[s] == ROB_IDX_W'(e))) begin
          enq_hits = enq_hits + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        final_q[e]     <= 1'b0;
        aborted_q[e]   <= 1'b0;
        bus_error_q[e] <= 1'b0;
        poisoned_q[e]  <= 1'b0;
        pending_q[e]   <= '0;
      end else if (entry_alloc) begin
        final_q[e]     <= 1'b0;
        aborted_q[e]   <= flush_active;
        bus_error_q[e] <= 1'b0;
        poisoned_q[e]  <= 1'b0;
        pending_q[e]   <= '0;
      end else begin
        if (hard_hit || soft_hit) begin
          final_q[e] <= 1'b1;
        end
        // Free entries may be marked too, since allocation clears the mark
        if (flush_mark && !final_q[e]) begin
          aborted_q[e] <= 1'b1;
        end
        if (resp_hit) begin
          bus_error_q[e] <= bus_error_q[e] || dma_rob_resp_bus_error;
          poisoned_q[e]  <= poisoned_q[e] || dma_rob_resp_poisoned;
        end
        if ((enq_hits != '0) || resp_hit) begin
          pending_q[e] <= pending_q[e] + enq_hits - PENDING_W'(resp_hit);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (entry_alloc) begin
        info_q[e] <= alloc_info;
      end
      if (hard_hit) begin
        result_q[e] <= '{
            status: hard_rob_result.status,
            path: hard_rob_result.path,
            flags: hard_rob_result.flags,
            corrected: hard_rob_result.corrected,
            list_size: hard_rob_result.list_size,
            passes: hard_rob_result.passes,
            erasures: hard_rob_result.erasures,
            erase_limit: hard_rob_result.erase_limit,
            tp_route: hard_rob_result.tp_route,
            tp_found: hard_rob_result.tp_found
        };
      end else if (soft_hit) begin
        result_q[e] <= '{
            status: soft_rob_result.status,
            path: soft_rob_result.path,
            flags: soft_rob_result.flags,
            corrected: soft_rob_result.corrected,
            list_size: soft_rob_result.list_size,
            passes: soft_rob_result.passes,
            erasures: soft_rob_result.erasures,
            erase_limit: soft_rob_result.erase_limit,
            tp_route: soft_rob_result.tp_route,
            tp_found: soft_rob_result.tp_found
        };
      end
    end
  end

  // An entry completes ABORTED when marked by a flush or when the
  // scheduler aborted it, unless a write of it failed on the bus
  for (genvar e = 0; e < ROB_DEPTH; e++) begin : g_aborted
    assign entry_aborted[e] = (aborted_q[e] || (result_q[e].status == STATUS_ABORTED))
        && !bus_error_q[e];
  end

  // Record issue, head of the sequence

  assign head_idx = issue_seq_q[ROB_IDX_W-1:0];
  assign head_allocated = (issue_seq_q[COUNT_W-1:0] != alloc_seq_q[COUNT_W-1:0]);
  assign head_ready = head_allocated && final_q[head_idx] && (pending_q[head_idx] == '0);
  assign rec_load = head_ready && (!rec_valid_q || dma_rob_rec_ready);

  assign head_info = info_q[head_idx];
  assign head_result = result_q[head_idx];
  assign head_aborted = entry_aborted[head_idx];

  // A word that a flush or the scheduler aborted has no erasure count of its
  // own, so the record shows 0 even after a bus error made it FAILED
  assign head_abort_seen = aborted_q[head_idx] || (head_result.status == STATUS_ABORTED);

  always_comb begin
    if (head_aborted) begin
      head_status = STATUS_ABORTED;
    end else if (bus_error_q[head_idx] || poisoned_q[head_idx]) begin
      head_status = STATUS_FAILED;
    end else begin
      head_status = head_result.status;
    end
  end

  always_comb begin
    head_flags           = head_info.flags | head_result.flags;
    head_flags.bus_error = head_flags.bus_error || bus_error_q[head_idx];
    head_flags.poisoned  = head_flags.poisoned || poisoned_q[head_idx];
  end

  always_comb begin
    head_record           = '0;
    head_record.seq       = issue_seq_q;
    head_record.tag       = head_info.tag;
    head_record.cw_index  = head_info.cw_index;
    head_record.profile   = head_info.profile;
    head_record.copies    = head_info.copies;
    head_record.status    = head_status;
    head_record.path      = head_result.path;
    head_record.flags     = head_flags;
    head_record.corrected = (head_status == STATUS_OK) ? head_result.corrected : '0;
    head_record.list_size = head_result.list_size;
    head_record.passes    = head_result.passes;
    head_record.k         = head_info.k;
    head_record.ext_valid = (head_status == STATUS_OK) && head_info.ext_en;
    if (!head_abort_seen) begin
      head_record.erasures    = head_result.erasures;
      head_record.erase_limit = head_result.erase_limit;
      head_record.tp_route    = head_result.tp_route;
      head_record.tp_found    = head_result.tp_found;
    end
    if (head_aborted) begin
      head_record.path      = PATH_NONE;
      head_record.flags     = '0;
      head_record.list_size = '0;
      head_record.passes    = '0;
    end
  end

  // A rewind after a halted output drops the record on offer and starts
  // again at the oldest record not yet answered OKAY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_seq_q <= '0;
      rec_valid_q <= 1'b0;
    end else if (dma_rob_rewind) begin
      issue_seq_q <= retire_seq_q;
      rec_valid_q <= 1'b0;
    end else begin
      if (rec_load) begin
        issue_seq_q <= issue_seq_q + 1'b1;
      end
      if (rec_load || dma_rob_rec_ready) begin
        rec_valid_q <= rec_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_load) begin
      rec_q <= head_record;
    end
  end

  assign rob_dma_rec_valid = rec_valid_q;
  assign rob_dma_rec = rec_q;

  // Retirement at the record's OKAY

  assign retire_idx = retire_seq_q[ROB_IDX_W-1:0];
  assign retire_aborted = entry_aborted[retire_idx];

  always_comb begin
    if (retire_aborted) begin
      retire_status = STATUS_ABORTED;
    end else if (bus_error_q[retire_idx] || poisoned_q[retire_idx]) begin
      retire_status = STATUS_FAILED;
    end else begin
      retire_status = result_q[retire_idx].status;
    end
  end

  // An ABORTED record carries no flags
  assign retire_poisoned = !retire_aborted &&
      (info_q[retire_idx].flags.poisoned || result_q[retire_idx].flags.poisoned ||
       poisoned_q[retire_idx]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ok_q      <= 1'b0;
      word_failed_q  <= 1'b0;
      word_aborted_q <= 1'b0;
      word_poisoned_q <= 1'b0;
      record_done_q  <= 1'b0;
    end else begin
      record_done_q  <= dma_rob_rec_done;
      word_ok_q      <= dma_rob_rec_done && (retire_status == STATUS_OK);
      word_failed_q  <= dma_rob_rec_done && (retire_status == STATUS_FAILED);
      word_aborted_q <= dma_rob_rec_done && (retire_status == STATUS_ABORTED);
      word_poisoned_q <= dma_rob_rec_done && retire_poisoned;
    end
  end

  assign word_ok      = word_ok_q;
  assign word_failed  = word_failed_q;
  assign word_aborted = word_aborted_q;
  assign word_poisoned = word_poisoned_q;
  assign irq_record   = record_done_q;
  assign irq_failed   = word_failed_q;

endmodule
