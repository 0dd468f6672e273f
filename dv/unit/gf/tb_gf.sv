// Testbench top for the GF multiplier, the inverter and the package functions
module tb_gf #(
    parameter int unsigned TAG_W = 12
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Multiplier
    input  cbt_pkg::gf_t                 mul_a,
    input  cbt_pkg::gf_t                 mul_b,
    input  cbt_pkg::gf_red_t             mul_red,
    output cbt_pkg::gf_t                 mul_product,
    // Package functions
    input  cbt_pkg::gf_t                 fn_poly,
    output cbt_pkg::gf_red_t             fn_red,
    output cbt_pkg::gf_t                 fn_product,
    output cbt_pkg::gf_t                 fn_square,
    output cbt_pkg::gf_t                 fn_inverse,
    // Inverter
    input  logic                         inv_in_valid,
    input  cbt_pkg::gf_t                 inv_in_operand,
    input  cbt_pkg::gf_red_t             inv_in_red,
    input  logic             [TAG_W-1:0] inv_in_tag,
    output logic                         inv_out_valid,
    output cbt_pkg::gf_t                 inv_out_inverse,
    output cbt_pkg::gf_red_t             inv_out_red,
    output logic             [TAG_W-1:0] inv_out_tag,
    output logic             [     31:0] inv_latency
);

  cbt_gf_mul u_gf_mul (
      .a_in       (mul_a),
      .b_in       (mul_b),
      .red_in     (mul_red),
      .product_out(mul_product)
  );

  assign fn_red     = cbt_gf_pkg::gf_red_from_poly(fn_poly);
  assign fn_product = cbt_gf_pkg::gf_mul_f(mul_a, mul_b, fn_red);
  assign fn_square  = cbt_gf_pkg::gf_sq_f(mul_a, fn_red);
  assign fn_inverse = cbt_gf_pkg::gf_inv_f(mul_a, fn_red);

  cbt_gf_inv #(
      .TAG_W(TAG_W)
  ) u_gf_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (inv_in_valid),
      .in_operand (inv_in_operand),
      .in_red     (inv_in_red),
      .in_tag     (inv_in_tag),
      .out_valid  (inv_out_valid),
      .out_inverse(inv_out_inverse),
      .out_red    (inv_out_red),
      .out_tag    (inv_out_tag),
      .clear      (1'b0)
  );

  assign inv_latency = u_gf_inv.LATENCY;

endmodule
