// Key-equation solver for errors and erasures, an inversionless
// Berlekamp-Massey in systolic form. The first min(f, nk) steps multiply the
// state by (1 - X x) for one erasure point each, and the remaining steps are
// Berlekamp-Massey steps, so every word takes nk steps whatever f is. A
// discrepancy array shifts S(x)Psi(x) down to cell 0, while the locator and
// the evaluator S(x)Psi(x) mod x^nk are updated in place in arrays of their
// own. The result is valid nk + 1 cycles after the syndromes are taken.
module cbt_kes
  import cbt_pkg::*;
#(
    // 0 gives the errors-only solver of the candidate rebuild, with a locator
    // of degree T_MAX and no erasure input
    parameter bit ERASURES = 1'b1,
    // 1 takes the next syndromes in the cycle the result is handed over, so
    // words can follow each other every nk + 1 cycles. The test-pattern
    // decoder's pattern timing is built on the nk + 2 pace and sets 0, as
    // does the candidate rebuild. The default is the hard path's, so that a
    // layout of the unit alone is the one the block uses.
    parameter bit TAKE_AT_HANDOVER = 1'b1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         syn_kes_valid,
    output logic                         syn_kes_ready,
    input  syndromes_t                   syn_kes_syndromes,
    input  erasures_t                    syn_kes_erasures,
    input  word_ctx_t                    syn_kes_ctx,
    output logic                         kes_chien_valid,
    input  logic                         kes_chien_ready,
    output errata_t                      kes_chien_locator,
    output errata_eval_t                 kes_chien_evaluator,
    output logic       [       NK_W-1:0] kes_chien_length,
    output logic       [ERASE_CNT_W-1:0] kes_chien_erasures,
    output syndromes_t                   kes_chien_syndromes,
    output word_ctx_t                    kes_chien_ctx
);

  localparam int unsigned DISC_CELLS = NK_MAX;
  localparam int unsigned PSI_CELLS = ERASURES ? NK_MAX + 1 : T_MAX + 1;
  localparam int unsigned OMEGA_CELLS = ERASURES ? NK_MAX : T_MAX;
  localparam int unsigned SUM_W = NK_W + 1;
  localparam gf_t GF_ONE = SYM_W'(1);

  typedef enum logic [1:0] {
    KES_IDLE = 2'd0,
    KES_RUN  = 2'd1,
    KES_DONE = 2'd2
  } kes_state_e;

  kes_state_e                         state_q;
  logic                               accept;
  logic                               run_step;
  logic                               run_last;
  logic                               erase_step;
  logic                               swap;
  gf_t                                coef;

  logic       [             NK_W-1:0] in_nk;

  logic       [             NK_W-1:0] step_q;
  logic       [             NK_W-1:0] length_q;
  logic       [             NK_W-1:0] erase_steps_q;
  logic       [      ERASE_CNT_W-1:0] erasure_count_q;
  gf_t                                gamma_q;
  gf_t                                point_head;
  syndromes_t                         syndromes_q;
  word_ctx_t                          ctx_q;
  logic       [             NK_W-1:0] word_nk;
  gf_red_t                            word_red;

  logic       [            SUM_W-1:0] swap_bound;
  logic       [             NK_W-1:0] swap_length;

  gf_t        [       DISC_CELLS-1:0] disc_init;
  gf_t        [       DISC_CELLS-1:0] disc_delta;
  gf_t        [       DISC_CELLS-1:0] disc_theta;
  gf_t        [        PSI_CELLS-1:0] psi_init;
  gf_t        [        PSI_CELLS-1:0] psi_delta;
  gf_t        [      OMEGA_CELLS-1:0] omega_init;
  gf_t        [      OMEGA_CELLS-1:0] omega_delta;
  // The top cell's theta of each in-place array has no reader, and synthesis
  // drops its flops
  /* verilator lint_off UNUSEDSIGNAL */
  gf_t        [        PSI_CELLS-1:0] psi_theta;
  gf_t        [      OMEGA_CELLS-1:0] omega_theta;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t                                delta0;

  // Control
  assign syn_kes_ready = (state_q == KES_IDLE)
      || (TAKE_AT_HANDOVER && (state_q == KES_DONE) && kes_chien_ready);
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
          if (accept) begin
            state_q <= (in_nk == '0) ? KES_DONE : KES_RUN;
          end else if (kes_chien_ready) begin
            state_q <= KES_IDLE;
          end
        end
        default: begin
          state_q <= KES_IDLE;
        end
      endcase
    end
  end

  // Erasure points
  if (ERASURES) begin : g_erasures
    logic [        NK_W-1:0] in_erase_steps;
    gf_t  [ERASE_POINTS-1:0] point_q;

    // Steps past nk have no cycle to run in, so f > nk folds in only the
    // first nk points. Such a word is over ERASE_MAX and is rejected anyway.
    assign in_erase_steps = ({1'b0, syn_kes_erasures.count} < (ERASE_CNT_W + 1)'(in_nk)) ?
        NK_W'(syn_kes_erasures.count) : in_nk;

    always_ff @(posedge clk) begin
      if (accept) begin
        erase_steps_q   <= in_erase_steps;
        erasure_count_q <= syn_kes_erasures.count;
        point_q         <= syn_kes_erasures.point;
      end else if (erase_step) begin
        point_q <= {SYM_W'(0), point_q[ERASE_POINTS-1:1]};
      end
    end

    assign point_head = point_q[0];
    assign erase_step = run_step && (step_q < erase_steps_q);
  end else begin : g_no_erasures
    logic unused_erasures;

    assign unused_erasures = ^syn_kes_erasures;
    assign erase_steps_q   = '0;
    assign erasure_count_q = '0;
    assign point_head      = '0;
    assign erase_step      = 1'b0;
  end

  // Second multiplier operand. Gamma needs no override in the erasure steps,
  // because no swap can happen before the first Berlekamp-Massey step.
  assign delta0 = disc_delta[0];
  assign coef   = erase_step ? point_head : delta0;

  // Discrepancy and length. With L = f after the erasure steps, a step r
  // swaps when its discrepancy is nonzero and 2L <= r + f, the steps where L
  // grows to r + 1 + f - L.
  assign swap_bound  = SUM_W'(step_q) + SUM_W'(erase_steps_q);
  assign swap_length = NK_W'(swap_bound + 1'b1 - SUM_W'(length_q));
  assign swap        = run_step && !erase_step && (delta0 != '0) &&
      ({length_q, 1'b0} <= swap_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= '0;
      length_q <= '0;
    end else if (accept) begin
      step_q   <= '0;
      length_q <= '0;
    end else if (run_step) begin
      step_q <= step_q + 1'b1;
      if (erase_step) begin
        length_q <= length_q + 1'b1;
      end else if (swap) begin
        length_q <= swap_length;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      gamma_q     <= GF_ONE;
      syndromes_q <= syn_kes_syndromes;
      ctx_q       <= syn_kes_ctx;
    end else if (swap) begin
      gamma_q <= delta0;
    end
  end

  // Initial arrays, with syndromes at or above nk taken as zero
  always_comb begin
    for (int unsigned index = 0; index < DISC_CELLS; index++) begin
      disc_init[index] = ((NK_W + 1)'(index) < {1'b0, in_nk}) ? syn_kes_syndromes[index] : '0;
    end
    for (int unsigned index = 0; index < PSI_CELLS; index++) begin
      psi_init[index] = (index == 0) ? GF_ONE : '0;
    end
    for (int unsigned index = 0; index < OMEGA_CELLS; index++) begin
      omega_init[index] = disc_init[index];
    end
  end

  // Discrepancy array, shifting down by one cell per step
  for (genvar index = 0; index < DISC_CELLS; index++) begin : g_disc
    gf_t upper_delta;

    if (index == DISC_CELLS - 1) begin : g_top
      assign upper_delta = '0;
    end else begin : g_inner
      assign upper_delta = disc_delta[index+1];
    end

    cbt_kes_pe u_pe (
        .clk       (clk),
        .load_en   (accept),
        .step_en   (run_step),
        .init_value(disc_init[index]),
        .red       (word_red),
        .gamma     (gamma_q),
        .coef      (coef),
        .swap      (swap),
        .erase     (erase_step),
        .a_in      (upper_delta),
        .b_in      (disc_theta[index]),
        .delta_q   (disc_delta[index]),
        .theta_q   (disc_theta[index])
    );
  end

  // Locator in place
  for (genvar index = 0; index < PSI_CELLS; index++) begin : g_psi
    gf_t lower_theta;

    if (index == 0) begin : g_bottom
      assign lower_theta = '0;
    end else begin : g_inner
      assign lower_theta = psi_theta[index-1];
    end

    cbt_kes_pe u_pe (
        .clk       (clk),
        .load_en   (accept),
        .step_en   (run_step),
        .init_value(psi_init[index]),
        .red       (word_red),
        .gamma     (gamma_q),
        .coef      (coef),
        .swap      (swap),
        .erase     (erase_step),
        .a_in      (psi_delta[index]),
        .b_in      (lower_theta),
        .delta_q   (psi_delta[index]),
        .theta_q   (psi_theta[index])
    );
  end

  // Evaluator in place, S(x)Psi(x) mod x^OMEGA_CELLS
  for (genvar index = 0; index < OMEGA_CELLS; index++) begin : g_omega
    gf_t lower_theta;

    if (index == 0) begin : g_bottom
      assign lower_theta = '0;
    end else begin : g_inner
      assign lower_theta = omega_theta[index-1];
    end

    cbt_kes_pe u_pe (
        .clk       (clk),
        .load_en   (accept),
        .step_en   (run_step),
        .init_value(omega_init[index]),
        .red       (word_red),
        .gamma     (gamma_q),
        .coef      (coef),
        .swap      (swap),
        .erase     (erase_step),
        .a_in      (omega_delta[index]),
        .b_in      (lower_theta),
        .delta_q   (omega_delta[index]),
        .theta_q   (omega_theta[index])
    );
  end

  // Result
  assign kes_chien_valid = (state_q == KES_DONE);

  always_comb begin
    kes_chien_locator   = '0;
    kes_chien_evaluator = '0;
    for (int unsigned coef_index = 0; coef_index < PSI_CELLS; coef_index++) begin
      kes_chien_locator[coef_index] = psi_delta[coef_index];
    end
    for (int unsigned coef_index = 0; coef_index < OMEGA_CELLS; coef_index++) begin
      if ((NK_W + 1)'(coef_index) < {1'b0, word_nk}) begin
        kes_chien_evaluator[coef_index] = omega_delta[coef_index];
      end
    end
  end

  assign kes_chien_length    = length_q;
  assign kes_chien_erasures  = erasure_count_q;
  assign kes_chien_syndromes = syndromes_q;
  assign kes_chien_ctx       = ctx_q;

endmodule
