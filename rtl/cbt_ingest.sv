// Soft input stream slave. Every beat is checked against the frame rules in
// the cycle it arrives, written in arrival order into the frame buffer bank
// of its frame, and a closing beat hands the frame descriptor (profile
// snapshot, tag, copy, length) to the deinterleaver. We take a beat only when
// every action it causes can finish in that cycle, so s_axis_soft_tready
// looks at tuser and tlast of the beat on offer, and at the frame state alone
// while tvalid is low. A flush holds the input and closes an open frame with
// the beats it has, as a tlast would. A frame of at most one sub-bank's worth
// of beats is a small frame, which goes into the next sub-bank of its bank in
// turn and so waits for one sub-bank to be read rather than a whole bank.
module cbt_ingest
  import cbt_pkg::*;
#(
    parameter int unsigned SUBBANKS = 4,
    localparam int unsigned SUBBANK_W = $clog2(SUBBANKS),
    localparam int unsigned SUBBANK_LSB = BEAT_IDX_W - SUBBANK_W,
    localparam int unsigned SUB_DEPTH = FRAME_SYMS / SUBBANKS
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Soft input stream
    input  logic                                         s_axis_soft_tvalid,
    output logic                                         s_axis_soft_tready,
    input  logic        [SOFT_TDATA_W-1:0]               s_axis_soft_tdata,
    input  logic        [SOFT_TUSER_W-1:0]               s_axis_soft_tuser,
    input  logic                                         s_axis_soft_tlast,
    // Control and profiles
    input  logic                                         in_en,
    input  logic                                         flush_hold,
    input  prof_snap_t  [    PROFILES-1:0]               prof_table,
    input  prof_state_e [    PROFILES-1:0]               prof_state,
    // Frame buffer writes
    output logic                                         ingest_buffer_write_valid,
    output logic                                         ingest_buffer_write_bank,
    output logic        [  BEAT_IDX_W-1:0]               ingest_buffer_write_address,
    output logic        [SOFT_TDATA_W-1:0]               ingest_buffer_write_data,
    // Closed frames
    output logic                                         ingest_buffer_close_valid,
    input  logic                                         buffer_ingest_close_ready,
    output frame_desc_t                                  ingest_buffer_close_desc,
    output logic                                         ingest_buffer_close_bank,
    output logic                                         ingest_buffer_close_small,
    output logic        [   SUBBANK_W-1:0]               ingest_buffer_close_subbank,
    output logic        [       POS_W-1:0]               ingest_buffer_close_row,
    output logic        [     DEPTH_W-1:0]               ingest_buffer_close_column,
    // Bank state
    input  logic        [             1:0]               buffer_ingest_bank_free,
    input  logic        [             1:0][SUBBANKS-1:0] buffer_ingest_subbank_free,
    // Status and events
    output logic                                         input_idle,
    output logic                                         frame_accepted,
    output logic                                         frame_invalid_profile,
    output logic                                         frame_short,
    output logic                                         frame_long,
    output logic                                         beat_dropped,
    output logic                                         drop_event
);

  typedef enum logic [1:0] {
    INGEST_IDLE    = 2'd0,
    INGEST_OPEN    = 2'd1,
    INGEST_DISCARD = 2'd2,
    INGEST_OVERRUN = 2'd3
  } ingest_state_e;

  // Frame state
  ingest_state_e                  state_q;
  logic                           enable_q;
  logic                           close_due_q;
  logic                           bank_q;
  logic                           next_bank_q;
  logic                           small_q;
  logic          [ SUBBANK_W-1:0] subbank_q;
  logic          [           1:0][SUBBANK_W-1:0] next_subbank_q;
  frame_desc_t                    desc_q;
  logic          [BEAT_IDX_W-1:0] address_q;
  logic          [     POS_W-1:0] row_q;
  logic          [   DEPTH_W-1:0] column_q;
  logic          [     POS_W-1:0] last_row_q;
  logic          [   DEPTH_W-1:0] last_column_q;
  logic          [     POS_W-1:0] written_row_q;
  logic          [   DEPTH_W-1:0] written_column_q;

  // Beat on offer
  logic                           beat_sof;
  logic          [PROF_IDX_W-1:0] beat_profile;
  prof_snap_t                     beat_snap;
  logic                           profile_valid;
  logic                           frame_full;
  logic                           write_free;
  logic                           close_free;
  logic                           open_free;
  logic                           open_small_free;
  logic          [  PROFILES-1:0] table_small;
  logic                           open_small;
  logic          [BEAT_IDX_W-1:0] small_base;
  logic          [BEAT_IDX_W-1:0] open_base;
  logic                           beat_ok;
  logic                           idle_ok;
  logic          [  PROFILES-1:0] table_valid;
  logic          [  PROFILES-1:0] table_sof_ok;
  logic          [  PROFILES-1:0] table_row_end;
  logic          [  PROFILES-1:0] table_erase_en;
  logic                           beat_erase;
  logic          [  PROFILES-1:0] table_sof_take;
  logic                           continue_ok;
  logic                           take;

  // Actions of a taken beat
  logic                           do_open;
  logic                           do_invalid;
  logic                           do_write;
  logic                           do_close_previous;
  logic                           do_close_current;
  logic                           do_close_due;
  logic                           do_close_flush;
  logic                           do_discard_flush;
  logic                           close_long;
  logic                           close_normal;
  logic                           do_drop_count;
  logic          [BEAT_IDX_W-1:0] write_address;
  logic                           write_bank;
  logic          [   DEPTH_W-1:0] open_last_column;
  logic                           open_row_end;
  logic                           row_end;
  ingest_state_e                  state_next;

  // Beat fields
  assign beat_sof           = s_axis_soft_tuser[TUSER_SOF];
  assign beat_profile       = s_axis_soft_tuser[TUSER_PROFILE_LSB+:PROF_IDX_W];
  assign beat_snap          = prof_table[beat_profile];

  // Per-profile decisions of an opening beat
  // Every profile's state and depth are decoded ahead of the lookup, so tuser
  // only picks single bits. Selecting the state and depth first and decoding
  // after left the opening beat's row end and take below the slack margin.
  always_comb begin
    for (int unsigned profile = 0; profile < PROFILES; profile++) begin
      table_valid[profile]   = (prof_state[profile] == PROF_VALID);
      table_small[profile]   = (32'(prof_table[profile].user.n)
          * 32'(prof_table[profile].user.depth)) <= SUB_DEPTH;
      table_sof_ok[profile]  = (prof_state[profile] != PROF_COMPILING)
          && ((prof_state[profile] != PROF_VALID)
              || (table_small[profile] ? open_small_free : open_free));
      table_row_end[profile] = ((prof_table[profile].user.depth - 1'b1) == '0);
      table_erase_en[profile] = prof_table[profile].user.erase_en;
    end
  end

  assign profile_valid      = table_valid[beat_profile];

  // Room in the frame buffer
  assign frame_full         = (row_q == last_row_q) && (column_q == last_column_q);
  assign write_free         = buffer_ingest_subbank_free[bank_q][small_q ? subbank_q
      : address_q[SUBBANK_LSB+:SUBBANK_W]];
  assign close_free         = (small_q || buffer_ingest_bank_free[bank_q])
      && buffer_ingest_close_ready;
  assign open_free          = buffer_ingest_subbank_free[next_bank_q][0];
  assign open_small_free    = buffer_ingest_subbank_free[next_bank_q][next_subbank_q[next_bank_q]];
  assign open_small         = table_small[beat_profile];

  // A small frame's offsets stay below SUB_DEPTH, so its sub-bank goes on top
  assign small_base         = small_q ? {subbank_q, (SUBBANK_LSB)'(0)} : '0;
  assign open_base          = open_small ? {next_subbank_q[next_bank_q], (SUBBANK_LSB)'(0)} : '0;

  // Erased beat
  // An opening beat takes ERASE_EN from the profile it names, picked as a
  // single bit like the decisions above, and a later beat from the open
  // frame's descriptor. The zeroing sits in front of the data register so the
  // frame buffer's write data still comes straight from a flop.
  assign beat_erase = s_axis_soft_tuser[TUSER_ERASE]
      && (beat_sof ? table_erase_en[beat_profile] : desc_q.prof.user.erase_en);

  // Acceptance
  always_comb begin
    for (int unsigned profile = 0; profile < PROFILES; profile++) begin
      table_sof_take[profile] = !close_due_q && table_sof_ok[profile]
          && ((state_q != INGEST_OPEN) || close_free);
    end
  end

  assign continue_ok = !close_due_q && ((state_q != INGEST_OPEN)
      || (write_free && (!(s_axis_soft_tlast || frame_full) || close_free)));
  assign beat_ok = beat_sof ? table_sof_take[beat_profile] : continue_ok;

  // With no beat on offer, ready tells whether a continuing beat of the open
  // frame, or else an opening beat, could be taken. tvalid only selects, so
  // an idle source may leave tuser, tdata and tlast at any value.
  assign idle_ok = !close_due_q
      && ((state_q == INGEST_OPEN) ? (write_free && (!frame_full || close_free)) : open_free);

  assign s_axis_soft_tready = enable_q && in_en && !flush_hold
      && (s_axis_soft_tvalid ? beat_ok : idle_ok);
  assign take = s_axis_soft_tvalid && enable_q && in_en && !flush_hold && beat_ok;

  // Beat actions
  always_comb begin
    do_open           = 1'b0;
    do_invalid        = 1'b0;
    do_write          = 1'b0;
    do_close_previous = 1'b0;
    do_close_current  = 1'b0;
    do_drop_count     = 1'b0;
    close_long        = 1'b0;
    close_normal      = 1'b0;
    state_next        = state_q;
    if (take && beat_sof) begin
      do_close_previous = (state_q == INGEST_OPEN);
      if (profile_valid) begin
        do_open    = 1'b1;
        do_write   = 1'b1;
        state_next = INGEST_OPEN;
      end else begin
        do_invalid = 1'b1;
        state_next = s_axis_soft_tlast ? INGEST_IDLE : INGEST_DISCARD;
      end
    end else if (take) begin
      case (state_q)
        INGEST_OPEN: begin
          do_write = 1'b1;
          if (s_axis_soft_tlast || frame_full) begin
            do_close_current = 1'b1;
            close_normal     = s_axis_soft_tlast && frame_full;
            close_long       = !s_axis_soft_tlast;
            state_next       = close_long ? INGEST_OVERRUN : INGEST_IDLE;
          end
        end
        INGEST_DISCARD: begin
          if (s_axis_soft_tlast) begin
            state_next = INGEST_IDLE;
          end
        end
        INGEST_OVERRUN: begin
          do_drop_count = 1'b1;
          if (s_axis_soft_tlast) begin
            state_next = INGEST_IDLE;
          end
        end
        INGEST_IDLE: begin
          do_drop_count = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // A one-beat frame closes in the following cycle, which keeps one close per cycle
  assign do_close_due = close_due_q && close_free;

  // Flush close of the open frame. The input is held, so no beat competes.
  assign do_close_flush = flush_hold && (state_q == INGEST_OPEN) && !close_due_q && close_free;
  assign do_discard_flush = flush_hold && (state_q == INGEST_DISCARD);

  // Position of the beat in its frame
  assign write_bank = do_open ? next_bank_q : bank_q;
  assign write_address = do_open ? open_base : (address_q | small_base);

  // Row ends, for a beat that opens a frame and for one that continues it
  assign open_last_column = beat_snap.user.depth - 1'b1;
  assign open_row_end = table_row_end[beat_profile];
  assign row_end = (column_q == last_column_q);

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      state_q     <= INGEST_IDLE;
      close_due_q <= 1'b0;
      bank_q      <= 1'b0;
      next_bank_q <= 1'b0;
      small_q     <= 1'b0;
      subbank_q   <= '0;
      next_subbank_q <= '0;
    end else begin
      enable_q <= 1'b1;
      if (take) begin
        state_q <= state_next;
      end else if (do_close_due || do_close_flush || do_discard_flush) begin
        state_q <= INGEST_IDLE;
      end
      if (do_open) begin
        close_due_q <= s_axis_soft_tlast;
      end else if (do_close_due) begin
        close_due_q <= 1'b0;
      end
      if (do_open) begin
        bank_q      <= next_bank_q;
        next_bank_q <= !next_bank_q;
        small_q     <= open_small;
        subbank_q   <= next_subbank_q[next_bank_q];
        if (open_small) begin
          next_subbank_q[next_bank_q] <= next_subbank_q[next_bank_q] + 1'b1;
        end
      end
    end
  end

  // Open frame descriptor and limits
  always_ff @(posedge clk) begin
    if (do_open) begin
      desc_q.prof         <= beat_snap;
      desc_q.tag          <= s_axis_soft_tuser[TUSER_TAG_LSB+:TAG_W];
      desc_q.copy         <= s_axis_soft_tuser[TUSER_COPY_LSB+:COPY_W];
      desc_q.last_copy    <= s_axis_soft_tuser[TUSER_LAST_COPY];
      desc_q.beats        <= '0;
      desc_q.length_error <= 1'b0;
      last_row_q          <= beat_snap.user.n - 1'b1;
      last_column_q       <= open_last_column;
    end
  end

  // Beat counters
  // Both branches are worked out in parallel and do_open only picks one,
  // because do_open waits on the profile lookup of the beat on offer. Counting
  // from the chosen position instead put the lookup, the take decision and
  // the row compare in series and missed the slack margin.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_q        <= '0;
      row_q            <= '0;
      column_q         <= '0;
      written_row_q    <= '0;
      written_column_q <= '0;
    end else if (do_write) begin
      if (do_open) begin
        address_q        <= BEAT_IDX_W'(1);
        written_row_q    <= '0;
        written_column_q <= '0;
        row_q            <= open_row_end ? POS_W'(1) : '0;
        column_q         <= open_row_end ? '0 : DEPTH_W'(1);
      end else begin
        address_q        <= address_q + 1'b1;
        written_row_q    <= row_q;
        written_column_q <= column_q;
        row_q            <= row_end ? row_q + 1'b1 : row_q;
        column_q         <= row_end ? '0 : column_q + 1'b1;
      end
    end
  end

  // Frame buffer write, one cycle after the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_buffer_write_valid <= 1'b0;
    end else begin
      ingest_buffer_write_valid <= do_write;
    end
  end

  // These load on every offered beat, taken or not, which keeps the tuser
  // lookup off their enable. The frame buffer looks at them only with
  // ingest_buffer_write_valid.
  always_ff @(posedge clk) begin
    if (s_axis_soft_tvalid) begin
      ingest_buffer_write_bank    <= write_bank;
      ingest_buffer_write_address <= write_address;
      ingest_buffer_write_data    <= beat_erase ? '0 : s_axis_soft_tdata;
    end
  end

  // Close. The descriptor leaves in the beat's own cycle, which is still one
  // cycle ahead of the earliest read of the last write.
  always_comb begin
    ingest_buffer_close_valid = do_close_previous || do_close_current || do_close_due
        || do_close_flush;
    ingest_buffer_close_bank = bank_q;
    ingest_buffer_close_small   = small_q;
    ingest_buffer_close_subbank = subbank_q;
    ingest_buffer_close_desc = desc_q;
    ingest_buffer_close_desc.length_error = !close_normal;
    if (do_close_current) begin
      ingest_buffer_close_desc.beats = BEAT_CNT_W'(address_q) + 1'b1;
      ingest_buffer_close_row        = row_q;
      ingest_buffer_close_column     = column_q;
    end else begin
      ingest_buffer_close_desc.beats = BEAT_CNT_W'(address_q);
      ingest_buffer_close_row        = written_row_q;
      ingest_buffer_close_column     = written_column_q;
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_accepted        <= 1'b0;
      frame_invalid_profile <= 1'b0;
      frame_short           <= 1'b0;
      frame_long            <= 1'b0;
      beat_dropped          <= 1'b0;
      drop_event            <= 1'b0;
    end else begin
      frame_accepted <= do_open;
      frame_invalid_profile <= do_invalid;
      frame_short           <= do_close_previous || do_close_due
          || (do_close_current && !close_normal && !close_long);
      frame_long <= close_long;
      beat_dropped <= do_drop_count;
      drop_event <= do_invalid;
    end
  end

  assign input_idle = (state_q == INGEST_IDLE) || (state_q == INGEST_OVERRUN);

endmodule
