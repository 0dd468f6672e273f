// Candidate rebuild of one series. The key-equation solver takes the series
// terms as syndromes with first root zero, and one sweep over the stream then
// evaluates the locator and evaluator at every x_s^-1 in Chien fashion. An R
// root gets psi + Omega/(Lambda_odd F), an open position psi + x^-1 Omega /
// (Lambda F), and the same sweep writes the word, accumulates its syndromes,
// its product reliability M and its distance from the hard decisions, in
// full and over the positions that are not erased.
module cbt_rebuild
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  rebuild_code_t                select_rebuild_code,
    input  logic                         select_rebuild_setup,
    input  logic                         select_rebuild_erase_en,
    input  logic                         select_rebuild_valid,
    output logic                         select_rebuild_ready,
    input  rebuild_cmd_t                 select_rebuild_cmd,
    output logic                         rebuild_reenc_rd_en,
    output logic            [ POS_W-1:0] rebuild_reenc_rd_addr,
    input  reenc_entry_t                 reenc_rebuild_rd_data,
    output logic                         rebuild_llr_rd_en,
    output logic            [ POS_W-1:0] rebuild_llr_rd_addr,
    input  sym_llr_t                     llr_rebuild_rd_data,
    output logic                         rebuild_word_wr_en,
    output logic            [SLOT_W-1:0] rebuild_word_wr_slot,
    output logic            [ POS_W-1:0] rebuild_word_wr_addr,
    output gf_t                          rebuild_word_wr_data,
    output logic                         rebuild_select_valid,
    input  logic                         rebuild_select_ready,
    output rebuild_result_t              rebuild_select_result,
    input  logic                         clear
);

  localparam int unsigned EVAL_TERMS = T_MAX;
  localparam int unsigned EXP_BITS = SYM_W;
  localparam int unsigned STEP_CNT_W = $clog2(LOCATOR_TERMS);
  localparam int unsigned DEGREE_CNT_W = $clog2(LOCATOR_TERMS);
  localparam int unsigned INFLIGHT_W = 5;
  localparam int unsigned INV_TAG_W = POS_W + 2 * SYM_W + 2 + $bits(sym_llr_t);
  localparam gf_t GF_ONE = SYM_W'(1);
  localparam gf_t GF_ALPHA = SYM_W'(2);

  typedef enum logic [2:0] {
    REBUILD_IDLE   = 3'd0,
    REBUILD_POWER  = 3'd1,
    REBUILD_TABLE  = 3'd2,
    REBUILD_KES    = 3'd3,
    REBUILD_SWEEP  = 3'd4,
    REBUILD_DRAIN  = 3'd5,
    REBUILD_RESULT = 3'd6
  } rebuild_state_e;

  typedef struct packed {
    logic [POS_W-1:0] position;
    gf_t              numerator;
    gf_t              psi;
    logic             in_r;
    logic             root;
    sym_llr_t         llr;
  } inv_tag_t;

  rebuild_state_e                     state_q;
  logic                               accept;
  logic           [       SLOT_W-1:0] slot_q;
  logic           [        POS_W-1:0] n_minus_one;

  // Constants of the word
  logic           [     EXP_BITS-1:0] exponent_q;
  logic           [   STEP_CNT_W-1:0] count_q;
  gf_t                                beta_q;
  gf_t            [LOCATOR_TERMS-1:0] start_q;
  gf_t            [LOCATOR_TERMS-1:0] step_q;
  logic           [   STEP_CNT_W-1:0] table_previous;
  gf_t                                start_previous;
  gf_t                                step_previous;

  // Solver
  logic                               kes_in_valid;
  logic                               kes_in_ready;
  word_ctx_t                          kes_ctx;
  logic                               kes_out_valid;
  logic                               kes_out_ready;
  logic                               kes_drop_q;
  locator_t                           kes_locator;
  evaluator_t                         kes_evaluator;
  logic           [         NK_W-1:0] kes_length;
  // The errors-only solver leaves the terms above T_MAX at zero
  /* verilator lint_off UNUSEDSIGNAL */
  errata_t                            kes_psi;
  errata_eval_t                       kes_omega;
  logic           [  ERASE_CNT_W-1:0] kes_erasures;
  syndromes_t                         kes_syndromes;
  word_ctx_t                          kes_ctx_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [         NK_W-1:0] length_q;
  logic           [ DEGREE_CNT_W-1:0] degree_q;
  logic           [ DEGREE_CNT_W-1:0] locator_degree;

  // Sweep
  gf_t            [LOCATOR_TERMS-1:0] locator_term_q;
  gf_t            [   EVAL_TERMS-1:0] evaluator_term_q;
  gf_t                                x_inverse_q;
  logic                               load;
  logic                               issue;
  logic           [        POS_W-1:0] position_q;
  gf_t                                locator_sum;
  gf_t                                locator_odd_sum;
  gf_t                                evaluator_sum;

  logic                               eval_valid_q;
  logic           [        POS_W-1:0] eval_position_q;
  gf_t                                eval_locator_q;
  gf_t                                eval_locator_odd_q;
  gf_t                                eval_evaluator_q;
  gf_t                                eval_x_inverse_q;
  logic                               eval_root;

  logic                               ratio_valid_q;
  gf_t                                ratio_denominator_q;
  inv_tag_t                           ratio_tag_q;

  logic                               inv_valid;
  gf_t                                inv_inverse;
  /* verilator lint_off UNUSEDSIGNAL */
  gf_red_t                            inv_red;
  /* verilator lint_on UNUSEDSIGNAL */
  inv_tag_t                           inv_tag;

  logic                               word_valid_q;
  gf_t                                word_correction_q;
  // The numerator has no reader past the word stage, and synthesis drops it
  /* verilator lint_off UNUSEDSIGNAL */
  inv_tag_t                           word_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t                                word_symbol;
  logic           [    BIT_SUM_W-1:0] word_flip_sum;
  logic           [        SYM_W-1:0] word_hard;
  logic                               word_erased;

  logic                               tally_valid_q;
  logic           [    BIT_SUM_W-1:0] tally_flip_sum_q;
  logic                               tally_differs_q;
  logic                               tally_erased_q;
  logic                               tally_root_q;

  syndromes_t                         syndrome_q;
  logic           [     METRIC_W-1:0] metric_q;
  logic           [        POS_W-1:0] distance_q;
  logic           [        POS_W-1:0] informative_q;
  logic           [ DEGREE_CNT_W-1:0] roots_q;
  logic                               syndromes_zero;
  logic                               pipeline_busy;
  logic           [   INFLIGHT_W-1:0] inflight_q;
  logic           [        SYM_W-1:0] word_magnitude;

  assign select_rebuild_ready = (state_q == REBUILD_IDLE) && kes_in_ready;
  assign accept               = select_rebuild_valid && select_rebuild_ready;
  assign n_minus_one          = select_rebuild_code.n - 1'b1;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REBUILD_IDLE;
    end else if (clear) begin
      state_q <= REBUILD_IDLE;
    end else begin
      case (state_q)
        REBUILD_IDLE: begin
          if (select_rebuild_setup) begin
            state_q <= REBUILD_POWER;
          end else if (accept) begin
            state_q <= REBUILD_KES;
          end
        end
        REBUILD_POWER: begin
          if (count_q == STEP_CNT_W'(EXP_BITS - 1)) begin
            state_q <= REBUILD_TABLE;
          end
        end
        REBUILD_TABLE: begin
          if (count_q == STEP_CNT_W'(LOCATOR_TERMS - 1)) begin
            state_q <= REBUILD_IDLE;
          end
        end
        REBUILD_KES: begin
          if (kes_out_valid) begin
            state_q <= REBUILD_SWEEP;
          end
        end
        REBUILD_SWEEP: begin
          if (position_q == n_minus_one) begin
            state_q <= REBUILD_DRAIN;
          end
        end
        REBUILD_DRAIN: begin
          if (!pipeline_busy) begin
            state_q <= REBUILD_RESULT;
          end
        end
        REBUILD_RESULT: begin
          if (rebuild_select_ready) begin
            state_q <= REBUILD_IDLE;
          end
        end
        default: begin
          state_q <= REBUILD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_q <= select_rebuild_cmd.slot;
    end
  end

  // alpha^(256 - n) by square and multiply, then its powers and those of alpha
  always_ff @(posedge clk) begin
    if (state_q == REBUILD_IDLE) begin
      count_q    <= '0;
      exponent_q <= EXP_BITS'(9'd256 - {1'b0, select_rebuild_code.n});
      beta_q     <= GF_ONE;
    end else if (state_q == REBUILD_POWER) begin
      beta_q <= exponent_q[EXP_BITS-1] ? cbt_gf_pkg::gf_mul_f(
          cbt_gf_pkg::gf_sq_f(beta_q, select_rebuild_code.red), GF_ALPHA, select_rebuild_code.red
      ) : cbt_gf_pkg::gf_sq_f(
          beta_q, select_rebuild_code.red
      );
      exponent_q <= exponent_q << 1;
      count_q <= (count_q == STEP_CNT_W'(EXP_BITS - 1)) ? STEP_CNT_W'(1) : count_q + 1'b1;
    end else if (state_q == REBUILD_TABLE) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Previous entry of the tables, zero past the last
  assign table_previous = count_q - 1'b1;

  always_comb begin
    start_previous = '0;
    step_previous  = '0;
    if (table_previous < STEP_CNT_W'(LOCATOR_TERMS)) begin
      start_previous = start_q[table_previous];
      step_previous  = step_q[table_previous];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == REBUILD_POWER) begin
      start_q[0] <= GF_ONE;
      step_q[0]  <= GF_ONE;
    end else if (state_q == REBUILD_TABLE) begin
      start_q[count_q] <= cbt_gf_pkg::gf_mul_f(start_previous, beta_q, select_rebuild_code.red);
      step_q[count_q]  <= cbt_gf_pkg::gf_mul_f(step_previous, GF_ALPHA, select_rebuild_code.red);
    end
  end

  // Key equation on the series
  always_comb begin
    kes_ctx              = '0;
    kes_ctx.hdr.prof.nk  = select_rebuild_code.nk;
    kes_ctx.hdr.prof.t   = T_W'(select_rebuild_code.nk >> 1);
    kes_ctx.hdr.prof.red = select_rebuild_code.red;
  end

  assign kes_in_valid  = accept;
  assign kes_out_ready = (state_q == REBUILD_KES) || kes_drop_q;

  // The solver is shared with the hard path and has no clear. A word it holds
  // at a clear runs to its end, and we take that result and drop it, so the
  // solver is idle again before the next series.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kes_drop_q <= 1'b0;
    end else if (clear) begin
      kes_drop_q <= accept || (!kes_in_ready && !(kes_out_valid && kes_out_ready));
    end else if (kes_out_valid) begin
      kes_drop_q <= 1'b0;
    end
  end

  cbt_kes #(
      .ERASURES        (1'b0),
      .TAKE_AT_HANDOVER(1'b0)
  ) u_kes (
      .clk                (clk),
      .rst_n              (rst_n),
      .syn_kes_valid      (kes_in_valid),
      .syn_kes_ready      (kes_in_ready),
      .syn_kes_syndromes  (select_rebuild_cmd.terms),
      .syn_kes_erasures   ('0),
      .syn_kes_ctx        (kes_ctx),
      .kes_chien_valid    (kes_out_valid),
      .kes_chien_ready    (kes_out_ready),
      .kes_chien_locator  (kes_psi),
      .kes_chien_evaluator(kes_omega),
      .kes_chien_length   (kes_length),
      .kes_chien_erasures (kes_erasures),
      .kes_chien_syndromes(kes_syndromes),
      .kes_chien_ctx      (kes_ctx_out)
  );

  assign kes_locator   = kes_psi[T_MAX:0];
  assign kes_evaluator = kes_omega[T_MAX-1:0];

  always_comb begin
    locator_degree = '0;
    for (int unsigned term = 1; term < LOCATOR_TERMS; term++) begin
      if (kes_locator[term] != '0) begin
        locator_degree = DEGREE_CNT_W'(term);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == REBUILD_KES && kes_out_valid) begin
      length_q <= kes_length;
      degree_q <= locator_degree;
    end
  end

  // Chien terms, loaded at x_0^-1 = alpha^(256 - n) and stepped by alpha^i
  assign load  = (state_q == REBUILD_KES) && kes_out_valid;
  assign issue = (state_q == REBUILD_SWEEP);

  for (genvar term = 0; term < LOCATOR_TERMS; term++) begin : g_locator_term
    always_ff @(posedge clk) begin
      if (load) begin
        locator_term_q[term] <=
            cbt_gf_pkg::gf_mul_f(kes_locator[term], start_q[term], select_rebuild_code.red);
      end else if (issue) begin
        locator_term_q[term] <=
            cbt_gf_pkg::gf_mul_f(locator_term_q[term], step_q[term], select_rebuild_code.red);
      end
    end
  end

  for (genvar term = 0; term < EVAL_TERMS; term++) begin : g_evaluator_term
    always_ff @(posedge clk) begin
      if (load) begin
        evaluator_term_q[term] <=
            cbt_gf_pkg::gf_mul_f(kes_evaluator[term], start_q[term], select_rebuild_code.red);
      end else if (issue) begin
        evaluator_term_q[term] <=
            cbt_gf_pkg::gf_mul_f(evaluator_term_q[term], step_q[term], select_rebuild_code.red);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      x_inverse_q <= start_q[1];
      position_q  <= '0;
    end else if (issue) begin
      x_inverse_q <= cbt_gf_pkg::gf_mul_f(x_inverse_q, GF_ALPHA, select_rebuild_code.red);
      position_q  <= position_q + 1'b1;
    end
  end

  always_comb begin
    locator_sum     = '0;
    locator_odd_sum = '0;
    evaluator_sum   = '0;
    for (int unsigned term = 0; term < LOCATOR_TERMS; term++) begin
      locator_sum = locator_sum ^ locator_term_q[term];
      if (term % 2 == 1) begin
        locator_odd_sum = locator_odd_sum ^ locator_term_q[term];
      end
    end
    for (int unsigned term = 0; term < EVAL_TERMS; term++) begin
      evaluator_sum = evaluator_sum ^ evaluator_term_q[term];
    end
  end

  assign rebuild_reenc_rd_en   = issue;
  assign rebuild_reenc_rd_addr = position_q;
  assign rebuild_llr_rd_en     = issue;
  assign rebuild_llr_rd_addr   = position_q;

  // Evaluation stage, with the re-encoder entry and the LLRs arriving
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid_q  <= 1'b0;
      ratio_valid_q <= 1'b0;
      word_valid_q  <= 1'b0;
      tally_valid_q <= 1'b0;
    end else if (clear) begin
      eval_valid_q  <= 1'b0;
      ratio_valid_q <= 1'b0;
      word_valid_q  <= 1'b0;
      tally_valid_q <= 1'b0;
    end else begin
      eval_valid_q  <= issue;
      ratio_valid_q <= eval_valid_q;
      word_valid_q  <= inv_valid;
      tally_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      eval_position_q    <= position_q;
      eval_locator_q     <= locator_sum;
      eval_locator_odd_q <= locator_odd_sum;
      eval_evaluator_q   <= evaluator_sum;
      eval_x_inverse_q   <= x_inverse_q;
    end
  end

  assign eval_root = reenc_rebuild_rd_data.in_r && (eval_locator_q == '0);

  // Ratio stage: numerator and denominator of the correction
  always_ff @(posedge clk) begin
    if (eval_valid_q) begin
      ratio_denominator_q <= cbt_gf_pkg::gf_mul_f(
          eval_root ? eval_locator_odd_q : eval_locator_q,
          reenc_rebuild_rd_data.factor,
          select_rebuild_code.red
      );
      ratio_tag_q.numerator <= cbt_gf_pkg::gf_mul_f(
          eval_evaluator_q,
          reenc_rebuild_rd_data.in_r ? GF_ONE : eval_x_inverse_q,
          select_rebuild_code.red
      );
      ratio_tag_q.position <= eval_position_q;
      ratio_tag_q.psi <= reenc_rebuild_rd_data.psi;
      ratio_tag_q.in_r <= reenc_rebuild_rd_data.in_r;
      ratio_tag_q.root <= eval_root;
      ratio_tag_q.llr <= llr_rebuild_rd_data;
    end
  end

  cbt_gf_inv #(
      .TAG_W(INV_TAG_W)
  ) u_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (ratio_valid_q),
      .in_operand (ratio_denominator_q),
      .in_red     (select_rebuild_code.red),
      .in_tag     (ratio_tag_q),
      .out_valid  (inv_valid),
      .out_inverse(inv_inverse),
      .out_red    (inv_red),
      .out_tag    (inv_tag),
      .clear      (clear)
  );

  // Word stage
  always_ff @(posedge clk) begin
    if (inv_valid) begin
      word_correction_q <= cbt_gf_pkg::gf_mul_f(
          inv_tag.numerator, inv_inverse, select_rebuild_code.red
      );
      word_tag_q <= inv_tag;
    end
  end

  always_comb begin
    word_symbol = word_tag_q.psi;
    if (!word_tag_q.in_r || word_tag_q.root) begin
      word_symbol = word_tag_q.psi ^ word_correction_q;
    end
    word_flip_sum = '0;
    for (int unsigned bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
      word_hard[bit_index] = word_tag_q.llr[bit_index][LLR_W-1];
      word_magnitude = word_hard[bit_index] ? -word_tag_q.llr[bit_index] :
          word_tag_q.llr[bit_index];
      if (word_symbol[bit_index] != word_hard[bit_index]) begin
        word_flip_sum = word_flip_sum + BIT_SUM_W'(word_magnitude);
      end
    end
  end

  assign word_erased = select_rebuild_erase_en && (word_tag_q.llr == '0);

  assign rebuild_word_wr_en   = word_valid_q;
  assign rebuild_word_wr_slot = slot_q;
  assign rebuild_word_wr_addr = word_tag_q.position;
  assign rebuild_word_wr_data = word_symbol;

  always_ff @(posedge clk) begin
    if (word_valid_q) begin
      tally_flip_sum_q <= word_flip_sum;
      tally_differs_q  <= word_symbol != word_hard;
      tally_erased_q   <= word_erased;
      tally_root_q     <= word_tag_q.root;
    end
  end

  // Syndromes of the word and its tallies
  always_ff @(posedge clk) begin
    if (load) begin
      syndrome_q <= '0;
    end else if (word_valid_q) begin
      for (int unsigned index = 0; index < NK_MAX; index++) begin
        syndrome_q[index] <= cbt_gf_pkg::gf_mul_f(syndrome_q[index], select_rebuild_code.roots[
                                                  index], select_rebuild_code.red) ^ word_symbol;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      metric_q      <= '0;
      distance_q    <= '0;
      informative_q <= '0;
      roots_q       <= '0;
    end else if (tally_valid_q) begin
      metric_q      <= metric_q + METRIC_W'(tally_flip_sum_q);
      distance_q    <= distance_q + POS_W'(tally_differs_q);
      informative_q <= informative_q + POS_W'(tally_differs_q && !tally_erased_q);
      roots_q       <= roots_q + DEGREE_CNT_W'(tally_root_q);
    end
  end

  always_comb begin
    syndromes_zero = 1'b1;
    for (int unsigned index = 0; index < NK_MAX; index++) begin
      if (NK_W'(index) < select_rebuild_code.nk && syndrome_q[index] != '0) begin
        syndromes_zero = 1'b0;
      end
    end
  end

  // Positions issued and not yet tallied, the inverter's stages included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (clear) begin
      inflight_q <= '0;
    end else if (issue != tally_valid_q) begin
      inflight_q <= issue ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  assign pipeline_busy = inflight_q != '0;

  // Result
  assign rebuild_select_valid = (state_q == REBUILD_RESULT);
  assign rebuild_select_result.kept = (length_q <= (select_rebuild_code.nk >> 1))
      && (NK_W'(degree_q) == length_q) && (roots_q == degree_q) && syndromes_zero;
  assign rebuild_select_result.metric = metric_q;
  assign rebuild_select_result.distance = distance_q;
  assign rebuild_select_result.informative = informative_q;

endmodule
