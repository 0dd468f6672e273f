// Pipelined GF(2^8) inverter. We raise the operand to a^254 with the chain
// 2, 3, 6, 12, 15, 30, 60, 120, 240, 252, 254, one square or multiply per
// stage, so a new operand can enter every cycle and zero maps to zero. The
// reduction constants and a user tag travel with each operand.
module cbt_gf_inv #(
    parameter int unsigned TAG_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  cbt_pkg::gf_t                 in_operand,
    input  cbt_pkg::gf_red_t             in_red,
    input  logic             [TAG_W-1:0] in_tag,
    output logic                         out_valid,
    output cbt_pkg::gf_t                 out_inverse,
    output cbt_pkg::gf_red_t             out_red,
    output logic             [TAG_W-1:0] out_tag,
    input  logic                         clear
);

  localparam int unsigned LATENCY = cbt_gf_pkg::GF_INV_LATENCY;

  // Stage s holds the operand after s steps of the chain
  logic                         valid_q[1:LATENCY];
  cbt_pkg::gf_red_t             red_q  [1:LATENCY];
  logic             [TAG_W-1:0] tag_q  [1:LATENCY];

  // Running power of the operand and the earlier powers still needed
  cbt_pkg::gf_t                 power_q[1:LATENCY];
  cbt_pkg::gf_t                 pow2_q [1:LATENCY];
  cbt_pkg::gf_t                 keep_q [1:LATENCY];
  cbt_pkg::gf_t                 power_d[1:LATENCY];
  cbt_pkg::gf_t                 keep_d [1:LATENCY];

  // Step of each stage
  always_comb begin
    power_d[1] = cbt_gf_pkg::gf_sq_f(in_operand, in_red);
    keep_d[1]  = in_operand;
    for (int unsigned s = 2; s <= LATENCY; s++) begin
      power_d[s] = cbt_gf_pkg::gf_sq_f(power_q[s-1], red_q[s-1]);
      keep_d[s]  = keep_q[s-1];
    end

    // a^3 = a^2 * a, keeping a^2 for the last stage
    power_d[2]  = cbt_gf_pkg::gf_mul_f(power_q[1], keep_q[1], red_q[1]);

    // a^6 keeps a^3, a^12 needs it once more
    keep_d[3]   = power_q[2];

    // a^15 = a^12 * a^3, keeping a^12
    power_d[5]  = cbt_gf_pkg::gf_mul_f(power_q[4], keep_q[4], red_q[4]);
    keep_d[5]   = power_q[4];

    // a^252 = a^240 * a^12, a^254 = a^252 * a^2
    power_d[10] = cbt_gf_pkg::gf_mul_f(power_q[9], keep_q[9], red_q[9]);
    power_d[11] = cbt_gf_pkg::gf_mul_f(power_q[10], pow2_q[10], red_q[10]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[1] <= 1'b0;
    end else if (clear) begin
      valid_q[1] <= 1'b0;
    end else begin
      valid_q[1] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      red_q[1]   <= in_red;
      tag_q[1]   <= in_tag;
      power_q[1] <= power_d[1];
      keep_q[1]  <= keep_d[1];
      pow2_q[1]  <= power_d[1];
    end
  end

  for (genvar s = 2; s <= LATENCY; s++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[s] <= 1'b0;
      end else if (clear) begin
        valid_q[s] <= 1'b0;
      end else begin
        valid_q[s] <= valid_q[s-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        red_q[s]   <= red_q[s-1];
        tag_q[s]   <= tag_q[s-1];
        power_q[s] <= power_d[s];
        keep_q[s]  <= keep_d[s];
        pow2_q[s]  <= pow2_q[s-1];
      end
    end
  end

  assign out_valid   = valid_q[LATENCY];
  assign out_inverse = power_q[LATENCY];
  assign out_red     = red_q[LATENCY];
  assign out_tag     = tag_q[LATENCY];

endmodule
