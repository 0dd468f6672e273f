// Checks for cbt_encoder

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_encoder_sva
  import cbt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         enc_en,
    input logic                         s_axis_enc_tvalid,
    input logic                         s_axis_enc_tready,
    input logic                         m_axis_enc_tvalid,
    input logic                         m_axis_enc_tready,
    input logic [ SYM_W-1:0]            m_axis_enc_tdata,
    input logic                         m_axis_enc_tlast,
    input logic [       1:0]            phase_q,
    input logic [ POS_W-1:0]            count_q,
    input logic                         s0_valid_q,
    input logic                         s0_consume,
    input logic                         in_forward,
    input logic [  NK_W-1:0]            snap_nk_q,
    input logic [NK_MAX-1:0][SYM_W-1:0] par_q,
    input logic [ SYM_W-1:0]            top_q,
    input logic                         enc_length_error,
    input logic                         enc_invalid_profile
);

  localparam logic [1:0] PHASE_MSG = 2'd0;
  localparam logic [1:0] PHASE_PARITY = 2'd2;

  // Nothing moves in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axis_enc_tready && !m_axis_enc_tvalid);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_enc_tready, m_axis_enc_tvalid, enc_length_error, enc_invalid_profile}
  ));

  // Output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_enc_tvalid && !m_axis_enc_tready |=>
      m_axis_enc_tvalid && $stable(
      m_axis_enc_tdata
  ) && $stable(
      m_axis_enc_tlast
  ));

  // Input closed while disabled and while parity is sent, except on the last parity byte
  a_ready_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_enc_tready |-> enc_en);

  a_no_input_during_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase_q == PHASE_PARITY && count_q != 8'd1 |-> !s_axis_enc_tready);

  // The input stage is never overwritten
  a_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_forward |-> !s0_valid_q || s0_consume);

  a_stage_empty_outside_message :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q != PHASE_MSG |-> !s0_valid_q);

  // The top flop mirrors the x^(nk-1) stage of the LFSR
  a_top_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_nk_q >= 6'd2 && snap_nk_q <= 6'(NK_MAX) |-> top_q == par_q[snap_nk_q-1'b1]);

  // A parity count is never zero
  a_count_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q != PHASE_MSG |-> count_q != '0);

  c_first_byte_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    enc_en && s_axis_enc_tvalid && !s_axis_enc_tready && phase_q == PHASE_MSG && !s0_valid_q);

  c_gapless_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_enc_tvalid && m_axis_enc_tready && m_axis_enc_tlast ##1 m_axis_enc_tvalid);

endmodule

bind cbt_encoder cbt_encoder_sva u_cbt_encoder_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .enc_en             (enc_en),
    .s_axis_enc_tvalid  (s_axis_enc_tvalid),
    .s_axis_enc_tready  (s_axis_enc_tready),
    .m_axis_enc_tvalid  (m_axis_enc_tvalid),
    .m_axis_enc_tready  (m_axis_enc_tready),
    .m_axis_enc_tdata   (m_axis_enc_tdata),
    .m_axis_enc_tlast   (m_axis_enc_tlast),
    .phase_q            (phase_q),
    .count_q            (count_q),
    .s0_valid_q         (s0_valid_q),
    .s0_consume         (s0_consume),
    .in_forward         (in_forward),
    .snap_nk_q          (snap_nk_q),
    .par_q              (par_q),
    .top_q              (top_q),
    .enc_length_error   (enc_length_error),
    .enc_invalid_profile(enc_invalid_profile)
);

/* verilator lint_on SYNCASYNCNET */
