// Multiply chain of the re-encoder. Stage j multiplies an entry by (x + x_j)
// for open index j, or by 1 where x_j is the entry's own x, so a position
// leaves with its column factor. In Horner mode stage j instead takes one
// step with Omega coefficient j. While an open x_e arrives and the chain is
// empty, the same 32 multipliers fold (1 + x_e x) into Omega mod x^(n-k).
module cbt_reencode_chain
  import cbt_pkg::*;
  import cbt_reencode_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  gf_red_t                         red,
    input  logic                            omega_load,
    input  gf_t          [CHAIN_STAGES-1:0] omega_init,
    input  logic                            omega_step,
    input  gf_t                             omega_x,
    input  gf_t          [      NK_MAX-1:0] open_x,
    input  logic         [      NK_MAX-1:0] open_valid,
    input  logic                            chain_in_valid,
    input  chain_entry_t                    chain_in,
    output logic         [CHAIN_STAGES-1:0] chain_valid,
    output chain_entry_t                    chain_out,
    input  logic                            clear
);

  localparam gf_t ONE = SYM_W'(1);

  logic         [CHAIN_STAGES-1:0] chain_valid_q;
  chain_entry_t [CHAIN_STAGES-1:0] chain_q;
  gf_t          [CHAIN_STAGES-1:0] omega_q;
  gf_t          [CHAIN_STAGES-1:0] stage_result;
  logic         [CHAIN_STAGES-1:0] stage_valid;
  chain_entry_t [CHAIN_STAGES-1:0] stage_in;

  for (genvar j = 0; j < CHAIN_STAGES; j++) begin : g_stage
    gf_t operand_a;
    gf_t operand_b;
    gf_t addend;
    gf_t factor_b;

    if (j == 0) begin : g_first
      assign stage_valid[j] = chain_in_valid;
      assign stage_in[j]    = chain_in;
    end else begin : g_next
      assign stage_valid[j] = chain_valid_q[j-1];
      assign stage_in[j]    = chain_q[j-1];
    end

    assign factor_b = (open_valid[j] && open_x[j] != stage_in[j].x) ? stage_in[j].x ^ open_x[j] : ONE;

    always_comb begin
      if (omega_step) begin
        operand_a = (j == 0) ? '0 : omega_q[(j+CHAIN_STAGES-1)%CHAIN_STAGES];
        operand_b = omega_x;
        addend    = omega_q[j];
      end else begin
        operand_a = stage_in[j].acc;
        operand_b = stage_in[j].horner ? stage_in[j].x : factor_b;
        addend    = stage_in[j].horner ? omega_q[j] : '0;
      end
      stage_result[j] = cbt_gf_pkg::gf_mul_f(operand_a, operand_b, red) ^ addend;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_valid_q[j] <= 1'b0;
      end else if (clear) begin
        chain_valid_q[j] <= 1'b0;
      end else begin
        chain_valid_q[j] <= stage_valid[j];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[j]) begin
        chain_q[j]     <= stage_in[j];
        chain_q[j].acc <= stage_result[j];
      end
    end

    always_ff @(posedge clk) begin
      if (omega_load) begin
        omega_q[j] <= omega_init[j];
      end else if (omega_step) begin
        omega_q[j] <= stage_result[j];
      end
    end
  end

  assign chain_valid = chain_valid_q;
  assign chain_out   = chain_q[CHAIN_STAGES-1];

endmodule
