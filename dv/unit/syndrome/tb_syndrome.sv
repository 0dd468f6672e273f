// Testbench top for the syndrome unit, word context in plain ports
module tb_syndrome
  import cbt_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    output logic                                          in_ready,
    input  logic       [            SYM_W-1:0]            in_sym,
    input  logic                                          in_erased,
    input  logic                                          in_first,
    input  logic                                          in_last,
    input  logic                                          in_poison,
    input  logic       [             NK_W-1:0]            in_nk,
    input  gf_red_t                                       in_red,
    input  logic       [            SYM_W-1:0]            in_poly,
    input  logic       [            SYM_W-1:0]            in_alpha_top,
    input  logic       [           NK_MAX-1:0][SYM_W-1:0] in_roots,
    input  logic                                          in_poisoned,
    input  logic       [$bits(word_ctx_t)-1:0]            in_ctx_fill,
    output logic       [$bits(word_ctx_t)-1:0]            in_ctx_other,
    output logic                                          out_valid,
    input  logic                                          out_ready,
    output syndromes_t                                    out_syndromes,
    output logic       [      ERASE_CNT_W-1:0]            out_erase_count,
    output logic       [     ERASE_POINTS-1:0][SYM_W-1:0] out_erase_points,
    output logic                                          out_poisoned,
    output logic       [$bits(word_ctx_t)-1:0]            out_ctx_other
);

  word_ctx_t ctx;
  word_ctx_t ctx_other;
  word_ctx_t syn_ctx;
  word_ctx_t syn_ctx_other;
  erasures_t erasures;

  // Random context with the fields the unit reads
  always_comb begin
    ctx                = word_ctx_t'(in_ctx_fill);
    ctx.hdr.prof.nk    = in_nk;
    ctx.hdr.prof.t     = T_W'(in_nk >> 1);
    ctx.hdr.prof.red   = in_red;
    ctx.hdr.prof.user.poly = in_poly;
    ctx.hdr.prof.alpha_top = in_alpha_top;
    ctx.hdr.prof.roots = in_roots;
    ctx.hdr.poisoned   = in_poisoned;
  end

  // Everything but the poison flag, which is compared on its own
  always_comb begin
    ctx_other                  = ctx;
    ctx_other.hdr.poisoned     = 1'b0;
    syn_ctx_other              = syn_ctx;
    syn_ctx_other.hdr.poisoned = 1'b0;
  end

  assign in_ctx_other  = ctx_other;
  assign out_ctx_other = syn_ctx_other;
  assign out_poisoned  = syn_ctx.hdr.poisoned;
  assign out_erase_count  = erasures.count;
  assign out_erase_points = erasures.point;

  cbt_syndrome u_syndrome (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_syn_valid  (in_valid),
      .entry_syn_ready  (in_ready),
      .entry_syn_sym    (in_sym),
      .entry_syn_erased (in_erased),
      .entry_syn_first  (in_first),
      .entry_syn_last   (in_last),
      .entry_syn_poison (in_poison),
      .entry_syn_ctx    (ctx),
      .syn_kes_valid    (out_valid),
      .syn_kes_ready    (out_ready),
      .syn_kes_syndromes(out_syndromes),
      .syn_kes_erasures (erasures),
      .syn_kes_ctx      (syn_ctx)
  );

endmodule
