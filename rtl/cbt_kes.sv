// Key-equation solver, an inversionless Berlekamp-Massey in the reformulated
// systolic form (RiBM). The main array starts as S(x) + x^(nk+16) and, after
// nk steps, holds the locator in cells 16..32 whatever t is. The RiBM array
// shifts out the low coefficients of S(x)Lambda(x), so a second short array
// keeps them in place and gives the classic evaluator S(x)Lambda(x) mod x^nk.
// The result is valid nk + 1 cycles after the syndromes are taken.
module cbt_kes
  import cbt_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  syn_kes_valid,
    output logic                  syn_kes_ready,
    input  syndromes_t            syn_kes_syndromes,
    input  word_ctx_t             syn_kes_ctx,
    output logic                  kes_chien_valid,
    input  logic                  kes_chien_ready,
    output locator_t              kes_chien_locator,
    output evaluator_t            kes_chien_evaluator,
    output logic       [NK_W-1:0] kes_chien_length,
    output syndromes_t            kes_chien_syndromes,
    output word_ctx_t             kes_chien_ctx
);

  localparam int unsigned MAIN_CELLS = 3 * T_MAX + 1;
  localparam int unsigned LOW_CELLS = T_MAX;
  localparam int unsigned LOCATOR_BASE = T_MAX;
  localparam int unsigned INDEX_W = NK_W + 1;
  localparam gf_t GF_ONE = SYM_W'(1);

  typedef enum logic [1:0] {
    KES_IDLE = 2'd0,
    KES_RUN  = 2'd1,
    KES_DONE = 2'd2
  } kes_state_e;

  kes_state_e                  state_q;
  logic                        accept;
  logic                        run_step;
  logic                        run_last;
  logic                        swap;

  logic       [      NK_W-1:0] in_nk;
  logic       [   INDEX_W-1:0] marker_index;

  logic       [      NK_W-1:0] step_q;
  logic       [      NK_W-1:0] length_q;
  gf_t                         gamma_q;
  syndromes_t                  syndromes_q;
  word_ctx_t                   ctx_q;
  logic       [      NK_W-1:0] word_nk;
  gf_red_t                     word_red;

  gf_t        [MAIN_CELLS-1:0] main_init;
  gf_t        [MAIN_CELLS-1:0] main_delta;
  gf_t        [MAIN_CELLS-1:0] main_theta;
  gf_t        [ LOW_CELLS-1:0] low_init;
  gf_t        [ LOW_CELLS-1:0] low_delta;
  // The top low cell's theta has no reader, and synthesis drops its flops
  /* verilator lint_off UNUSEDSIGNAL */
  gf_t        [ LOW_CELLS-1:0] low_theta;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t                         delta0;

  // Control
  assign syn_kes_ready = (state_q == KES_IDLE);
  assign accept        = syn_kes_valid && syn_kes_ready;
  assign run_step      = (state_q == KES_RUN);
  assign run_last      = run_step && (step_q == word_nk - 1'b1);
  assign in_nk         = syn_kes_ctx.hdr.prof.nk;
  assign word_nk       = ctx_q.hdr.prof.nk;
  assign word_red      = ctx_q.hdr.prof.red;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= KES_IDLE;
    end else begin
      case (state_q)
        KES_IDLE: begin
          if (accept) begin
            state_q <= (in_nk == '0) ? KES_DONE : KES_RUN;
          end
        end
        KES_RUN: begin
          if (run_last) begin
            state_q <= KES_DONE;
          end
        end
        KES_DONE: begin
          if (kes_chien_ready) begin
            state_q <= KES_IDLE;
          end
        end
        default: begin
          state_q <= KES_IDLE;
        end
      endcase
    end
  end

  // Discrepancy and length. A step swaps when its discrepancy is nonzero and
  // 2L <= r, the steps where L grows to r + 1 - L.
  assign delta0 = main_delta[0];
  assign swap   = (delta0 != '0) && ({length_q, 1'b0} <= {1'b0, step_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= '0;
      length_q <= '0;
    end else if (accept) begin
      step_q   <= '0;
      length_q <= '0;
    end else if (run_step) begin
      step_q <= step_q + 1'b1;
      if (swap) begin
        length_q <= step_q + 1'b1 - length_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      gamma_q     <= GF_ONE;
      syndromes_q <= syn_kes_syndromes;
      ctx_q       <= syn_kes_ctx;
    end else if (run_step && swap) begin
      gamma_q <= delta0;
    end
  end

  // Initial arrays. The marker 1 sits nk + 16 cells up so the locator lands
  // at a fixed place, and syndromes at or above nk are taken as zero.
  assign marker_index = INDEX_W'(in_nk) + INDEX_W'(LOCATOR_BASE);

  always_comb begin
    for (int unsigned index = 0; index < MAIN_CELLS; index++) begin
      main_init[index] = '0;
      if (index < NK_MAX && (NK_W + 1)'(index) < {1'b0, in_nk}) begin
        main_init[index] = syn_kes_syndromes[index];
      end
      if (INDEX_W'(index) == marker_index) begin
        main_init[index] = main_init[index] ^ GF_ONE;
      end
    end
    for (int unsigned index = 0; index < LOW_CELLS; index++) begin
      low_init[index] = main_init[index];
    end
  end

  // Main array, shifting down by one cell per step
  for (genvar index = 0; index < MAIN_CELLS; index++) begin : g_main
    gf_t upper_delta;

    if (index == MAIN_CELLS - 1) begin : g_top
      assign upper_delta = '0;
    end else begin : g_inner
      assign upper_delta = main_delta[index+1];
    end

    cbt_kes_pe u_pe (
        .clk       (clk),
        .load_en   (accept),
        .step_en   (run_step),
        .init_value(main_init[index]),
        .red       (word_red),
        .gamma     (gamma_q),
        .delta0    (delta0),
        .swap      (swap),
        .a_in      (upper_delta),
        .b_in      (main_theta[index]),
        .delta_q   (main_delta[index]),
        .theta_q   (main_theta[index])
    );
  end

  // Low coefficients of S(x)Lambda(x), kept in place
  for (genvar index = 0; index < LOW_CELLS; index++) begin : g_low
    gf_t lower_theta;

    if (index == 0) begin : g_bottom
      assign lower_theta = '0;
    end else begin : g_inner
      assign lower_theta = low_theta[index-1];
    end

    cbt_kes_pe u_pe (
        .clk       (clk),
        .load_en   (accept),
        .step_en   (run_step),
        .init_value(low_init[index]),
        .red       (word_red),
        .gamma     (gamma_q),
        .delta0    (delta0),
        .swap      (swap),
        .a_in      (low_delta[index]),
        .b_in      (lower_theta),
        .delta_q   (low_delta[index]),
        .theta_q   (low_theta[index])
    );
  end

  // Result
  assign kes_chien_valid = (state_q == KES_DONE);

  always_comb begin
    for (int unsigned coef = 0; coef <= T_MAX; coef++) begin
      kes_chien_locator[coef] = main_delta[LOCATOR_BASE+coef];
    end
    for (int unsigned coef = 0; coef < T_MAX; coef++) begin
      kes_chien_evaluator[coef] = ((NK_W + 1)'(coef) < {1'b0, word_nk}) ? low_delta[coef] : '0;
    end
  end

  assign kes_chien_length    = length_q;
  assign kes_chien_syndromes = syndromes_q;
  assign kes_chien_ctx       = ctx_q;

endmodule
