// Testbench top: register block and encoder, wired as in the block top
module tb_encoder
  import cbt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // APB
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [ APB_ADDR_W-1:0] paddr,
    input  logic [ APB_DATA_W-1:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic                   pready,
    output logic [ APB_DATA_W-1:0] prdata,
    output logic                   pslverr,
    output logic                   irq,
    // Encoder streams
    input  logic                   s_axis_enc_tvalid,
    output logic                   s_axis_enc_tready,
    input  logic [      SYM_W-1:0] s_axis_enc_tdata,
    input  logic [ENC_TUSER_W-1:0] s_axis_enc_tuser,
    input  logic                   s_axis_enc_tlast,
    output logic                   m_axis_enc_tvalid,
    input  logic                   m_axis_enc_tready,
    output logic [      SYM_W-1:0] m_axis_enc_tdata,
    output logic                   m_axis_enc_tlast,
    // Observation
    output logic                   enc_en,
    output logic                   enc_length_error,
    output logic                   enc_invalid_profile,
    output logic [ PROFILES*2-1:0] prof_state_flat
);

  prof_snap_t   [   PROFILES-1:0] prof_table;
  prof_state_e  [   PROFILES-1:0] prof_state;
  gen_poly_t    [   PROFILES-1:0] prof_gen;
  stat_events_t                   stat_events;
  logic         [IRQ_SOURCES-1:0] irq_events;

  logic                           ctrl_in_en;
  logic                           ctrl_flush_start;
  logic         [            7:0] screen_thr;
  logic         [           23:0] watchdog;
  logic         [           23:0] comb_timeout;
  logic         [ AXI_ADDR_W-1:0] slot_base;
  logic         [ AXI_ADDR_W-1:0] ring_base;
  logic         [            4:0] ring_log2;
  logic         [      SEQ_W-1:0] cons_idx;
  logic                           unused_outputs;

  assign unused_outputs  = ^{ctrl_in_en, ctrl_flush_start, screen_thr, watchdog, comb_timeout,
                             slot_base, ring_base, ring_log2, cons_idx};
  assign prof_state_flat = prof_state;

  // Only the encoder's events are live here
  always_comb begin
    stat_events                     = '0;
    stat_events.enc_length_error    = enc_length_error;
    stat_events.enc_invalid_profile = enc_invalid_profile;
    irq_events                      = '0;
    irq_events[IRQ_DROP]            = enc_invalid_profile;
  end

  cbt_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .ctrl_in_en      (ctrl_in_en),
      .ctrl_enc_en     (enc_en),
      .ctrl_flush_start(ctrl_flush_start),
      .flush_active    (1'b0),
      .screen_thr      (screen_thr),
      .watchdog        (watchdog),
      .comb_timeout    (comb_timeout),
      .slot_base       (slot_base),
      .ring_base       (ring_base),
      .ring_log2       (ring_log2),
      .cons_idx        (cons_idx),
      .prod_idx        ('0),
      .dma_halted      (1'b0),
      .dma_err_seq     ('0),
      .input_idle      (1'b1),
      .prof_table      (prof_table),
      .prof_state      (prof_state),
      .prof_gen        (prof_gen),
      .stat_events     (stat_events),
      .irq_events      (irq_events),
      .irq             (irq)
  );

  cbt_encoder u_encoder (
      .clk                (clk),
      .rst_n              (rst_n),
      .enc_en             (enc_en),
      .s_axis_enc_tvalid  (s_axis_enc_tvalid),
      .s_axis_enc_tready  (s_axis_enc_tready),
      .s_axis_enc_tdata   (s_axis_enc_tdata),
      .s_axis_enc_tuser   (s_axis_enc_tuser),
      .s_axis_enc_tlast   (s_axis_enc_tlast),
      .m_axis_enc_tvalid  (m_axis_enc_tvalid),
      .m_axis_enc_tready  (m_axis_enc_tready),
      .m_axis_enc_tdata   (m_axis_enc_tdata),
      .m_axis_enc_tlast   (m_axis_enc_tlast),
      .prof_table         (prof_table),
      .prof_state         (prof_state),
      .prof_gen           (prof_gen),
      .enc_length_error   (enc_length_error),
      .enc_invalid_profile(enc_invalid_profile)
  );

endmodule
