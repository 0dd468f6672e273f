// Combining store. Frames are judged in read-out order: a single copy passes
// to word entry, copy 0 opens one of four slots, later copies are added into
// their tag's slot at one symbol per cycle (a RAM word holds two symbols, so a
// pair costs one read and one write), and the rest are dropped. Releases reach
// word entry in the order they were decided, either streamed while the last
// copy is added or replayed from the slot, and a copy 0 that takes a slot
// still being replayed writes behind the replay's reads.
module cbt_combine
  import cbt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Frames in read-out order
    input  logic                           buffer_combine_desc_valid,
    output logic                           combine_buffer_desc_ready,
    input  frame_desc_t                    buffer_combine_desc,
    // Symbols
    input  logic                           buffer_combine_valid,
    output logic                           combine_buffer_ready,
    input  logic        [SOFT_TDATA_W-1:0] buffer_combine_llr,
    input  logic                           buffer_combine_poison,
    input  logic                           buffer_combine_first,
    input  logic                           buffer_combine_last,
    input  logic                           buffer_combine_frame_last,
    input  logic        [    CW_IDX_W-1:0] buffer_combine_cw_index,
    input  logic                           buffer_combine_incomplete,
    // Word entry
    output logic                           comb_entry_valid,
    input  logic                           comb_entry_ready,
    output sym_llr_t                       comb_entry_llr,
    output logic                           comb_entry_first,
    output logic                           comb_entry_last,
    output logic                           comb_entry_poison,
    output word_hdr_t                      comb_entry_hdr,
    // Control
    input  logic        [            23:0] comb_timeout,
    input  logic                           flush_drain,
    output logic                           combine_idle,
    // Events
    output logic                           copy_late,
    output logic                           copy_duplicate,
    output logic                           copy_profile_mismatch,
    output logic                           slot_evicted,
    output logic                           slot_timeout,
    output logic                           drop_event,
    output logic        [             1:0] parity_errors
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned WORD_ADDR_W = BEAT_IDX_W - 1;
  localparam int unsigned SUBBANKS = 4;
  localparam int unsigned SUBBANK_W = 2;
  localparam int unsigned SUB_ADDR_W = WORD_ADDR_W - SUBBANK_W;
  localparam int unsigned SUB_DEPTH = 1 << SUB_ADDR_W;
  localparam int unsigned RELEASED_TAGS = 16;
  localparam int unsigned RELEASED_W = 4;
  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned WRITE_DEPTH = 6;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned FRAME_W = 2;
  localparam int unsigned TIMEOUT_W = 24;

  // One symbol in a slot, and the pair word that the RAM holds
  typedef struct packed {
    logic     poison;
    sym_llr_t llr;
  } slot_sym_t;

  typedef slot_sym_t [1:0] slot_word_t;

  localparam int unsigned SLOT_WORD_W = $bits(slot_word_t);

  typedef enum logic [2:0] {
    MODE_DROP       = 3'd0,
    MODE_PASS       = 3'd1,
    MODE_OPEN       = 3'd2,
    MODE_ADD        = 3'd3,
    MODE_ADD_LAST   = 3'd4,
    MODE_ADD_DEFER  = 3'd5,
    MODE_PASS_DEFER = 3'd6
  } mode_e;

  // What a slot holds while resident, and again while it is replayed
  typedef struct packed {
    prof_snap_t            prof;
    logic [TAG_W-1:0]      tag;
    logic [COPY_W-1:0]     copies;
    logic                  length_error;
    logic [DEPTH_MAX-1:0]  incomplete;
    logic [BEAT_IDX_W-1:0] last_symbol;
  } slot_meta_t;

  // Release order towards word entry
  typedef struct packed {
    logic              replay;
    logic [SLOT_W-1:0] slot;
  } release_t;

  typedef struct packed {
    word_hdr_t hdr;
    sym_llr_t  llr;
    logic      poison;
    logic      first;
    logic      last;
  } out_item_t;

  // Frame queue
  logic                                             desc_head_valid;
  logic                                             desc_pop;
  logic        [ DESC_COUNT_W-1:0]                  desc_count;
  // Partly read here, the rest by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t                                      desc_head;
  logic                                             replay_reader_active;
  logic                                             replay_read_ready;
  logic                                             replay_read_tag;
  logic                                             desc_in_ready;
  logic                                             order_in_ready;
  logic                                             write_in_ready;
  logic                                             writes_older;
  logic                                             write_push;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot state
  logic        [        SLOTS-1:0]                  resident_q;
  slot_meta_t  [        SLOTS-1:0]                  meta_q;
  logic        [        SLOTS-1:0][      SLOTS-1:0] seen_q;
  logic        [        SLOTS-1:0][  TIMEOUT_W-1:0] age_q;
  logic        [        SLOTS-1:0][      SLOTS-1:0] older_q;
  logic        [        SLOTS-1:0]                  drain_pending_q;
  slot_meta_t  [        SLOTS-1:0]                  drain_meta_q;

  // Released tags
  logic        [RELEASED_TAGS-1:0]                  released_valid_q;
  logic        [RELEASED_TAGS-1:0][      TAG_W-1:0] released_tag_q;
  logic        [   RELEASED_W-1:0]                  released_next_q;
  logic                                             released_insert;
  logic        [        TAG_W-1:0]                  released_insert_tag;
  logic                                             released_hit;

  // Judgment
  logic        [        SLOTS-1:0]                  hit_vector;
  logic        [        SLOTS-1:0]                  snap_match;
  logic                                             hit;
  logic        [       SLOT_W-1:0]                  hit_slot;
  logic        [        SLOTS-1:0]                  oldest_vector;
  logic        [       SLOT_W-1:0]                  oldest_slot;
  logic                                             oldest_valid;
  logic        [       SLOT_W-1:0]                  open_slot;
  logic                                             open_evict;
  logic                                             open_blocked;
  logic        [       SLOT_W-1:0]                  clean_slot;
  logic                                             clean_valid;
  logic                                             order_ahead;
  mode_e                                            judge_mode;
  logic                                             judge_ready;
  logic                                             judge;
  logic                                             judge_late;
  logic                                             judge_duplicate;
  logic                                             judge_mismatch;
  logic        [   BEAT_IDX_W-1:0]                  judge_last_symbol;
  logic                                             judge_reads;
  logic                                             judge_release_wait;

  // Timeout and flush releases
  logic        [        SLOTS-1:0]                  slot_writing;
  logic        [        SLOTS-1:0]                  slot_content_writing;
  logic        [        SLOTS-1:0]                  timeout_due;
  logic                                             timeout_fire;
  logic        [       SLOT_W-1:0]                  timeout_slot;
  logic                                             flush_fire;
  logic                                             slot_release;
  logic        [       SLOT_W-1:0]                  slot_release_slot;

  // Release order
  logic                                             order_push;
  release_t                                         order_in;
  logic                                             order_head_valid;
  release_t                                         order_head;
  logic                                             order_pop;
  logic        [ORDER_COUNT_W-1:0]                  order_count;
  logic                                             order_space;

  // Frame stream
  logic                                             stream_active_q;
  logic                                             stream_deferred;
  mode_e                                            stream_mode_q;
  logic        [       SLOT_W-1:0]                  stream_slot_q;
  word_hdr_t                                        stream_hdr_q;
  logic        [    DEPTH_MAX-1:0]                  stream_incomplete_q;
  logic        [   BEAT_IDX_W-1:0]                  stream_index_q;
  logic        [      FRAME_W-1:0]                  stream_frame_q;
  logic                                             stream_behind;
  logic                                             stream_reads;
  logic                                             stream_writes;
  logic                                             stream_outputs;
  logic                                             stream_take;
  logic                                             stream_ending;
  logic                                             stream_emit;
  sym_llr_t                                         stream_in_llr;
  slot_sym_t                                        stream_operand;
  slot_sym_t                                        stream_sum;
  logic                                             stream_word_end;

  // Write path
  logic                                             write_head_valid;
  logic        [       SLOT_W-1:0]                  write_head_slot;
  logic        [  WORD_ADDR_W-1:0]                  write_head_address;
  slot_word_t                                       write_head_data;
  logic                                             write_head_behind;
  logic        [WRITE_COUNT_W-1:0]                  write_count;
  logic                                             write_allowed;
  logic                                             write_issue;
  logic                                             writes_idle;
  logic        [        SLOTS-1:0]                  writes_pending;
  logic        [        SLOTS-1:0]                  writes_content_pending;
  logic        [        SLOTS-1:0]                  writes_behind_pending;
  logic                                             writes_read_blocked;

  // Readers
  logic                                             stream_read_request;
  logic        [       SLOT_W-1:0]                  stream_read_slot;
  logic        [  WORD_ADDR_W-1:0]                  stream_read_address;
  logic                                             stream_read_grant;
  logic                                             stream_read_issue;
  logic                                             stream_read_blocked;
  logic                                             stream_read_start;
  logic        [      FRAME_W-1:0]                  stream_read_frame;
  logic        [       SLOT_W-1:0]                  stream_data_slot;
  logic                                             stream_read_ready;
  logic                                             prefetch_start;
  logic                                             prefetch_q;
  logic        [       SLOT_W-1:0]                  prefetch_slot_q;
  logic                                             stream_word_valid;
  logic                                             stream_word_ready;
  slot_word_t                                       stream_word_data;
  logic                                             stream_word_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             stream_reader_active;
  logic        [    WORD_ADDR_W:0]                  stream_done_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             stream_parity_event;

  logic                                             replay_start;
  logic                                             replay_ahead_ready;
  logic        [       SLOT_W-1:0]                  replay_slot;
  logic                                             replay_read_start;
  logic                                             evict_ahead_start;
  logic                                             evict_ahead_q;
  logic        [       SLOT_W-1:0]                  evict_ahead_slot_q;
  logic        [ORDER_COUNT_W-1:0]                  replays_queued_q;
  logic                                             replay_active_q;
  logic        [       SLOT_W-1:0]                  replay_slot_q;
  logic                                             replay_read_request;
  logic        [       SLOT_W-1:0]                  replay_read_slot;
  logic        [  WORD_ADDR_W-1:0]                  replay_read_address;
  logic                                             replay_read_grant;
  logic        [       SLOT_W-1:0]                  replay_data_slot;
  logic                                             replay_word_valid;
  logic                                             replay_word_ready;
  slot_word_t                                       replay_word_data;
  logic                                             replay_word_poison;
  logic        [    WORD_ADDR_W:0]                  replay_done_words;
  logic                                             replay_parity_event;
  logic        [   BEAT_IDX_W-1:0]                  replay_index_q;
  logic        [        POS_W-1:0]                  replay_symbol_q;
  logic        [     CW_IDX_W-1:0]                  replay_cw_q;
  slot_meta_t                                       replay_meta;
  logic                                             replay_emit;
  logic                                             replay_final;
  slot_sym_t                                        replay_sym;

  // Slot RAMs
  logic        [        SLOTS-1:0]                  ram_read;
  logic        [        SLOTS-1:0]                  ram_write;
  logic        [        SLOTS-1:0][WORD_ADDR_W-1:0] ram_address;
  logic        [        SLOTS-1:0][SLOT_WORD_W-1:0] ram_read_data;
  logic        [        SLOTS-1:0]                  ram_parity_error;

  // Output
  logic                                             out_valid;
  logic                                             out_ready;
  out_item_t                                        out_entry;
  out_item_t                                        out_head;
  logic                                             out_head_valid;

  // Frame queue
  cbt_fifo #(
      .WIDTH($bits(frame_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buffer_combine_desc_valid && combine_buffer_desc_ready),
      .in_ready (desc_in_ready),
      .in_data  (buffer_combine_desc),
      .out_valid(desc_head_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count),
      .clear    (1'b0)
  );

  assign combine_buffer_desc_ready = (desc_count != DESC_COUNT_W'(DESC_DEPTH));

  // Tag lookup
  always_comb begin
    hit_vector = '0;
    hit_slot   = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (resident_q[slot] && (meta_q[slot].tag == desc_head.tag)) begin
        hit_vector[slot] = 1'b1;
        hit_slot         = SLOT_W'(slot);
      end
    end
    hit = |hit_vector;
  end

  // Snapshot compare of every slot, beside the tag lookup
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      snap_match[slot] = (meta_q[slot].prof == desc_head.prof);
    end
  end

  always_comb begin
    released_hit = 1'b0;
    for (int entry = 0; entry < RELEASED_TAGS; entry++) begin
      if (released_valid_q[entry] && (released_tag_q[entry] == desc_head.tag)) begin
        released_hit = 1'b1;
      end
    end
  end

  // Oldest resident slot
  always_comb begin
    oldest_vector = '0;
    oldest_slot   = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (resident_q[slot] && ((older_q[slot] | ~resident_q | (SLOTS'(1) << slot)) == '1)) begin
        oldest_vector[slot] = 1'b1;
        oldest_slot         = SLOT_W'(slot);
      end
    end
    oldest_valid = |oldest_vector;
  end

  // Slot for a new copy 0: a free slot, else one still being replayed, else
  // the oldest resident slot, whose replay must not have an older one waiting
  always_comb begin
    open_slot  = oldest_slot;
    open_evict = 1'b1;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!resident_q[slot]) begin
        open_slot  = SLOT_W'(slot);
        open_evict = 1'b0;
      end
    end
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!resident_q[slot] && !drain_pending_q[slot]) begin
        open_slot = SLOT_W'(slot);
      end
    end
    open_blocked = open_evict && drain_pending_q[oldest_slot];
  end

  always_comb begin
    clean_slot  = '0;
    clean_valid = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!resident_q[slot] && !drain_pending_q[slot]) begin
        clean_slot  = SLOT_W'(slot);
        clean_valid = 1'b1;
      end
    end
  end

  // A release judged while replays wait ahead of it is written into a slot
  // and queued as a replay of its own, so the frame buffer is not held for
  // the replays. The frame being read out that pops the queue now is not
  // ahead.
  assign order_ahead = order_head_valid && !((order_count == ORDER_COUNT_W'(1)) && order_pop);

  // Rules in the specification's order
  always_comb begin
    judge_late      = 1'b0;
    judge_duplicate = 1'b0;
    judge_mismatch  = 1'b0;
    if (hit) begin
      if (seen_q[hit_slot][desc_head.copy]) begin
        judge_mode      = MODE_DROP;
        judge_duplicate = 1'b1;
      end else if (!snap_match[hit_slot]) begin
        judge_mode     = MODE_DROP;
        judge_mismatch = 1'b1;
      end else if (desc_head.last_copy || (desc_head.copy == COPY_W'(3))) begin
        judge_mode = (order_ahead && !drain_pending_q[hit_slot]) ? MODE_ADD_DEFER : MODE_ADD_LAST;
      end else begin
        judge_mode = MODE_ADD;
      end
    end else if (desc_head.copy != '0) begin
      judge_mode = MODE_DROP;
      judge_late = 1'b1;
    end else if (desc_head.last_copy) begin
      judge_mode = (order_ahead && clean_valid) ? MODE_PASS_DEFER : MODE_PASS;
    end else if (released_hit) begin
      judge_mode = MODE_DROP;
      judge_late = 1'b1;
    end else begin
      judge_mode = MODE_OPEN;
    end
  end

  assign judge_last_symbol = BEAT_IDX_W'(
      BEAT_CNT_W'(desc_head.prof.user.depth) * BEAT_CNT_W'(desc_head.prof.user.n) - 1'b1);

  // A frame is judged in the cycle the previous one leaves, while that
  // frame's last words may still wait to be written, but never in a cycle
  // that decides a timeout or flush release. A release of a slot waits for
  // words still held behind an earlier replay of it, and every frame waits
  // while words of a frame older than the leaving one are queued.
  assign stream_ending = stream_take && buffer_combine_frame_last;
  assign judge_reads = (judge_mode == MODE_ADD) || (judge_mode == MODE_ADD_LAST)
      || (judge_mode == MODE_ADD_DEFER);
  assign judge_release_wait =
      ((judge_mode == MODE_OPEN) && open_evict && writes_behind_pending[open_slot])
      || ((judge_mode == MODE_ADD_DEFER) && writes_behind_pending[hit_slot])
      || ((judge_mode == MODE_PASS_DEFER) && writes_behind_pending[clean_slot]);
  assign judge_ready = desc_head_valid && (!stream_active_q || stream_ending) && !writes_older
      && order_space && !slot_release && !((judge_mode == MODE_OPEN) && open_blocked)
      && !judge_release_wait;
  assign judge = judge_ready;
  assign desc_pop = judge;

  // Read-ahead for the frame at the head of the queue, once the reader has
  // issued the last read of the frame in read-out. Whichever add the judgment
  // then picks reads the same slot, because only a judgment or a release
  // changes the tag lookup, and the slot cannot time out while it is read
  // ahead.
  assign prefetch_start = desc_head_valid && judge_reads && !judge && !prefetch_q
      && stream_read_ready && !(slot_release && (slot_release_slot == hit_slot));
  assign stream_read_start = prefetch_start || (judge && judge_reads && !prefetch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_q <= 1'b0;
    end else if (prefetch_start) begin
      prefetch_q <= 1'b1;
    end else if (judge) begin
      prefetch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_start) begin
      prefetch_slot_q <= hit_slot;
    end
  end

  // Timeout and flush releases. A slot being written or read ahead, or whose
  // previous content is still being replayed, waits.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_writing[slot] = writes_pending[slot]
          || ((stream_slot_q == SLOT_W'(slot)) && stream_active_q && stream_writes);
      slot_content_writing[slot] = writes_content_pending[slot]
          || ((stream_slot_q == SLOT_W'(slot)) && stream_active_q && stream_writes
              && !stream_behind);
      timeout_due[slot] = resident_q[slot] && (comb_timeout != '0)
          && (age_q[slot] >= comb_timeout) && !drain_pending_q[slot] && !slot_writing[slot]
          && !(prefetch_q && (prefetch_slot_q == SLOT_W'(slot)));
    end
  end

  always_comb begin
    timeout_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (timeout_due[slot]) timeout_slot = SLOT_W'(slot);
    end
  end

  assign timeout_fire = (|timeout_due) && !flush_drain && order_space && !evict_ahead_q;
  assign flush_fire = flush_drain && !desc_head_valid && !stream_active_q && writes_idle
      && oldest_valid && !drain_pending_q[oldest_slot] && order_space;
  assign slot_release = timeout_fire || flush_fire;
  assign slot_release_slot = flush_fire ? oldest_slot : timeout_slot;

  // Release order
  assign order_space = (order_count < ORDER_COUNT_W'(ORDER_DEPTH - 1));

  always_comb begin
    order_push = 1'b0;
    order_in   = '0;
    if (slot_release) begin
      order_push      = 1'b1;
      order_in.replay = 1'b1;
      order_in.slot   = slot_release_slot;
    end else if (judge && (judge_mode == MODE_OPEN) && open_evict) begin
      order_push      = 1'b1;
      order_in.replay = 1'b1;
      order_in.slot   = open_slot;
    end else if (judge && (judge_mode == MODE_ADD_DEFER)) begin
      order_push      = 1'b1;
      order_in.replay = 1'b1;
      order_in.slot   = hit_slot;
    end else if (judge && (judge_mode == MODE_PASS_DEFER)) begin
      order_push      = 1'b1;
      order_in.replay = 1'b1;
      order_in.slot   = clean_slot;
    end else if (judge && ((judge_mode == MODE_PASS) || (judge_mode == MODE_ADD_LAST))) begin
      order_push = 1'b1;
    end
  end

  cbt_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_head_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count),
      .clear    (1'b0)
  );

  // Released tags, the last sixteen
  always_comb begin
    released_insert     = 1'b0;
    released_insert_tag = meta_q[slot_release_slot].tag;
    if (slot_release) begin
      released_insert = 1'b1;
    end else if (judge && (judge_mode == MODE_OPEN) && open_evict) begin
      released_insert     = 1'b1;
      released_insert_tag = meta_q[open_slot].tag;
    end else if (judge && ((judge_mode == MODE_ADD_LAST) || (judge_mode == MODE_ADD_DEFER))) begin
      released_insert     = 1'b1;
      released_insert_tag = meta_q[hit_slot].tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_valid_q <= '0;
      released_next_q  <= '0;
    end else if (released_insert) begin
      released_valid_q[released_next_q] <= 1'b1;
      released_next_q <= released_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (released_insert) begin
      released_tag_q[released_next_q] <= released_insert_tag;
    end
  end

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q      <= '0;
      seen_q          <= '0;
      older_q         <= '0;
      drain_pending_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        age_q[slot] <= '0;
      end
    end else begin
      if (replay_emit && replay_final) begin
        drain_pending_q[replay_slot_q] <= 1'b0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (resident_q[slot] && (age_q[slot] != '1)) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
      if (slot_release) begin
        resident_q[slot_release_slot]      <= 1'b0;
        drain_pending_q[slot_release_slot] <= 1'b1;
      end
      if (judge && (judge_mode == MODE_ADD)) begin
        seen_q[hit_slot][desc_head.copy] <= 1'b1;
      end
      if (judge && ((judge_mode == MODE_ADD_LAST) || (judge_mode == MODE_ADD_DEFER))) begin
        resident_q[hit_slot] <= 1'b0;
      end
      if (judge && (judge_mode == MODE_ADD_DEFER)) begin
        drain_pending_q[hit_slot] <= 1'b1;
      end
      if (judge && (judge_mode == MODE_PASS_DEFER)) begin
        drain_pending_q[clean_slot] <= 1'b1;
      end
      if (judge && (judge_mode == MODE_OPEN)) begin
        resident_q[open_slot] <= 1'b1;
        seen_q[open_slot]     <= SLOTS'(1);
        age_q[open_slot]      <= '0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          older_q[open_slot][slot] <= 1'b0;
          older_q[slot][open_slot] <= (slot != 32'(open_slot));
        end
        if (open_evict) begin
          drain_pending_q[open_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_release) begin
      drain_meta_q[slot_release_slot] <= meta_q[slot_release_slot];
    end
    if (judge && (judge_mode == MODE_OPEN)) begin
      if (open_evict) begin
        drain_meta_q[open_slot] <= meta_q[open_slot];
      end
      meta_q[open_slot].prof         <= desc_head.prof;
      meta_q[open_slot].tag          <= desc_head.tag;
      meta_q[open_slot].copies       <= '0;
      meta_q[open_slot].length_error <= desc_head.length_error;
      meta_q[open_slot].last_symbol  <= judge_last_symbol;
    end
    if (judge && (judge_mode == MODE_ADD)) begin
      meta_q[hit_slot].copies       <= meta_q[hit_slot].copies + 1'b1;
      meta_q[hit_slot].length_error <= meta_q[hit_slot].length_error || desc_head.length_error;
    end
    if (judge && (judge_mode == MODE_ADD_DEFER)) begin
      drain_meta_q[hit_slot] <= meta_q[hit_slot];
      drain_meta_q[hit_slot].copies <= meta_q[hit_slot].copies + 1'b1;
      drain_meta_q[hit_slot].length_error <= meta_q[hit_slot].length_error
          || desc_head.length_error;
    end
    if (judge && (judge_mode == MODE_PASS_DEFER)) begin
      drain_meta_q[clean_slot].prof         <= desc_head.prof;
      drain_meta_q[clean_slot].tag          <= desc_head.tag;
      drain_meta_q[clean_slot].copies       <= '0;
      drain_meta_q[clean_slot].length_error <= desc_head.length_error;
      drain_meta_q[clean_slot].last_symbol  <= judge_last_symbol;
    end
    // A codeword stays incomplete only while it is incomplete in every copy
    if (stream_take && buffer_combine_first
        && ((stream_mode_q == MODE_OPEN) || (stream_mode_q == MODE_ADD))) begin
      meta_q[stream_slot_q].incomplete[buffer_combine_cw_index] <= buffer_combine_incomplete
          && ((stream_mode_q == MODE_ADD)
              ? meta_q[stream_slot_q].incomplete[buffer_combine_cw_index] : 1'b1);
    end
    if (stream_take && buffer_combine_first && stream_deferred) begin
      drain_meta_q[stream_slot_q].incomplete[buffer_combine_cw_index] <= buffer_combine_incomplete
          && ((stream_mode_q == MODE_ADD_DEFER)
              ? drain_meta_q[stream_slot_q].incomplete[buffer_combine_cw_index] : 1'b1);
    end
  end

  // Frame stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q <= 1'b0;
      stream_mode_q   <= MODE_DROP;
      stream_slot_q   <= '0;
      stream_index_q  <= '0;
      stream_frame_q  <= '0;
    end else if (judge) begin
      stream_active_q <= 1'b1;
      stream_frame_q  <= stream_frame_q + 1'b1;
      stream_mode_q <= judge_mode;
      stream_slot_q   <= (judge_mode == MODE_OPEN) ? open_slot
          : ((judge_mode == MODE_PASS_DEFER) ? clean_slot : hit_slot);
      stream_index_q <= '0;
    end else if (stream_take) begin
      stream_index_q <= stream_index_q + 1'b1;
      if (buffer_combine_frame_last) begin
        stream_active_q <= 1'b0;
      end
    end
  end

  // Header of the words a streaming frame releases
  always_ff @(posedge clk) begin
    if (judge) begin
      stream_hdr_q              <= '0;
      stream_hdr_q.prof         <= desc_head.prof;
      stream_hdr_q.tag          <= desc_head.tag;
      stream_hdr_q.length_error <= desc_head.length_error;
      stream_incomplete_q       <= '1;
      if (judge_mode == MODE_ADD_LAST) begin
        stream_hdr_q.prof         <= meta_q[hit_slot].prof;
        stream_hdr_q.copies       <= meta_q[hit_slot].copies + 1'b1;
        stream_hdr_q.length_error <= meta_q[hit_slot].length_error || desc_head.length_error;
        stream_incomplete_q       <= meta_q[hit_slot].incomplete;
      end
    end
  end

  assign stream_reads = (stream_mode_q == MODE_ADD) || (stream_mode_q == MODE_ADD_LAST)
      || (stream_mode_q == MODE_ADD_DEFER);
  assign stream_writes = (stream_mode_q == MODE_OPEN) || (stream_mode_q == MODE_ADD)
      || stream_deferred;
  assign stream_deferred = (stream_mode_q == MODE_ADD_DEFER) || (stream_mode_q == MODE_PASS_DEFER);
  assign stream_outputs = (stream_mode_q == MODE_PASS) || (stream_mode_q == MODE_ADD_LAST);

  assign stream_emit = stream_outputs && order_head_valid && !order_head.replay;
  assign combine_buffer_ready = stream_active_q
      && (!stream_reads || stream_word_valid)
      && (!stream_writes || (write_count < WRITE_COUNT_W'(WRITE_DEPTH)))
      && (!stream_outputs || (stream_emit && out_ready));
  assign stream_take = buffer_combine_valid && combine_buffer_ready;
  assign stream_word_end = stream_index_q[0] || buffer_combine_frame_last;

  // Sign extension and the saturating add
  for (genvar bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin : g_extend
    localparam int unsigned SIGN = bit_index * LLR_IN_W + LLR_IN_W - 1;
    assign stream_in_llr[bit_index] = {
      {(LLR_W - LLR_IN_W) {buffer_combine_llr[SIGN]}},
      buffer_combine_llr[bit_index*LLR_IN_W+:LLR_IN_W]
    };
  end

  assign stream_operand = stream_word_data[stream_index_q[0]];

  always_comb begin
    logic signed [LLR_W:0] total;
    stream_sum = '0;
    for (int bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
      total = $signed({stream_in_llr[bit_index][LLR_W-1], stream_in_llr[bit_index]});
      if (stream_reads) begin
        total = total +
            $signed({stream_operand.llr[bit_index][LLR_W-1], stream_operand.llr[bit_index]});
      end
      if (total > $signed((LLR_W + 1)'(127))) begin
        stream_sum.llr[bit_index] = 8'sd127;
      end else if (total < -$signed((LLR_W + 1)'(128))) begin
        stream_sum.llr[bit_index] = -8'sd128;
      end else begin
        stream_sum.llr[bit_index] = total[LLR_W-1:0];
      end
    end
    stream_sum.poison = buffer_combine_poison
        || (stream_reads && (stream_operand.poison || stream_word_poison));
  end

  assign stream_word_ready = stream_take && stream_reads && stream_word_end;

  // Pair words into the write queue. A word written into a slot with a replay
  // pending is new content and stays behind the replay's reads, unless the
  // frame is a deferred release, whose writes the replay reads later.
  assign write_push = stream_take && stream_writes && stream_word_end;
  assign stream_behind = !stream_deferred && drain_pending_q[stream_slot_q];

  cbt_combine_write #(
      .WIDTH  ($bits(slot_sym_t)),
      .ADDR_W (WORD_ADDR_W),
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .FRAME_W(FRAME_W),
      .DEPTH  (WRITE_DEPTH)
  ) u_write (
      .clk                 (clk),
      .rst_n               (rst_n),
      .symbol_valid        (stream_take && stream_writes),
      .symbol_word_end     (stream_word_end),
      .symbol_address      (stream_index_q[BEAT_IDX_W-1:1]),
      .symbol_data         (stream_sum),
      .symbol_slot         (stream_slot_q),
      .symbol_behind       (stream_behind),
      .symbol_frame        (stream_frame_q),
      .head_valid          (write_head_valid),
      .head_slot           (write_head_slot),
      .head_address        (write_head_address),
      .head_data           (write_head_data),
      .head_behind         (write_head_behind),
      .head_issue          (write_issue),
      .count               (write_count),
      .push_ready          (write_in_ready),
      .idle                (writes_idle),
      .older_pending       (writes_older),
      .slot_pending        (writes_pending),
      .slot_content_pending(writes_content_pending),
      .slot_behind_pending (writes_behind_pending),
      .read_slot           (stream_read_slot),
      .read_address        (stream_read_address),
      .read_frame          (stream_read_frame),
      .read_blocked        (writes_read_blocked)
  );

  // A write behind a replay stays below the number of words the replay has
  // read, which is 0 until it starts
  assign write_allowed = !write_head_behind || !drain_pending_q[write_head_slot]
      || (replay_active_q && (replay_slot_q == write_head_slot) && !replay_start
          && ({1'b0, write_head_address} < replay_done_words));

  // Readers
  assign replay_start = order_head_valid && order_head.replay && !replay_active_q
      && !slot_content_writing[order_head.slot];

  // Read-ahead of the slot that the copy 0 at the head of the frame queue
  // will evict, when no other replay is queued. Timeouts are held meanwhile,
  // and it starts only with timeouts off, so the victim cannot change before
  // the judgment.
  assign evict_ahead_start = desc_head_valid && (judge_mode == MODE_OPEN) && open_evict
      && !open_blocked && !judge && !evict_ahead_q && (comb_timeout == '0)
      && !replay_active_q && !replay_reader_active && (replays_queued_q == '0)
      && !slot_writing[oldest_slot];
  assign replay_read_start = evict_ahead_start
      || (replay_start && !(evict_ahead_q && (evict_ahead_slot_q == order_head.slot)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_ahead_q      <= 1'b0;
      evict_ahead_slot_q <= '0;
    end else if (evict_ahead_start) begin
      evict_ahead_q      <= 1'b1;
      evict_ahead_slot_q <= oldest_slot;
    end else if (replay_start) begin
      evict_ahead_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replays_queued_q <= '0;
    end else if ((order_push && order_in.replay) != replay_start) begin
      replays_queued_q <= replay_start ? replays_queued_q - 1'b1 : replays_queued_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
      replay_slot_q   <= '0;
    end else if (replay_start) begin
      replay_active_q <= 1'b1;
      replay_slot_q   <= order_head.slot;
    end else if (replay_emit && replay_final) begin
      replay_active_q <= 1'b0;
    end
  end

  cbt_combine_read #(
      .WIDTH (SLOT_WORD_W),
      .ADDR_W(WORD_ADDR_W),
      .SLOT_W(SLOT_W),
      .JOB_TAG_W(FRAME_W)
  ) u_stream_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (stream_read_start),
      .start_slot       (hit_slot),
      .start_last_word  (judge_last_symbol[BEAT_IDX_W-1:1]),
      .start_tag        (stream_frame_q + 1'b1),
      .start_ready      (stream_read_ready),
      .read_request     (stream_read_request),
      .read_slot        (stream_read_slot),
      .read_address     (stream_read_address),
      .read_tag         (stream_read_frame),
      .read_grant       (stream_read_grant),
      .data_slot        (stream_data_slot),
      .read_data        (ram_read_data[stream_data_slot]),
      .read_parity_error(ram_parity_error[stream_data_slot]),
      .word_valid       (stream_word_valid),
      .word_ready       (stream_word_ready),
      .word_data        (stream_word_data),
      .word_poison      (stream_word_poison),
      .active           (stream_reader_active),
      .done_words       (stream_done_words),
      .parity_event     (stream_parity_event)
  );

  cbt_combine_read #(
      .WIDTH (SLOT_WORD_W),
      .ADDR_W(WORD_ADDR_W),
      .SLOT_W(SLOT_W)
  ) u_replay_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (replay_read_start),
      .start_slot       (evict_ahead_start ? oldest_slot : order_head.slot),
      .start_last_word  (evict_ahead_start ? meta_q[oldest_slot].last_symbol[BEAT_IDX_W-1:1]
                             : drain_meta_q[order_head.slot].last_symbol[BEAT_IDX_W-1:1]),
      .start_tag        (1'b0),
      .start_ready      (replay_read_ready),
      .read_request     (replay_read_request),
      .read_slot        (replay_read_slot),
      .read_address     (replay_read_address),
      .read_tag         (replay_read_tag),
      .read_grant       (replay_read_grant),
      .data_slot        (replay_data_slot),
      .read_data        (ram_read_data[replay_data_slot]),
      .read_parity_error(ram_parity_error[replay_data_slot]),
      .word_valid       (replay_word_valid),
      .word_ready       (replay_word_ready),
      .word_data        (replay_word_data),
      .word_poison      (replay_word_poison),
      .active           (replay_reader_active),
      .done_words       (replay_done_words),
      .parity_event     (replay_parity_event)
  );

  // A stream read waits for words of earlier frames still queued at or below
  // its address, including those the frame in read-out has yet to send when
  // the read is ahead for the next frame
  assign stream_read_blocked = writes_read_blocked
      || (stream_active_q && stream_writes && (stream_frame_q != stream_read_frame)
          && (stream_slot_q == stream_read_slot)
          && (stream_index_q[BEAT_IDX_W-1:1] <= stream_read_address));

  // Port of each slot: the replay first, then the stream's read, then the
  // write. The stream reads at most every other cycle, so writes keep pace.
  assign replay_read_grant = 1'b1;
  assign stream_read_grant = !(replay_read_request && (replay_read_slot == stream_read_slot))
      && !stream_read_blocked;
  assign stream_read_issue = stream_read_request && stream_read_grant;
  assign write_issue = write_head_valid && write_allowed
      && !(replay_read_request && (replay_read_slot == write_head_slot))
      && !(stream_read_issue && (stream_read_slot == write_head_slot));

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ram_read[slot]    = 1'b0;
      ram_write[slot]   = 1'b0;
      ram_address[slot] = write_head_address;
      if (replay_read_request && (replay_read_slot == SLOT_W'(slot))) begin
        ram_read[slot]    = 1'b1;
        ram_address[slot] = replay_read_address;
      end else if (stream_read_issue && (stream_read_slot == SLOT_W'(slot))) begin
        ram_read[slot]    = 1'b1;
        ram_address[slot] = stream_read_address;
      end else if (write_issue && (write_head_slot == SLOT_W'(slot))) begin
        ram_write[slot] = 1'b1;
      end
    end
  end

  // Slot RAMs, four sub-banks of 256 pair words per slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [SUBBANK_W-1:0]                  read_sub_q;
    logic [ SUBBANKS-1:0][SLOT_WORD_W-1:0] sub_read_data;
    logic [ SUBBANKS-1:0]                  sub_parity_error;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_sub_q <= '0;
      end else if (ram_read[slot]) begin
        read_sub_q <= ram_address[slot][WORD_ADDR_W-1-:SUBBANK_W];
      end
    end

    for (genvar sub = 0; sub < SUBBANKS; sub++) begin : g_sub
      logic sub_select;

      assign sub_select = (ram_address[slot][WORD_ADDR_W-1-:SUBBANK_W] == SUBBANK_W'(sub));

      cbt_ram_sp #(
          .WIDTH(SLOT_WORD_W),
          .DEPTH(SUB_DEPTH)
      ) u_ram (
          .clk         (clk),
          .rst_n       (rst_n),
          .read_enable (ram_read[slot] && sub_select),
          .write_enable(ram_write[slot] && sub_select),
          .address     (ram_address[slot][SUB_ADDR_W-1:0]),
          .write_data  (write_head_data),
          .read_data   (sub_read_data[sub]),
          .parity_error(sub_parity_error[sub]),
          .clear       (1'b0)
      );
    end

    assign ram_read_data[slot]    = sub_read_data[read_sub_q];
    assign ram_parity_error[slot] = sub_parity_error[read_sub_q];
  end

  // Replay stream. A replay read ahead sends its first symbol in the cycle it
  // starts, so the counters return to 0 with every replay's last symbol.
  assign replay_ahead_ready = replay_start && evict_ahead_q
      && (evict_ahead_slot_q == order_head.slot);
  assign replay_slot = replay_active_q ? replay_slot_q : order_head.slot;
  assign replay_meta = drain_meta_q[replay_slot];
  assign replay_sym = replay_word_data[replay_index_q[0]];
  assign replay_final = (replay_index_q == replay_meta.last_symbol);
  assign replay_emit = (replay_active_q || replay_ahead_ready) && order_head_valid
      && order_head.replay && replay_word_valid && out_ready;
  assign replay_word_ready = replay_emit && (replay_index_q[0] || replay_final);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_index_q  <= '0;
      replay_symbol_q <= '0;
      replay_cw_q     <= '0;
    end else if (replay_emit) begin
      if (replay_final) begin
        replay_index_q  <= '0;
        replay_symbol_q <= '0;
        replay_cw_q     <= '0;
      end else begin
        replay_index_q <= replay_index_q + 1'b1;
        if (replay_symbol_q == replay_meta.prof.user.n - 1'b1) begin
          replay_symbol_q <= '0;
          replay_cw_q     <= replay_cw_q + 1'b1;
        end else begin
          replay_symbol_q <= replay_symbol_q + 1'b1;
        end
      end
    end
  end

  assign order_pop = (replay_emit && replay_final)
      || (stream_take && stream_outputs && buffer_combine_frame_last);

  // Output register towards word entry
  assign out_valid = replay_emit || (stream_take && stream_outputs);

  always_comb begin
    out_entry = '0;
    if (order_head.replay) begin
      out_entry.hdr.prof         = replay_meta.prof;
      out_entry.hdr.tag          = replay_meta.tag;
      out_entry.hdr.cw_index     = replay_cw_q;
      out_entry.hdr.copies       = replay_meta.copies;
      out_entry.hdr.length_error = replay_meta.length_error;
      out_entry.hdr.incomplete   = replay_meta.incomplete[replay_cw_q];
      out_entry.llr              = replay_sym.llr;
      out_entry.poison           = replay_sym.poison || replay_word_poison;
      out_entry.first            = (replay_symbol_q == '0);
      out_entry.last             = (replay_symbol_q == replay_meta.prof.user.n - 1'b1);
    end else begin
      out_entry.hdr = stream_hdr_q;
      out_entry.hdr.cw_index = buffer_combine_cw_index;
      out_entry.hdr.incomplete = buffer_combine_incomplete
          && stream_incomplete_q[buffer_combine_cw_index];
      out_entry.llr = stream_sum.llr;
      out_entry.poison = stream_sum.poison;
      out_entry.first = buffer_combine_first;
      out_entry.last = buffer_combine_last;
    end
  end

  cbt_reg_slice #(
      .WIDTH($bits(out_item_t))
  ) u_out_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  (out_entry),
      .out_valid(out_head_valid),
      .out_ready(comb_entry_ready),
      .out_data (out_head)
  );

  assign comb_entry_valid = out_head_valid;
  assign comb_entry_llr = out_head.llr;
  assign comb_entry_first = out_head.first;
  assign comb_entry_last = out_head.last;
  assign comb_entry_poison = out_head.poison;
  assign comb_entry_hdr = out_head.hdr;

  assign combine_idle = !desc_head_valid && !stream_active_q && (resident_q == '0)
      && (drain_pending_q == '0) && !order_head_valid && !replay_active_q && writes_idle
      && !out_head_valid;

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_late             <= 1'b0;
      copy_duplicate        <= 1'b0;
      copy_profile_mismatch <= 1'b0;
      slot_evicted          <= 1'b0;
      slot_timeout          <= 1'b0;
      drop_event            <= 1'b0;
      parity_errors         <= '0;
    end else begin
      copy_late             <= judge && judge_late;
      copy_duplicate        <= judge && judge_duplicate;
      copy_profile_mismatch <= judge && judge_mismatch;
      slot_evicted          <= judge && (judge_mode == MODE_OPEN) && open_evict;
      slot_timeout          <= timeout_fire;
      drop_event            <= judge && (judge_mode == MODE_DROP);
      parity_errors         <= 2'(stream_parity_event) + 2'(replay_parity_event);
    end
  end

endmodule
