// Assertions for cbt_correct
module cbt_correct_sva
  import cbt_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       chien_correct_valid,
    input logic                       chien_correct_ready,
    input logic                       ring_start,
    input logic                       entry_hbuf_wr_en,
    input logic                       entry_hbuf_wr_ring,
    input logic     [HARD_SLOT_W-1:0] entry_hbuf_wr_slot,
    input logic     [HARD_RING_W-1:0] entry_hbuf_wr_addr,
    input logic                       hbuf_read_enable,
    input logic                       hbuf_read_ring,
    input logic     [HARD_SLOT_W-1:0] hbuf_read_slot,
    input logic     [HARD_RING_W-1:0] hbuf_read_address,
    input logic                       revert,
    input logic                       correct_ret_rd_en,
    input logic                       ret_correct_rd_valid,
    input logic                       correct_dma_valid,
    input logic                       correct_dma_ready,
    input logic     [      SYM_W-1:0] correct_dma_byte,
    input logic                       correct_dma_last,
    input logic     [      SEQ_W-1:0] correct_dma_seq,
    input logic     [  ROB_IDX_W-1:0] correct_dma_rob_idx,
    input logic                       correct_ext_valid,
    input logic                       correct_ext_ready,
    input ext_sym_t                   correct_ext_data,
    input logic                       correct_ext_last,
    input logic     [      SEQ_W-1:0] correct_ext_seq,
    input logic     [  ROB_IDX_W-1:0] correct_ext_rob_idx,
    input logic                       correct_rob_valid,
    input logic     [  ROB_IDX_W-1:0] correct_rob_rob_idx,
    input status_e                    correct_rob_status,
    input path_e                      correct_rob_path,
    input logic                       correct_rob_poisoned,
    input logic                       correct_rob_screened,
    input logic     [      SYM_W-1:0] correct_rob_corrected,
    input logic     [ERASE_CNT_W-1:0] correct_rob_erasures,
    input logic                       correct_esc_valid,
    input logic                       correct_esc_ready,
    input esc_req_t                   correct_esc_req,
    input logic                       correct_entry_credit_valid,
    input logic                       correct_entry_ring_valid,
    input logic     [      POS_W-1:0] correct_entry_ring_count,
    input logic                       word_escalated,
    input logic                       dma_push_fire,
    input logic                       dma_push_last,
    input logic                       ext_push_fire,
    input logic                       ext_push_last,
    input logic     [      POS_W-1:0] push_index,
    input logic                       push_ext_en,
    input logic                       item_push,
    input logic                       item_push_ready,
    input logic                       item_pop,
    input logic                       word_valid,
    input logic                       read_retry,
    input logic                       error_hit,
    input logic                       value_known,
    input logic                       root_left,
    input logic                       root_wait,
    input logic                       decide,
    input logic     [       NK_W-1:0] decide_count
);

  localparam int unsigned OPEN_W = 4;
  localparam int unsigned ROB_SLOTS = 1 << ROB_IDX_W;
  localparam int unsigned BOUND_W = NK_W + ERASE_CNT_W + 1;

  // Words taken from the Chien stage and not yet given back as a credit, and
  // those of them that hold ring entries
  logic [OPEN_W-1:0] open_words_q;
  logic [OPEN_W-1:0] open_ring_q;

  // Next index each output expects, and the lasts taken per reorder entry
  logic [POS_W-1:0] data_next_q;
  logic [POS_W-1:0] ext_next_q;
  logic [ROB_SLOTS-1:0] data_taken_q;
  logic [ROB_SLOTS-1:0] ext_taken_q;
  logic outcome;
  logic [ROB_IDX_W-1:0] outcome_idx;
  logic data_last_take;
  logic ext_last_take;

  assign outcome = correct_rob_valid || word_escalated;
  assign outcome_idx = correct_esc_req.ctx.rob_idx;
  assign data_last_take = correct_dma_valid && correct_dma_ready && correct_dma_last;
  assign ext_last_take = correct_ext_valid && correct_ext_ready && correct_ext_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_next_q  <= '0;
      ext_next_q   <= '0;
      data_taken_q <= '0;
      ext_taken_q  <= '0;
    end else begin
      if (dma_push_fire) begin
        data_next_q <= dma_push_last ? '0 : data_next_q + 1'b1;
      end
      if (ext_push_fire) begin
        ext_next_q <= ext_push_last ? '0 : ext_next_q + 1'b1;
      end
      for (int unsigned i = 0; i < ROB_SLOTS; i++) begin
        if (outcome && outcome_idx == ROB_IDX_W'(i)) begin
          data_taken_q[i] <= 1'b0;
          ext_taken_q[i]  <= 1'b0;
        end else begin
          if (data_last_take && correct_dma_rob_idx == ROB_IDX_W'(i)) begin
            data_taken_q[i] <= 1'b1;
          end
          if (ext_last_take && correct_ext_rob_idx == ROB_IDX_W'(i)) begin
            ext_taken_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_words_q <= '0;
      open_ring_q  <= '0;
    end else begin
      open_words_q <= open_words_q + OPEN_W'(chien_correct_valid && chien_correct_ready)
          - OPEN_W'(correct_entry_credit_valid || correct_entry_ring_valid);
      open_ring_q <= open_ring_q + OPEN_W'(ring_start) - OPEN_W'(correct_entry_ring_valid);
    end
  end

  // Ring of the hard word buffer. An entry is held from its write until the
  // ring credit of its word comes back, and credits come back in ring order.
  // Reads and writes each step one entry at a time, apart from the entries
  // that a restart from the retention store leaves unread.
  logic                   ring_write;
  logic                   ring_read;
  logic [HARD_RING_W-1:0] ring_write_address;
  logic [HARD_RING_W-1:0] ring_read_address;
  logic [  HARD_RING-1:0] ring_held_q;
  logic [HARD_RING_W-1:0] ring_return_q;
  logic [HARD_RING_W-1:0] ring_write_last_q;
  logic [HARD_RING_W-1:0] ring_read_last_q;
  logic                   ring_written_q;
  logic                   ring_read_q;
  logic                   ring_skip_q;

  assign ring_write         = entry_hbuf_wr_en && entry_hbuf_wr_ring;
  assign ring_read          = hbuf_read_enable && hbuf_read_ring;
  assign ring_write_address = entry_hbuf_wr_addr;
  assign ring_read_address  = hbuf_read_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_held_q       <= '0;
      ring_return_q     <= '0;
      ring_write_last_q <= '0;
      ring_read_last_q  <= '0;
      ring_written_q    <= 1'b0;
      ring_read_q       <= 1'b0;
      ring_skip_q       <= 1'b0;
    end else begin
      if (correct_entry_ring_valid) begin
        for (int unsigned i = 0; i < HARD_RING_N; i++) begin
          if (POS_W'(i) < correct_entry_ring_count) begin
            ring_held_q[ring_return_q + HARD_RING_W'(i)] <= 1'b0;
          end
        end
        ring_return_q <= ring_return_q + HARD_RING_W'(correct_entry_ring_count);
      end
      if (ring_write) begin
        ring_held_q[ring_write_address] <= 1'b1;
        ring_write_last_q               <= ring_write_address;
        ring_written_q                  <= 1'b1;
      end
      if (ring_read) begin
        ring_read_last_q <= ring_read_address;
        ring_read_q      <= 1'b1;
        ring_skip_q      <= 1'b0;
      end else if (revert) begin
        ring_skip_q <= 1'b1;
      end
    end
  end

  // Errata count of the word last decided. Its result and escalation
  // request carry the rest of the bound.
  logic [NK_W-1:0] decided_count_q;
  logic [BOUND_W-1:0] ok_twice_count;
  logic [BOUND_W-1:0] ok_reach;

  always_ff @(posedge clk) begin
    if (decide) begin
      decided_count_q <= decide_count;
    end
  end

  assign ok_twice_count = BOUND_W'(decided_count_q) << 1;
  assign ok_reach = BOUND_W'(correct_esc_req.ctx.hdr.prof.nk) + BOUND_W'(correct_rob_erasures);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  a_dma_stable :
  assert property (correct_dma_valid && !correct_dma_ready |=> correct_dma_valid && $stable(
      correct_dma_byte
  ) && $stable(
      correct_dma_last
  ) && $stable(
      correct_dma_seq
  ) && $stable(
      correct_dma_rob_idx
  ));

  a_ext_stable :
  assert property (correct_ext_valid && !correct_ext_ready |=> correct_ext_valid && $stable(
      correct_ext_data
  ) && $stable(
      correct_ext_last
  ) && $stable(
      correct_ext_seq
  ) && $stable(
      correct_ext_rob_idx
  ));

  a_esc_stable :
  assert property (correct_esc_valid && !correct_esc_ready |=> correct_esc_valid && $stable(
      correct_esc_req
  ));

  // Retention reads are answered in the next cycle
  a_retention_answer :
  assert property (correct_ret_rd_en |=> ret_correct_rd_valid);

  a_retention_unasked :
  assert property (!correct_ret_rd_en |=> !ret_correct_rd_valid);

  // The first run of a word reads the hard word buffer alone
  a_retention_only_in_retry :
  assert property (correct_ret_rd_en |-> read_retry);

  // A value is applied only once written, and a symbol waits only for a root
  a_value_written :
  assert property (item_pop && error_hit |-> value_known);

  a_wait_for_root :
  assert property (root_wait |-> root_left && !item_pop);

  // Buffer banks and queues
  a_bank_free :
  assert property (entry_hbuf_wr_en && !entry_hbuf_wr_ring && hbuf_read_enable && !hbuf_read_ring
      |-> entry_hbuf_wr_slot != hbuf_read_slot);

  a_ring_write_free :
  assert property (ring_write |-> !ring_held_q[ring_write_address]);

  a_ring_read_held :
  assert property (ring_read |-> ring_held_q[ring_read_address]);

  a_ring_return_held :
  assert property (correct_entry_ring_valid
      |-> ring_held_q[ring_return_q] && correct_entry_ring_count != '0
          && correct_entry_ring_count <= POS_W'(HARD_RING_N));

  a_ring_write_order :
  assert property (ring_write && ring_written_q
      |-> ring_write_address == ring_write_last_q + 1'b1);

  a_ring_read_order :
  assert property (ring_read && ring_read_q && !ring_skip_q
      |-> ring_read_address == ring_read_last_q + 1'b1);

  a_item_room :
  assert property (item_push |-> item_push_ready);

  a_item_has_word :
  assert property (item_pop |-> word_valid);

  // Every byte and extrinsic symbol of a word once, in order
  a_data_in_order :
  assert property (dma_push_fire |-> push_index == data_next_q);

  a_ext_in_order :
  assert property (ext_push_fire |-> push_index == ext_next_q && push_ext_en);

  // An outcome only after its word's last byte and last symbol were taken
  a_outcome_word :
  assert property (correct_rob_valid |-> correct_rob_rob_idx == outcome_idx);

  a_outcome_after_data :
  assert property (outcome |-> data_taken_q[outcome_idx]);

  a_outcome_after_ext :
  assert property (outcome && correct_esc_req.ctx.hdr.prof.user.ext_en
      |-> ext_taken_q[outcome_idx]);

  a_ext_only_enabled :
  assert property (outcome && !correct_esc_req.ctx.hdr.prof.user.ext_en
      |-> !ext_taken_q[outcome_idx]);

  // Outcomes and credits
  a_one_outcome :
  assert property (correct_rob_valid |-> !word_escalated);

  a_esc_not_ok_path :
  assert property (correct_esc_valid
      |-> !correct_esc_req.ctx.hdr.incomplete && !correct_esc_req.flags.poisoned);

  a_esc_within_erase_limit :
  assert property (correct_esc_valid && correct_esc_req.ctx.hdr.prof.user.erase_en
      |-> correct_esc_req.erasures <= ERASE_CNT_W'(correct_esc_req.ctx.hdr.prof.user.erase_max));

  a_ok_within_bound :
  assert property (correct_rob_valid && correct_rob_status == STATUS_OK
      |-> ok_twice_count <= ok_reach);

  a_ok_within_erase_limit :
  assert property (correct_rob_valid && correct_rob_status == STATUS_OK
      && correct_esc_req.ctx.hdr.prof.user.erase_en
      |-> correct_rob_erasures <= ERASE_CNT_W'(correct_esc_req.ctx.hdr.prof.user.erase_max));

  a_corrected_only_ok :
  assert property (correct_rob_valid
      && correct_rob_status != STATUS_OK |-> correct_rob_corrected == '0);

  a_ok_is_hard_and_clean :
  assert property (correct_rob_valid
      && correct_rob_status == STATUS_OK
      |-> correct_rob_path == PATH_HARD && !correct_rob_poisoned
      && !correct_rob_screened);

  a_credit_once :
  assert property ((correct_entry_credit_valid || correct_entry_ring_valid) |-> open_words_q != '0);

  // A ring word gives its entries back once, after its last run
  a_ring_credit_once :
  assert property (correct_entry_ring_valid |-> open_ring_q != '0);

  a_credit_one_kind :
  assert property (!(correct_entry_credit_valid && correct_entry_ring_valid));

endmodule

bind cbt_correct cbt_correct_sva u_cbt_correct_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .chien_correct_valid       (chien_correct_valid),
    .chien_correct_ready       (chien_correct_ready),
    .ring_start                (r_start && start_ring),
    .entry_hbuf_wr_en          (entry_hbuf_wr_en),
    .entry_hbuf_wr_ring        (entry_hbuf_wr_ring),
    .entry_hbuf_wr_slot        (entry_hbuf_wr_slot),
    .entry_hbuf_wr_addr        (entry_hbuf_wr_addr[HARD_RING_W-1:0]),
    .hbuf_read_enable          (r_issue && !issue_retry),
    .hbuf_read_ring            (issue_ring),
    .hbuf_read_slot            (issue_hard_slot),
    .hbuf_read_address         (issue_ring_address),
    .revert                    (revert),
    .correct_ret_rd_en         (correct_ret_rd_en),
    .ret_correct_rd_valid      (ret_correct_rd_valid),
    .correct_dma_valid         (correct_dma_valid),
    .correct_dma_ready         (correct_dma_ready),
    .correct_dma_byte          (correct_dma_byte),
    .correct_dma_last          (correct_dma_last),
    .correct_dma_seq           (correct_dma_seq),
    .correct_dma_rob_idx       (correct_dma_rob_idx),
    .correct_ext_valid         (correct_ext_valid),
    .correct_ext_ready         (correct_ext_ready),
    .correct_ext_data          (correct_ext_data),
    .correct_ext_last          (correct_ext_last),
    .correct_ext_seq           (correct_ext_seq),
    .correct_ext_rob_idx       (correct_ext_rob_idx),
    .correct_rob_valid         (correct_rob_valid),
    .correct_rob_rob_idx       (correct_rob_result.rob_idx),
    .correct_rob_status        (correct_rob_result.status),
    .correct_rob_path          (correct_rob_result.path),
    .correct_rob_poisoned      (correct_rob_result.flags.poisoned),
    .correct_rob_screened      (correct_rob_result.flags.screened),
    .correct_rob_corrected     (correct_rob_result.corrected),
    .correct_rob_erasures      (correct_rob_result.erasures),
    .correct_esc_valid         (correct_esc_valid),
    .correct_esc_ready         (correct_esc_ready),
    .correct_esc_req           (correct_esc_req),
    .correct_entry_credit_valid(correct_entry_credit_valid),
    .correct_entry_ring_valid  (correct_entry_ring_valid),
    .correct_entry_ring_count  (correct_entry_ring_count),
    .word_escalated            (word_escalated),
    .dma_push_fire             (dma_push && dma_push_ready),
    .dma_push_last             (dma_beat.last),
    .ext_push_fire             (ext_push && ext_push_ready),
    .ext_push_last             (item.last),
    .push_index                (item.index),
    .push_ext_en               (word.ctx.hdr.prof.user.ext_en),
    .item_push                 (item_push),
    .item_push_ready           (item_push_ready),
    .item_pop                  (d_go),
    .word_valid                (word_valid),
    .read_retry                (issue_retry),
    .error_hit                 (error_hit),
    .value_known               (value_known),
    .root_left                 (root_left),
    .root_wait                 (root_wait),
    .decide                    (d_go && item.last),
    .decide_count              (word.count)
);
