// Checks for cbt_combine

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_combine_sva
  import cbt_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       buffer_combine_desc_valid,
    input logic                       combine_buffer_desc_ready,
    input logic                       desc_in_ready,
    input logic                       desc_head_valid,
    input logic      [    COPY_W-1:0] head_copy,
    input logic                       head_last_copy,
    input logic      [BEAT_CNT_W-1:0] head_beats,
    input logic                       head_length_error,
    input logic      [   DEPTH_W-1:0] head_depth,
    input logic      [     POS_W-1:0] head_n,
    input logic                       buffer_combine_valid,
    input logic                       buffer_combine_frame_last,
    input logic                       buffer_combine_last,
    input logic                       comb_entry_valid,
    input logic                       comb_entry_ready,
    input sym_llr_t                   comb_entry_llr,
    input logic                       comb_entry_first,
    input logic                       comb_entry_last,
    input logic                       comb_entry_poison,
    input word_hdr_t                  comb_entry_hdr,
    input logic                       frame_multicopy_dropped
);

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {comb_entry_valid, combine_buffer_desc_ready, frame_multicopy_dropped}
  ));

  // Every streaming symbol has its frame descriptor in the queue
  a_symbol_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_combine_valid |-> desc_head_valid);

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_combine_desc_valid && combine_buffer_desc_ready |-> desc_in_ready);

  a_frame_last_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_combine_valid && buffer_combine_frame_last |-> buffer_combine_last);

  // Only single copies reach word entry, each with a one-copy header
  a_single_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_entry_valid |-> (head_copy == '0) && head_last_copy);

  // A frame without the length-error flag has exactly D x n beats
  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_head_valid && !head_length_error
        |-> head_beats == BEAT_CNT_W'(head_depth) * BEAT_CNT_W'(head_n));

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_entry_valid && comb_entry_first
        |-> (comb_entry_hdr.copies == '0) && !comb_entry_hdr.poisoned
            && !$isunknown(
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

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) frame_multicopy_dropped);

endmodule

bind cbt_combine cbt_combine_sva u_cbt_combine_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .buffer_combine_desc_valid(buffer_combine_desc_valid),
    .combine_buffer_desc_ready(combine_buffer_desc_ready),
    .desc_in_ready            (desc_in_ready),
    .desc_head_valid          (desc_head_valid),
    .head_copy                (desc_head.copy),
    .head_last_copy           (desc_head.last_copy),
    .head_beats               (desc_head.beats),
    .head_length_error        (desc_head.length_error),
    .head_depth               (desc_head.prof.user.depth),
    .head_n                   (desc_head.prof.user.n),
    .buffer_combine_valid     (buffer_combine_valid),
    .buffer_combine_frame_last(buffer_combine_frame_last),
    .buffer_combine_last      (buffer_combine_last),
    .comb_entry_valid         (comb_entry_valid),
    .comb_entry_ready         (comb_entry_ready),
    .comb_entry_llr           (comb_entry_llr),
    .comb_entry_first         (comb_entry_first),
    .comb_entry_last          (comb_entry_last),
    .comb_entry_poison        (comb_entry_poison),
    .comb_entry_hdr           (comb_entry_hdr),
    .frame_multicopy_dropped  (frame_multicopy_dropped)
);

/* verilator lint_on SYNCASYNCNET */
