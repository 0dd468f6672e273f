// Testbench top: ingest, deinterleaver and combining store in a chain
module tb_ingest
  import cbt_pkg::*;
#(
    parameter int unsigned SUBBANKS = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Soft input stream
    input  logic                           s_axis_soft_tvalid,
    output logic                           s_axis_soft_tready,
    input  logic        [SOFT_TDATA_W-1:0] s_axis_soft_tdata,
    input  logic        [SOFT_TUSER_W-1:0] s_axis_soft_tuser,
    input  logic                           s_axis_soft_tlast,
    // Control and profile table stub
    input  logic                           in_en,
    input  logic                           flush_hold,
    input  logic        [            23:0] comb_timeout,
    input  logic                           flush_drain,
    input  prof_snap_t  [    PROFILES-1:0] prof_table,
    input  prof_state_e [    PROFILES-1:0] prof_state,
    // Word entry
    output logic                           comb_entry_valid,
    input  logic                           comb_entry_ready,
    output sym_llr_t                       comb_entry_llr,
    output logic                           comb_entry_first,
    output logic                           comb_entry_last,
    output logic                           comb_entry_poison,
    output word_hdr_t                      comb_entry_hdr,
    // Status and events
    output logic                           input_idle,
    output logic                           frame_accepted,
    output logic                           frame_invalid_profile,
    output logic                           frame_short,
    output logic                           frame_long,
    output logic                           beat_dropped,
    output logic                           drop_event,
    output logic                           parity_error,
    output logic                           buffer_idle,
    output logic                           combine_idle,
    output logic                           copy_late,
    output logic                           copy_duplicate,
    output logic                           copy_profile_mismatch,
    output logic                           slot_evicted,
    output logic                           slot_timeout,
    output logic                           comb_drop_event,
    output logic        [             1:0] comb_parity_errors,
    // The events above in one word, frame_accepted in bit 0
    output logic        [            14:0] tb_events
);

  // Ingest to frame buffer
  logic                                         ingest_buffer_write_valid;
  logic                                         ingest_buffer_write_bank;
  logic        [  BEAT_IDX_W-1:0]               ingest_buffer_write_address;
  logic        [SOFT_TDATA_W-1:0]               ingest_buffer_write_data;
  logic                                         ingest_buffer_close_valid;
  logic                                         buffer_ingest_close_ready;
  frame_desc_t                                  ingest_buffer_close_desc;
  logic                                         ingest_buffer_close_bank;
  logic                                         ingest_buffer_close_small;
  logic        [$clog2(SUBBANKS)-1:0]           ingest_buffer_close_subbank;
  logic        [       POS_W-1:0]               ingest_buffer_close_row;
  logic        [     DEPTH_W-1:0]               ingest_buffer_close_column;
  logic        [             1:0]               buffer_ingest_bank_free;
  logic        [             1:0][SUBBANKS-1:0] buffer_ingest_subbank_free;

  // Frame buffer to combining unit
  logic                                         buffer_combine_desc_valid;
  logic                                         combine_buffer_desc_ready;
  frame_desc_t                                  buffer_combine_desc;
  logic                                         buffer_combine_valid;
  logic                                         combine_buffer_ready;
  logic        [SOFT_TDATA_W-1:0]               buffer_combine_llr;
  logic                                         buffer_combine_poison;
  logic                                         buffer_combine_first;
  logic                                         buffer_combine_last;
  logic                                         buffer_combine_frame_last;
  logic        [    CW_IDX_W-1:0]               buffer_combine_cw_index;
  logic                                         buffer_combine_incomplete;

  cbt_ingest #(
      .SUBBANKS(SUBBANKS)
  ) u_ingest (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axis_soft_tvalid         (s_axis_soft_tvalid),
      .s_axis_soft_tready         (s_axis_soft_tready),
      .s_axis_soft_tdata          (s_axis_soft_tdata),
      .s_axis_soft_tuser          (s_axis_soft_tuser),
      .s_axis_soft_tlast          (s_axis_soft_tlast),
      .in_en                      (in_en),
      .flush_hold                 (flush_hold),
      .prof_table                 (prof_table),
      .prof_state                 (prof_state),
      .ingest_buffer_write_valid  (ingest_buffer_write_valid),
      .ingest_buffer_write_bank   (ingest_buffer_write_bank),
      .ingest_buffer_write_address(ingest_buffer_write_address),
      .ingest_buffer_write_data   (ingest_buffer_write_data),
      .ingest_buffer_close_valid  (ingest_buffer_close_valid),
      .buffer_ingest_close_ready  (buffer_ingest_close_ready),
      .ingest_buffer_close_desc   (ingest_buffer_close_desc),
      .ingest_buffer_close_bank   (ingest_buffer_close_bank),
      .ingest_buffer_close_small  (ingest_buffer_close_small),
      .ingest_buffer_close_subbank (ingest_buffer_close_subbank),
      .ingest_buffer_close_row    (ingest_buffer_close_row),
      .ingest_buffer_close_column (ingest_buffer_close_column),
      .buffer_ingest_bank_free    (buffer_ingest_bank_free),
      .buffer_ingest_subbank_free (buffer_ingest_subbank_free),
      .input_idle                 (input_idle),
      .frame_accepted             (frame_accepted),
      .frame_invalid_profile      (frame_invalid_profile),
      .frame_short                (frame_short),
      .frame_long                 (frame_long),
      .beat_dropped               (beat_dropped),
      .drop_event                 (drop_event)
  );

  cbt_deinterleave #(
      .SUBBANKS(SUBBANKS)
  ) u_deinterleave (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ingest_buffer_write_valid  (ingest_buffer_write_valid),
      .ingest_buffer_write_bank   (ingest_buffer_write_bank),
      .ingest_buffer_write_address(ingest_buffer_write_address),
      .ingest_buffer_write_data   (ingest_buffer_write_data),
      .ingest_buffer_close_valid  (ingest_buffer_close_valid),
      .buffer_ingest_close_ready  (buffer_ingest_close_ready),
      .ingest_buffer_close_desc   (ingest_buffer_close_desc),
      .ingest_buffer_close_bank   (ingest_buffer_close_bank),
      .ingest_buffer_close_small  (ingest_buffer_close_small),
      .ingest_buffer_close_subbank (ingest_buffer_close_subbank),
      .ingest_buffer_close_row    (ingest_buffer_close_row),
      .ingest_buffer_close_column (ingest_buffer_close_column),
      .buffer_ingest_bank_free    (buffer_ingest_bank_free),
      .buffer_ingest_subbank_free (buffer_ingest_subbank_free),
      .buffer_combine_desc_valid  (buffer_combine_desc_valid),
      .combine_buffer_desc_ready  (combine_buffer_desc_ready),
      .buffer_combine_desc        (buffer_combine_desc),
      .buffer_combine_valid       (buffer_combine_valid),
      .combine_buffer_ready       (combine_buffer_ready),
      .buffer_combine_llr         (buffer_combine_llr),
      .buffer_combine_poison      (buffer_combine_poison),
      .buffer_combine_first       (buffer_combine_first),
      .buffer_combine_last        (buffer_combine_last),
      .buffer_combine_frame_last  (buffer_combine_frame_last),
      .buffer_combine_cw_index    (buffer_combine_cw_index),
      .buffer_combine_incomplete  (buffer_combine_incomplete),
      .buffer_idle                (buffer_idle),
      .parity_error               (parity_error)
  );

  cbt_combine u_combine (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .buffer_combine_desc_valid(buffer_combine_desc_valid),
      .combine_buffer_desc_ready(combine_buffer_desc_ready),
      .buffer_combine_desc      (buffer_combine_desc),
      .buffer_combine_valid     (buffer_combine_valid),
      .combine_buffer_ready     (combine_buffer_ready),
      .buffer_combine_llr       (buffer_combine_llr),
      .buffer_combine_poison    (buffer_combine_poison),
      .buffer_combine_first     (buffer_combine_first),
      .buffer_combine_last      (buffer_combine_last),
      .buffer_combine_frame_last(buffer_combine_frame_last),
      .buffer_combine_cw_index  (buffer_combine_cw_index),
      .buffer_combine_incomplete(buffer_combine_incomplete),
      .comb_entry_valid         (comb_entry_valid),
      .comb_entry_ready         (comb_entry_ready),
      .comb_entry_llr           (comb_entry_llr),
      .comb_entry_first         (comb_entry_first),
      .comb_entry_last          (comb_entry_last),
      .comb_entry_poison        (comb_entry_poison),
      .comb_entry_hdr           (comb_entry_hdr),
      .comb_timeout             (comb_timeout),
      .flush_drain              (flush_drain),
      .combine_idle             (combine_idle),
      .copy_late                (copy_late),
      .copy_duplicate           (copy_duplicate),
      .copy_profile_mismatch    (copy_profile_mismatch),
      .slot_evicted             (slot_evicted),
      .slot_timeout             (slot_timeout),
      .drop_event               (comb_drop_event),
      .parity_errors            (comb_parity_errors)
  );

  assign tb_events = {comb_parity_errors, comb_drop_event, slot_timeout, slot_evicted,
                      copy_profile_mismatch, copy_duplicate, copy_late, parity_error, drop_event,
                      beat_dropped, frame_long, frame_short, frame_invalid_profile, frame_accepted};

endmodule
