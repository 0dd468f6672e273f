// Processing element of the key-equation solver: delta <- gamma*a + delta0*b,
// theta <- swap ? a : b
module cbt_kes_pe
  import cbt_pkg::*;
(
    input  logic    clk,
    input  logic    load_en,
    input  logic    step_en,
    input  gf_t     init_value,
    input  gf_red_t red,
    input  gf_t     gamma,
    input  gf_t     delta0,
    input  logic    swap,
    input  gf_t     a_in,
    input  gf_t     b_in,
    output gf_t     delta_q,
    output gf_t     theta_q
);

  gf_t gamma_product;
  gf_t delta0_product;

  cbt_gf_mul u_gamma_mul (
      .a_in       (gamma),
      .b_in       (a_in),
      .red_in     (red),
      .product_out(gamma_product)
  );

  cbt_gf_mul u_delta0_mul (
      .a_in       (delta0),
      .b_in       (b_in),
      .red_in     (red),
      .product_out(delta0_product)
  );

  always_ff @(posedge clk) begin
    if (load_en) begin
      delta_q <= init_value;
      theta_q <= init_value;
    end else if (step_en) begin
      delta_q <= gamma_product ^ delta0_product;
      theta_q <= swap ? a_in : b_in;
    end
  end

endmodule
