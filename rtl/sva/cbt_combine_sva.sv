// Checks for cbt_combine

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_combine_sva
  import cbt_pkg::*;
#(
    parameter int unsigned SLOTS       = 4,
    parameter int unsigned WORD_ADDR_W = 10
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        buffer_combine_desc_valid,
    input logic                                        combine_buffer_desc_ready,
    input logic                                        desc_in_ready,
    input logic                                        desc_head_valid,
    input logic                                        head_length_error,
    input logic      [BEAT_CNT_W-1:0]                  head_beats,
    input logic      [   DEPTH_W-1:0]                  head_depth,
    input logic      [     POS_W-1:0]                  head_n,
    input logic                                        buffer_combine_valid,
    input logic                                        combine_buffer_ready,
    input logic                                        buffer_combine_frame_last,
    input logic                                        buffer_combine_last,
    input logic                                        stream_active_q,
    input logic                                        stream_deferred,
    input logic                                        write_behind,
    input logic                                        judge,
    input logic                                        judge_reads,
    input logic      [           1:0]                  hit_slot,
    input logic                                        prefetch_q,
    input logic      [           1:0]                  prefetch_slot_q,
    input logic                                        replay_start,
    input logic                                        stream_read_start,
    input logic                                        stream_read_ready,
    input logic                                        evict_ahead_q,
    input logic      [           1:0]                  evict_ahead_slot_q,
    input logic      [           1:0]                  order_head_slot,
    input logic                                        comb_entry_valid,
    input logic                                        comb_entry_ready,
    input sym_llr_t                                    comb_entry_llr,
    input logic                                        comb_entry_first,
    input logic                                        comb_entry_last,
    input logic                                        comb_entry_poison,
    input word_hdr_t                                   comb_entry_hdr,
    input logic                                        combine_idle,
    input logic                                        flush_drain,
    input logic      [     SLOTS-1:0]                  resident_q,
    input logic      [     SLOTS-1:0][      TAG_W-1:0] resident_tags,
    input logic      [     SLOTS-1:0]                  drain_pending_q,
    input logic      [     SLOTS-1:0]                  slot_writing,
    input logic      [     SLOTS-1:0]                  ram_read,
    input logic      [     SLOTS-1:0]                  ram_write,
    input logic      [     SLOTS-1:0][WORD_ADDR_W-1:0] ram_address,
    input logic                                        replay_active_q,
    input logic      [           1:0]                  replay_slot_q,
    input logic      [ WORD_ADDR_W:0]                  replay_done_words,
    input logic                                        replay_reader_active,
    input logic                                        order_push,
    input logic                                        order_in_replay,
    input logic      [           1:0]                  order_in_slot,
    input logic                                        order_in_ready,
    input logic      [           3:0]                  order_count,
    input logic                                        write_push,
    input logic                                        write_in_ready,
    input logic                                        slot_release,
    input logic      [           1:0]                  slot_release_slot,
    input logic                                        copy_late,
    input logic                                        copy_duplicate,
    input logic                                        copy_profile_mismatch,
    input logic                                        slot_evicted,
    input logic                                        slot_timeout,
    input logic                                        drop_event,
    input logic      [           1:0]                  parity_errors
);

  logic [POS_W-1:0] word_symbols_q;
  logic             word_open_q;

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        comb_entry_valid,
        combine_buffer_desc_ready,
        combine_buffer_ready,
        combine_idle,
        copy_late,
        copy_duplicate,
        copy_profile_mismatch,
        slot_evicted,
        slot_timeout,
        drop_event,
        parity_errors
      }
  ));

  // Queues never overflow
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_combine_desc_valid && combine_buffer_desc_ready |-> desc_in_ready);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_in_ready);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_in_ready);

  // At most one replay per slot and the frame in read-out wait for word entry
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) <= SLOTS + 1);

  // Symbols arrive only behind their descriptor, and a frame ends on a word end
  a_symbol_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_combine_valid |-> desc_head_valid || stream_active_q);

  a_frame_last_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_combine_valid && buffer_combine_frame_last |-> buffer_combine_last);

  // A frame without the length-error flag has exactly D x n beats
  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_head_valid && !head_length_error
        |-> head_beats == BEAT_CNT_W'(head_depth) * BEAT_CNT_W'(head_n));

  // No two resident slots hold one tag
  for (genvar first = 0; first < SLOTS; first++) begin : g_tag_first
    for (genvar second = first + 1; second < SLOTS; second++) begin : g_tag_second
      a_unique_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
        resident_q[first] && resident_q[second]
            |-> resident_tags[first] != resident_tags[second]);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    // One access per slot RAM per cycle
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(ram_read[slot] && ram_write[slot]));

    // New content written into a slot with a replay pending stays behind the
    // replay's reads
    a_write_behind_replay :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_write[slot] && drain_pending_q[slot] && write_behind
          |-> replay_active_q && (32'(replay_slot_q) == slot)
              && ({1'b0, ram_address[slot]} < replay_done_words));
  end

  // A slot is released only with its writes done and no older replay pending,
  // so the replay's copy of its state is never overwritten
  a_release_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_release |-> !slot_writing[slot_release_slot] && !drain_pending_q[slot_release_slot]);

  a_replay_push_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_push && order_in_replay |-> !drain_pending_q[order_in_slot]);

  // A read-ahead is only ever for an add of the same slot
  a_read_ahead_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
    judge && prefetch_q |-> judge_reads && (hit_slot == prefetch_slot_q));

  // A read-out starts only once the previous one has issued its last read
  a_stream_read_start :
  assert property (@(posedge clk) disable iff (!rst_n) stream_read_start |-> stream_read_ready);

  // An eviction read ahead is replayed from the slot that was read
  a_evict_ahead_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_start && evict_ahead_q |-> order_head_slot == evict_ahead_slot_q);

  c_evict_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) replay_start && evict_ahead_q);

  // Timeouts stop while flushing
  a_no_timeout_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_drain |=> !slot_timeout);

  // Idle means nothing held
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    combine_idle |-> (resident_q == '0) && !comb_entry_valid && !replay_active_q);

  // Word framing towards word entry: n symbols from first to last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_open_q    <= 1'b0;
      word_symbols_q <= '0;
    end else if (comb_entry_valid && comb_entry_ready) begin
      word_open_q    <= !comb_entry_last;
      word_symbols_q <= comb_entry_first ? POS_W'(1) : word_symbols_q + 1'b1;
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_entry_valid |-> (comb_entry_first == !word_open_q));

  a_word_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_entry_valid && comb_entry_last
        |-> (comb_entry_first ? POS_W'(1) : word_symbols_q + 1'b1) == comb_entry_hdr.prof.user.n);

  a_header_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_entry_valid && comb_entry_first |-> !$isunknown(
      comb_entry_hdr
  ));

  // Handshake
  a_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_entry_valid && !comb_entry_ready
        |=> comb_entry_valid && $stable(
      comb_entry_llr
  ) && $stable(
      comb_entry_hdr
  ) && $stable(
      {comb_entry_first, comb_entry_last, comb_entry_poison}
  ));

  c_evicted :
  cover property (@(posedge clk) disable iff (!rst_n) slot_evicted);

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) slot_timeout);

  c_write_behind :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ram_write & drain_pending_q) != '0 && replay_reader_active);

  c_read_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) judge && prefetch_q);

  c_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) stream_deferred && stream_active_q);

  c_combined_word :
  cover property (@(posedge clk) disable iff (!rst_n)
    comb_entry_valid && comb_entry_first && (comb_entry_hdr.copies == 2'd3));

endmodule

bind cbt_combine cbt_combine_sva u_cbt_combine_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .buffer_combine_desc_valid(buffer_combine_desc_valid),
    .combine_buffer_desc_ready(combine_buffer_desc_ready),
    .desc_in_ready            (desc_in_ready),
    .desc_head_valid          (desc_head_valid),
    .head_length_error        (desc_head.length_error),
    .head_beats               (desc_head.beats),
    .head_depth               (desc_head.prof.user.depth),
    .head_n                   (desc_head.prof.user.n),
    .buffer_combine_valid     (buffer_combine_valid),
    .combine_buffer_ready     (combine_buffer_ready),
    .buffer_combine_frame_last(buffer_combine_frame_last),
    .buffer_combine_last      (buffer_combine_last),
    .stream_active_q          (stream_active_q),
    .stream_deferred          (stream_deferred),
    .write_behind             (write_head_behind),
    .judge                    (judge),
    .judge_reads              (judge_reads),
    .hit_slot                 (hit_slot),
    .prefetch_q               (prefetch_q),
    .prefetch_slot_q          (prefetch_slot_q),
    .replay_start             (replay_start),
    .stream_read_start        (stream_read_start),
    .stream_read_ready        (stream_read_ready),
    .evict_ahead_q            (evict_ahead_q),
    .evict_ahead_slot_q       (evict_ahead_slot_q),
    .order_head_slot          (order_head.slot),
    .comb_entry_valid         (comb_entry_valid),
    .comb_entry_ready         (comb_entry_ready),
    .comb_entry_llr           (comb_entry_llr),
    .comb_entry_first         (comb_entry_first),
    .comb_entry_last          (comb_entry_last),
    .comb_entry_poison        (comb_entry_poison),
    .comb_entry_hdr           (comb_entry_hdr),
    .combine_idle             (combine_idle),
    .flush_drain              (flush_drain),
    .resident_q               (resident_q),
    .resident_tags            ({meta_q[3].tag, meta_q[2].tag, meta_q[1].tag, meta_q[0].tag}),
    .drain_pending_q          (drain_pending_q),
    .slot_writing             (slot_writing),
    .ram_read                 (ram_read),
    .ram_write                (ram_write),
    .ram_address              (ram_address),
    .replay_active_q          (replay_active_q),
    .replay_slot_q            (replay_slot_q),
    .replay_done_words        (replay_done_words),
    .replay_reader_active     (replay_reader_active),
    .order_push               (order_push),
    .order_in_replay          (order_in.replay),
    .order_in_slot            (order_in.slot),
    .order_in_ready           (order_in_ready),
    .order_count              (order_count),
    .write_push               (write_push),
    .write_in_ready           (write_in_ready),
    .slot_release             (slot_release),
    .slot_release_slot        (slot_release_slot),
    .copy_late                (copy_late),
    .copy_duplicate           (copy_duplicate),
    .copy_profile_mismatch    (copy_profile_mismatch),
    .slot_evicted             (slot_evicted),
    .slot_timeout             (slot_timeout),
    .drop_event               (drop_event),
    .parity_errors            (parity_errors)
);

/* verilator lint_on SYNCASYNCNET */
