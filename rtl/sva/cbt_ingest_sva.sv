// Checks for cbt_ingest

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_ingest_sva
  import cbt_pkg::*;
#(
    parameter  int unsigned SUBBANKS  = 4,
    localparam int unsigned SUBBANK_W = $clog2(SUBBANKS)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       s_axis_soft_tvalid,
    input logic                                       s_axis_soft_tready,
    input logic                                       s_axis_soft_tlast,
    input logic        [SOFT_TDATA_W-1:0]             s_axis_soft_tdata,
    input logic                                       beat_erase_flag,
    input logic                                       beat_snap_erase_en,
    input logic                                       in_en,
    input logic                                       flush_hold,
    input logic                                       beat_sof,
    input prof_state_e                                beat_profile_state,
    input logic                                       open_q,
    input logic        [     POS_W-1:0]               row_q,
    input logic        [   DEPTH_W-1:0]               column_q,
    input logic        [     POS_W-1:0]               last_row_q,
    input logic        [   DEPTH_W-1:0]               last_column_q,
    input logic                                       do_open,
    input logic                                       do_write,
    input logic                                       write_bank,
    input logic        [ SUBBANK_W-1:0]               write_subbank,
    input logic        [BEAT_IDX_W-1:0]               write_address,
    input logic                                       ingest_buffer_write_valid,
    input logic                                       ingest_buffer_write_bank,
    input logic        [BEAT_IDX_W-1:0]               ingest_buffer_write_address,
    input logic        [SOFT_TDATA_W-1:0]             ingest_buffer_write_data,
    input logic                                       ingest_buffer_close_valid,
    input logic                                       buffer_ingest_close_ready,
    input logic        [BEAT_CNT_W-1:0]               close_beats,
    input logic                                       close_length_error,
    input logic        [   DEPTH_W-1:0]               close_depth,
    input logic        [     POS_W-1:0]               close_n,
    input logic                                       ingest_buffer_close_bank,
    input logic                                       ingest_buffer_close_small,
    input logic        [           1:0]               buffer_ingest_bank_free,
    input logic        [           1:0][SUBBANKS-1:0] buffer_ingest_subbank_free,
    input logic                                       flush_close,
    input logic                                       input_idle,
    input logic                                       frame_short,
    input logic                                       frame_long,
    input logic                                       frame_accepted,
    input logic                                       frame_invalid_profile
);

  logic [BEAT_CNT_W-1:0] frame_beats;
  logic                  frame_erase_en_q;
  logic                  write_erase;

  assign frame_beats = BEAT_CNT_W'(close_depth) * BEAT_CNT_W'(close_n);

  // ERASE_EN of the frame a written beat belongs to, from the whole snapshot
  always_ff @(posedge clk) begin
    if (do_open) begin
      frame_erase_en_q <= beat_snap_erase_en;
    end
  end

  assign write_erase = beat_erase_flag && (do_open ? beat_snap_erase_en : frame_erase_en_q);

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_soft_tready, ingest_buffer_write_valid, ingest_buffer_close_valid}
  ));

  // Ready only while enabled, never for a compiling profile's SOF
  a_ready_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_soft_tready |-> in_en && !flush_hold);

  a_compiling_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_soft_tvalid && beat_sof && (beat_profile_state == PROF_COMPILING)
        |-> !s_axis_soft_tready);

  // Open frame position inside the frame
  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q |-> (row_q <= last_row_q) && (column_q <= last_column_q));

  // Writes only into sub-banks the reader has given up
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    do_write |-> buffer_ingest_subbank_free[write_bank][write_subbank]);

  // A written beat lands where it was placed
  a_write_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    do_write |=> (ingest_buffer_write_bank == $past(write_bank))
        && (ingest_buffer_write_address == $past(write_address)));

  // A flagged beat of an ERASE_EN frame is stored as eight zero LLRs
  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    do_write |=> ingest_buffer_write_data == ($past(write_erase) ? '0 : $past(s_axis_soft_tdata)));

  c_erased_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    do_write && write_erase && (s_axis_soft_tdata != '0));

  c_erased_open :
  cover property (@(posedge clk) disable iff (!rst_n) do_open && write_erase);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buffer_write_valid |-> 32'(ingest_buffer_write_address) < FRAME_SYMS);

  // A frame other than a small frame closes into a bank that is fully read.
  // Every frame has a length inside the frame, and a small frame fits its
  // sub-bank.
  a_close_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buffer_close_valid
        |-> (ingest_buffer_close_small || buffer_ingest_bank_free[ingest_buffer_close_bank])
            && buffer_ingest_close_ready);

  a_small_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buffer_close_valid && ingest_buffer_close_small
        |-> 32'(frame_beats) <= FRAME_SYMS / SUBBANKS);

  a_close_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buffer_close_valid
        |-> (close_beats != '0)
            && (close_beats <= frame_beats)
            && ((close_beats == frame_beats)
                || close_length_error));

  // Events
  a_short_or_long :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_short && frame_long));

  a_accept_or_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_accepted && frame_invalid_profile));

  // Flush: the input is held, an open frame closes short and uncounted, and
  // a held input leaves no frame open once nothing else closes
  a_flush_no_ready :
  assert property (@(posedge clk) disable iff (!rst_n) flush_hold |-> !s_axis_soft_tready);

  a_flush_close_short :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_close |-> ingest_buffer_close_valid && close_length_error);

  a_flush_close_uncounted :
  assert property (@(posedge clk) disable iff (!rst_n) flush_close |=> !frame_short);

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush_close |=> input_idle);

  c_flush_close :
  cover property (@(posedge clk) disable iff (!rst_n) flush_close);

  c_tlast_close :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_soft_tvalid && s_axis_soft_tready && s_axis_soft_tlast && ingest_buffer_close_valid);

