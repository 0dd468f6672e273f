// GF(2^8) arithmetic with a run-time field polynomial
package cbt_gf_pkg;

  localparam int unsigned GF_INV_LATENCY = 11;

  // red[i] = x^(8+i) mod p(x), p(x) = x^8 + poly
  function automatic cbt_pkg::gf_red_t gf_red_from_poly(input cbt_pkg::gf_t poly);
    cbt_pkg::gf_red_t red;
    cbt_pkg::gf_t     power;
    power = poly;
    for (int unsigned i = 0; i < cbt_pkg::RED_CONSTS; i++) begin
      red[i] = power;
      power  = {power[cbt_pkg::SYM_W-2:0], 1'b0} ^ (power[cbt_pkg::SYM_W-1] ? poly : '0);
    end
    return red;
  endfunction

  // Fold the high coefficients of a degree-14 product back into the field
  function automatic cbt_pkg::gf_t gf_reduce_f(input logic [2*cbt_pkg::SYM_W-2:0] wide,
                                               input cbt_pkg::gf_red_t red);
    cbt_pkg::gf_t result;
    result = wide[cbt_pkg::SYM_W-1:0];
    for (int unsigned i = 0; i < cbt_pkg::RED_CONSTS; i++) begin
      result ^= red[i] & {cbt_pkg::SYM_W{wide[cbt_pkg::SYM_W+i]}};
    end
    return result;
  endfunction

  function automatic cbt_pkg::gf_t gf_mul_f(input cbt_pkg::gf_t a, input cbt_pkg::gf_t b,
                                            input cbt_pkg::gf_red_t red);
    logic [2*cbt_pkg::SYM_W-2:0] wide;
    wide = '0;
    for (int unsigned i = 0; i < cbt_pkg::SYM_W; i++) begin
      wide ^= ({{(cbt_pkg::SYM_W - 1) {1'b0}}, a} << i) & {(2 * cbt_pkg::SYM_W - 1) {b[i]}};
    end
    return gf_reduce_f(wide, red);
  endfunction

  // Squaring only spreads the bits before the reduction
  function automatic cbt_pkg::gf_t gf_sq_f(input cbt_pkg::gf_t a, input cbt_pkg::gf_red_t red);
    logic [2*cbt_pkg::SYM_W-2:0] wide;
    wide = '0;
    for (int unsigned i = 0; i < cbt_pkg::SYM_W; i++) begin
      wide[2*i] = a[i];
    end
    return gf_reduce_f(wide, red);
  endfunction

  // a^254 by repeated square and multiply, for constants and testbenches
  function automatic cbt_pkg::gf_t gf_inv_f(input cbt_pkg::gf_t a, input cbt_pkg::gf_red_t red);
    cbt_pkg::gf_t power;
    power = a;
    for (int unsigned i = 0; i < 6; i++) begin
      power = gf_mul_f(gf_sq_f(power, red), a, red);
    end
    return gf_sq_f(power, red);
  endfunction

endpackage
