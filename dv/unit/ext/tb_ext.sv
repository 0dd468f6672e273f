// Testbench top for the extrinsic datapath, with plain vector ports
module tb_ext
  import cbt_pkg::*;
#(
    parameter int unsigned TAG_BITS = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              in_valid,
    output logic                              in_ready,
    input  logic [    BITS_PER_SYM*LLR_W-1:0] in_llr,
    input  logic [       EXT_CANDS*SYM_W-1:0] in_cand_sym,
    input  logic [             EXT_CANDS-1:0] in_cand_valid,
    input  logic [EXT_CANDS*EXT_METRIC_W-1:0] in_cand_metric,
    input  logic [            EXT_CAND_W-1:0] in_best,
    input  logic [                BETA_W-1:0] in_beta,
    input  logic [              TAG_BITS-1:0] in_tag,
    output logic                              out_valid,
    input  logic                              out_ready,
    output logic [             EXT_SYM_W-1:0] out_ext,
    output logic [              TAG_BITS-1:0] out_tag
);

  cbt_extrinsic #(
      .TAG_BITS(TAG_BITS)
  ) u_extrinsic (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_llr        (in_llr),
      .in_cand_sym   (in_cand_sym),
      .in_cand_valid (in_cand_valid),
      .in_cand_metric(in_cand_metric),
      .in_best       (in_best),
      .in_beta       (in_beta),
      .in_tag        (in_tag),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_ext       (out_ext),
      .out_tag       (out_tag)
  );

endmodule
