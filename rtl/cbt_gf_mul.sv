// GF(2^8) multiplier, field given by its reduction constants
module cbt_gf_mul (
    input  cbt_pkg::gf_t     a_in,
    input  cbt_pkg::gf_t     b_in,
    input  cbt_pkg::gf_red_t red_in,
    output cbt_pkg::gf_t     product_out
);

  assign product_out = cbt_gf_pkg::gf_mul_f(a_in, b_in, red_in);

endmodule
