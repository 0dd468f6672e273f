// Testbench top for the key-equation solver, word context in plain ports
module tb_kes
  import cbt_pkg::*;
#(
    parameter bit TAKE_AT_HANDOVER = 1'b1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    output logic                               in_ready,
    input  syndromes_t                         in_syndromes,
    input  erasures_t                          in_erasures,
    input  logic       [             NK_W-1:0] in_nk,
    input  gf_red_t                            in_red,
    input  logic       [$bits(word_ctx_t)-1:0] in_ctx_fill,
    output logic       [$bits(word_ctx_t)-1:0] in_ctx,
    output logic                               out_valid,
    input  logic                               out_ready,
    output errata_t                            out_locator,
    output errata_eval_t                       out_evaluator,
    output logic       [             NK_W-1:0] out_length,
    output logic       [      ERASE_CNT_W-1:0] out_erasures,
    output syndromes_t                         out_syndromes,
    output logic       [$bits(word_ctx_t)-1:0] out_ctx
);

  word_ctx_t ctx;
  word_ctx_t kes_ctx;

  // Random context with the fields the solver reads
  always_comb begin
    ctx              = word_ctx_t'(in_ctx_fill);
    ctx.hdr.prof.nk  = in_nk;
    ctx.hdr.prof.t   = T_W'(in_nk >> 1);
    ctx.hdr.prof.red = in_red;
  end

  assign in_ctx  = ctx;
  assign out_ctx = kes_ctx;

  cbt_kes #(
      .TAKE_AT_HANDOVER(TAKE_AT_HANDOVER)
  ) u_kes (
      .clk                (clk),
      .rst_n              (rst_n),
      .syn_kes_valid      (in_valid),
      .syn_kes_ready      (in_ready),
      .syn_kes_syndromes  (in_syndromes),
      .syn_kes_erasures   (in_erasures),
      .syn_kes_ctx        (ctx),
      .kes_chien_valid    (out_valid),
      .kes_chien_ready    (out_ready),
      .kes_chien_locator  (out_locator),
      .kes_chien_evaluator(out_evaluator),
      .kes_chien_length   (out_length),
      .kes_chien_erasures (out_erasures),
      .kes_chien_syndromes(out_syndromes),
      .kes_chien_ctx      (kes_ctx)
  );

endmodule
