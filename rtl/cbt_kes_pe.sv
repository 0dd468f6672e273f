// Processing element of the key-equation solver: delta <- gamma*a + coef*b,
// theta <- a or b on a Berlekamp-Massey step, theta <- delta on an erasure step
module cbt_kes_pe
  import cbt_pkg::*;
(
    input  logic    clk,
    input  logic    load_en,
    input  logic    step_en,
    input  gf_t     init_value,
    input  gf_red_t red,
    input  gf_t     gamma,
    input  gf_t     coef,
    input  logic    swap,
    input  logic    erase,
    input  gf_t     a_in,
    input  gf_t     b_in,
    output gf_t     delta_q,
    output gf_t     theta_q
);

  gf_t gamma_product;
  gf_t coef_product;
  gf_t delta_next;

  cbt_gf_mul u_gamma_mul (
      .a_in       (gamma),
      .b_in       (a_in),
      .red_in     (red),
      .product_out(gamma_product)
  );

  cbt_gf_mul u_coef_mul (
      .a_in       (coef),
      .b_in       (b_in),
      .red_in     (red),
      .product_out(coef_product)
  );

  assign delta_next = gamma_product ^ coef_product;

  always_ff @(posedge clk) begin
    if (load_en) begin
      delta_q <= init_value;
      theta_q <= init_value;
    end else if (step_en) begin
      delta_q <= delta_next;
      if (erase) begin
        theta_q <= delta_next;
      end else begin
        theta_q <= swap ? a_in : b_in;
      end
    end
  end

endmodule
