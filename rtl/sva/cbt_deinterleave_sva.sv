// Checks for cbt_deinterleave

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_deinterleave_sva
  import cbt_pkg::*;
#(
    parameter int unsigned SUBBANKS = 4
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic        [                 1:0][            SUBBANKS-1:0] ram_read_enable,
    input logic        [                 1:0][            SUBBANKS-1:0] ram_write_enable,
    input logic                                                         ingest_buffer_close_valid,
    input logic                                                         ingest_buffer_close_bank,
    input logic                                                         ingest_buffer_close_small,
    input logic        [$clog2(SUBBANKS)-1:0]                           ingest_buffer_close_subbank,
    input logic                                                         close_in_ready,
    input logic        [                 1:0]                           buffer_ingest_bank_free,
    input logic        [                 1:0][            SUBBANKS-1:0] buffer_ingest_subbank_free,
    input logic        [                 1:0][$clog2(SUBBANKS + 2)-1:0] busy_q,
    input logic                                                         push_s2,
    input logic                                                         out_in_ready,
    input logic                                                         frame_last_s2,
    input logic                                                         bank_s2,
    input logic                                                         small_s2,
    input logic        [$clog2(SUBBANKS)-1:0]                           subbank_s2,
    input logic                                                         retry_s2,
    input logic                                                         valid_held_q,
    input logic                                                         valid_s1_q,
    input logic                                                         retried_s1,
    input logic                                                         present_s1,
    input logic                                                         error_s1,
    input logic                                                         buffer_combine_desc_valid,
    input logic                                                         combine_buffer_desc_ready,
    input frame_desc_t                                                  buffer_combine_desc,
    input logic                                                         buffer_combine_valid,
    input logic                                                         combine_buffer_ready,
    input logic        [    SOFT_TDATA_W-1:0]                           buffer_combine_llr,
    input logic                                                         buffer_combine_poison,
    input logic                                                         buffer_combine_first,
    input logic                                                         buffer_combine_last
);

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ram_read_enable,
        ram_write_enable,
        push_s2,
        retry_s2,
        buffer_combine_valid,
        buffer_combine_desc_valid
      }
  ));

  // A reader and a writer never share a RAM
  a_port_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_read_enable & ram_write_enable) == '0);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_read_enable));

  // Queues never overflow
  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buffer_close_valid |-> close_in_ready);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_s2 |-> out_in_ready);

  // A frame other than a small frame closes only into a bank that is fully
  // read. A small frame closes into a sub-bank that no closed frame holds, and
  // its last symbol hands that sub-bank back.
  a_close_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buffer_close_valid && !ingest_buffer_close_small
        |-> buffer_ingest_bank_free[ingest_buffer_close_bank]);

  a_small_close_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buffer_close_valid && ingest_buffer_close_small
        |-> buffer_ingest_subbank_free[ingest_buffer_close_bank][ingest_buffer_close_subbank]);

  a_small_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_s2 && frame_last_s2 && small_s2
        |=> buffer_ingest_subbank_free[$past(
      bank_s2
  )][$past(
      subbank_s2
  )]);

  // One frame other than a small frame and one small frame per sub-bank at most
  a_bank_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(busy_q[0]) <= SUBBANKS + 1) && (32'(busy_q[1]) <= SUBBANKS + 1));

  c_small_frames_in_bank :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(busy_q[0]) >= 3);

  // Retries: one at a time, straight back into stage 1
  a_retry_alone :
  assert property (@(posedge clk) disable iff (!rst_n) retry_s2 |-> !valid_held_q);

  a_retry_reissue :
  assert property (@(posedge clk) disable iff (!rst_n) retry_s2 |=> valid_s1_q && retried_s1);

  a_missing_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1_q && !present_s1 |-> !error_s1);

  // Handshakes
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_combine_desc_valid && !combine_buffer_desc_ready
        |=> buffer_combine_desc_valid && $stable(
      buffer_combine_desc
  ));

  a_symbol_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_combine_valid && !combine_buffer_ready
        |=> buffer_combine_valid && $stable(
      buffer_combine_llr
  ) && $stable(
      {buffer_combine_poison, buffer_combine_first, buffer_combine_last}
  ));

  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry_s2);

  c_retry_with_held :
  cover property (@(posedge clk) disable iff (!rst_n) retry_s2 && valid_s1_q);

endmodule

bind cbt_deinterleave cbt_deinterleave_sva #(
    .SUBBANKS(SUBBANKS)
) u_cbt_deinterleave_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ram_read_enable            (ram_read_enable),
    .ram_write_enable           (ram_write_enable),
    .ingest_buffer_close_valid  (ingest_buffer_close_valid),
    .ingest_buffer_close_bank   (ingest_buffer_close_bank),
    .ingest_buffer_close_small  (ingest_buffer_close_small),
    .ingest_buffer_close_subbank(ingest_buffer_close_subbank),
    .close_in_ready             (close_in_ready),
    .buffer_ingest_bank_free    (buffer_ingest_bank_free),
    .buffer_ingest_subbank_free (buffer_ingest_subbank_free),
    .busy_q                     (busy_q),
    .push_s2                    (push_s2),
    .out_in_ready               (out_in_ready),
    .frame_last_s2              (position_s2_q.frame_last),
    .bank_s2                    (position_s2_q.bank),
    .small_s2                   (position_s2_q.small_frame),
    .subbank_s2                 (position_s2_q.address[SUBBANK_LSB+:SUBBANK_W]),
    .retry_s2                   (retry_s2),
    .valid_held_q               (valid_held_q),
    .valid_s1_q                 (valid_s1_q),
    .retried_s1                 (position_s1_q.retried),
    .present_s1                 (position_s1_q.present),
    .error_s1                   (error_s1),
    .buffer_combine_desc_valid  (buffer_combine_desc_valid),
    .combine_buffer_desc_ready  (combine_buffer_desc_ready),
    .buffer_combine_desc        (buffer_combine_desc),
    .buffer_combine_valid       (buffer_combine_valid),
    .combine_buffer_ready       (combine_buffer_ready),
    .buffer_combine_llr         (buffer_combine_llr),
    .buffer_combine_poison      (buffer_combine_poison),
    .buffer_combine_first       (buffer_combine_first),
    .buffer_combine_last        (buffer_combine_last)
);

/* verilator lint_on SYNCASYNCNET */
