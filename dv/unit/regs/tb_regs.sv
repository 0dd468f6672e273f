// Testbench top for cbt_regs with the struct ports flattened for cocotb
module tb_regs
  import cbt_pkg::*;
#(
    localparam int unsigned SNAP_W  = $bits(prof_snap_t),
    localparam int unsigned GEN_W   = $bits(gen_poly_t),
    localparam int unsigned STATE_W = $bits(prof_state_e)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // APB
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic [          APB_ADDR_W-1:0] paddr,
    input  logic [          APB_DATA_W-1:0] pwdata,
    input  logic [                     3:0] pstrb,
    input  logic [                     2:0] pprot,
    output logic                            pready,
    output logic [          APB_DATA_W-1:0] prdata,
    output logic                            pslverr,
    // Control outputs
    output logic                            ctrl_in_en,
    output logic                            ctrl_enc_en,
    output logic                            ctrl_flush_start,
    input  logic                            flush_active,
    output logic [                     7:0] screen_thr,
    output logic [                    23:0] watchdog,
    output logic [                    23:0] comb_timeout,
    output logic [          AXI_ADDR_W-1:0] slot_base,
    output logic [          AXI_ADDR_W-1:0] ring_base,
    output logic [          AXI_ADDR_W-1:0] ext_base,
    output logic [                     4:0] ring_log2,
    output logic [               SEQ_W-1:0] cons_idx,
    // Status inputs
    input  logic [               SEQ_W-1:0] prod_idx,
    input  logic                            dma_halted,
    input  logic [               SEQ_W-1:0] dma_err_seq,
    input  logic                            input_idle,
    // Compiled profiles
    output logic [     PROFILES*SNAP_W-1:0] prof_table_flat,
    output logic [    PROFILES*STATE_W-1:0] prof_state_flat,
    output logic [      PROFILES*GEN_W-1:0] prof_gen_flat,
    // Events
    input  logic [$bits(stat_events_t)-1:0] stat_events_flat,
    input  logic [         IRQ_SOURCES-1:0] irq_events,
    output logic                            irq
);

  prof_snap_t   [PROFILES-1:0] prof_table;
  prof_state_e  [PROFILES-1:0] prof_state;
  gen_poly_t    [PROFILES-1:0] prof_gen;
  stat_events_t                stat_events;

  assign prof_table_flat = prof_table;
  assign prof_state_flat = prof_state;
  assign prof_gen_flat   = prof_gen;
  assign stat_events     = stat_events_flat;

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
      .ctrl_enc_en     (ctrl_enc_en),
      .ctrl_flush_start(ctrl_flush_start),
      .flush_active    (flush_active),
      .screen_thr      (screen_thr),
      .watchdog        (watchdog),
      .comb_timeout    (comb_timeout),
      .slot_base       (slot_base),
      .ring_base       (ring_base),
      .ext_base        (ext_base),
      .ring_log2       (ring_log2),
      .cons_idx        (cons_idx),
      .prod_idx        (prod_idx),
      .dma_halted      (dma_halted),
      .dma_err_seq     (dma_err_seq),
      .input_idle      (input_idle),
      .prof_table      (prof_table),
      .prof_state      (prof_state),
      .prof_gen        (prof_gen),
      .stat_events     (stat_events),
      .irq_events      (irq_events),
      .irq             (irq)
  );

endmodule