endmodule

bind cbt_ingest cbt_ingest_sva #(
    .SUBBANKS(SUBBANKS)
) u_cbt_ingest_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .s_axis_soft_tvalid         (s_axis_soft_tvalid),
    .s_axis_soft_tready         (s_axis_soft_tready),
    .s_axis_soft_tlast          (s_axis_soft_tlast),
    .s_axis_soft_tdata          (s_axis_soft_tdata),
    .beat_erase_flag            (s_axis_soft_tuser[TUSER_ERASE]),
    .beat_snap_erase_en         (beat_snap.user.erase_en),
    .in_en                      (in_en),
    .flush_hold                 (flush_hold),
    .beat_sof                   (beat_sof),
    .beat_profile_state         (prof_state[beat_profile]),
    .open_q                     (state_q == INGEST_OPEN),
    .row_q                      (row_q),
    .column_q                   (column_q),
    .last_row_q                 (last_row_q),
    .last_column_q              (last_column_q),
    .do_open                    (do_open),
    .do_write                   (do_write),
    .write_bank                 (write_bank),
    .write_subbank              (write_address[SUBBANK_LSB+:SUBBANK_W]),
    .write_address              (write_address),
    .ingest_buffer_write_valid  (ingest_buffer_write_valid),
    .ingest_buffer_write_bank   (ingest_buffer_write_bank),
    .ingest_buffer_write_address(ingest_buffer_write_address),
    .ingest_buffer_write_data   (ingest_buffer_write_data),
    .ingest_buffer_close_valid  (ingest_buffer_close_valid),
    .buffer_ingest_close_ready  (buffer_ingest_close_ready),
    .close_beats                (ingest_buffer_close_desc.beats),
    .close_length_error         (ingest_buffer_close_desc.length_error),
    .close_depth                (ingest_buffer_close_desc.prof.user.depth),
    .close_n                    (ingest_buffer_close_desc.prof.user.n),
    .ingest_buffer_close_bank   (ingest_buffer_close_bank),
    .ingest_buffer_close_small   (ingest_buffer_close_small),
    .buffer_ingest_bank_free    (buffer_ingest_bank_free),
    .buffer_ingest_subbank_free (buffer_ingest_subbank_free),
    .flush_close                (do_close_flush),
    .input_idle                 (input_idle),
    .frame_short                (frame_short),
    .frame_long                 (frame_long),
    .frame_accepted             (frame_accepted),
    .frame_invalid_profile      (frame_invalid_profile)
);

/* verilator lint_on SYNCASYNCNET */
