// Selection over the passes of one word. Each series from the factorizer is
// rebuilt into a slot of the word RAM, the kept candidate with the smallest M
// wins its pass (first found on ties), and the running best over the passes
// is the word we release. After every pass the stopping rule decides between
// the next list size and the release. The release unit reads the word RAM
// through its own port, and we keep for it the slots of the released word and
// of the last pass's kept candidates with their metrics.
module cbt_select
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ctrl_select_word_valid,
    output logic                                   ctrl_select_word_ready,
    input  select_word_t                           ctrl_select_word,
    input  logic                                   ctrl_select_pass_valid,
    output logic                                   ctrl_select_pass_ready,
    input  select_pass_t                           ctrl_select_pass,
    input  logic                                   factor_select_valid,
    output logic                                   factor_select_ready,
    input  factor_series_t                         factor_select_series,
    output logic                                   select_reenc_rd_en,
    output logic                [       POS_W-1:0] select_reenc_rd_addr,
    input  reenc_entry_t                           reenc_select_rd_data,
    output logic                                   select_llr_rd_en,
    output logic                [       POS_W-1:0] select_llr_rd_addr,
    input  sym_llr_t                               llr_select_rd_data,
    output logic                                   select_ctrl_cand_valid,
    input  logic                                   select_ctrl_cand_ready,
    output select_cand_t                           select_ctrl_cand,
    output logic                                   select_ctrl_pass_valid,
    input  logic                                   select_ctrl_pass_ready,
    output select_pass_result_t                    select_ctrl_pass_result,
    output logic                                   select_ctrl_word_valid,
    input  logic                                   select_ctrl_word_ready,
    output select_word_result_t                    select_ctrl_word_result,
    input  logic                [       SLOTS-1:0] release_word_rd_en,
    input  logic                [       POS_W-1:0] release_word_rd_addr,
    output logic                [       SLOTS-1:0][SYM_W-1:0] word_release_rd_data,
    output logic                                   select_release_best_valid,
    output logic                [      SLOT_W-1:0] select_release_best_slot,
    output logic                [       SLOTS-1:0] select_release_member,
    output logic                [       SLOTS-1:0][METRIC_W-1:0] select_release_metric,
    output logic                [SLOT_COUNT_W-1:0] parity_errors,
    input  logic                                   clear
);

  localparam int unsigned ROOT_W = SYM_W + 1;
  localparam int unsigned PRODUCT_W = 2 * POS_W;
  localparam int unsigned ROOT_STEP_W = $clog2(SYM_W + 1);

  typedef enum logic [3:0] {
    SELECT_IDLE    = 4'd0,
    SELECT_TAU     = 4'd1,
    SELECT_PASS    = 4'd2,
    SELECT_SERIES  = 4'd3,
    SELECT_REBUILD = 4'd4,
    SELECT_CAND    = 4'd5,
    SELECT_DECIDE  = 4'd6,
    SELECT_RESULT  = 4'd7,
    SELECT_WORD    = 4'd8,
    SELECT_SETTLE  = 4'd10
  } select_state_e;

  select_state_e                                    state_q;
  select_word_t                                     word_q;
  select_pass_t                                     pass_q;
  logic                                             word_accept;
  logic                                             pass_accept;
  logic                                             series_accept;

  // Agreement threshold n' - tau', tau' = floor(sqrt((k - 1) n')) + 1, where
  // n' = n - f leaves out the erased positions
  logic            [          POS_W-1:0]            informative_n;
  logic            [      PRODUCT_W-1:0]            tau_square;
  logic            [         ROOT_W-1:0]            root_q;
  logic            [    ROOT_STEP_W-1:0]            root_step_q;
  logic            [         ROOT_W-1:0]            root_trial;
  logic            [      PRODUCT_W+1:0]            trial_square;
  logic            [          POS_W-1:0]            threshold_q;

  // Erasure guard, n - k - 2 - f on a word with erasures and all ones
  // without, where no count reaches it
  logic            [          POS_W-1:0]            guard_limit_q;

  // Pass state
  logic            [         LIST_W-1:0]            series_count_q;
  logic            [         LIST_W-1:0]            kept_count_q;
  series_terms_t                                    series_terms_q;
  logic            [         LIST_W-1:0]            cand_index_q;
  logic                                             win_valid_q;
  logic            [         LIST_W-1:0]            win_index_q;
  logic            [       METRIC_W-1:0]            win_metric_q;
  logic            [          POS_W-1:0]            win_distance_q;
  logic            [          POS_W-1:0]            win_informative_q;
  logic            [         SLOT_W-1:0]            win_slot_q;
  series_terms_t                                    win_terms_q;
  logic                                             prev_valid_q;
  series_terms_t                                    prev_terms_q;
  logic                                             stop_a;
  logic                                             stop_b;
  logic                                             stop;
  logic                                             release_word;
  logic                                             result_stop_q;
  logic                                             result_release_q;
  logic                                             better;

  // Word state
  logic                                             best_valid_q;
  logic            [       METRIC_W-1:0]            best_metric_q;
  logic            [          POS_W-1:0]            best_distance_q;
  logic            [         SLOT_W-1:0]            best_slot_q;
  logic            [         PASS_W-1:0]            passes_q;
  logic                                             parity_seen_q;
  logic            [          SLOTS-1:0]            kept_slots_q;
  logic            [          SLOTS-1:0][METRIC_W-1:0] slot_metric_q;
  logic                                             cand_take;

  // Rebuild
  logic                                             rebuild_setup;
  logic                                             rebuild_cmd_valid;
  logic                                             rebuild_cmd_ready;
  rebuild_cmd_t                                     rebuild_cmd;
  logic            [         SLOT_W-1:0]            free_slot;
  logic                                             rebuild_reenc_rd_en;
  logic            [          POS_W-1:0]            rebuild_reenc_rd_addr;
  logic                                             rebuild_llr_rd_en;
  logic            [          POS_W-1:0]            rebuild_llr_rd_addr;
  logic                                             word_wr_en;
  logic            [         SLOT_W-1:0]            word_wr_slot;
  logic            [          POS_W-1:0]            word_wr_addr;
  gf_t                                              word_wr_data;
  logic                                             rebuild_result_valid;
  logic                                             rebuild_result_ready;
  rebuild_result_t                                  rebuild_result;
  rebuild_result_t                                  cand_result_q;

  // Word RAM
  logic            [          SLOTS-1:0]            slot_write;
  logic            [          SLOTS-1:0]            slot_read;
  logic            [          SLOTS-1:0]            slot_parity_error;
  logic                                             setup_q;

  assign ctrl_select_word_ready = (state_q == SELECT_IDLE) && rebuild_cmd_ready;
  assign word_accept = ctrl_select_word_valid && ctrl_select_word_ready;
  assign ctrl_select_pass_ready = (state_q == SELECT_PASS);
  assign pass_accept = ctrl_select_pass_valid && ctrl_select_pass_ready;
  assign factor_select_ready    = (state_q == SELECT_SERIES)
      && (factor_select_series.done || rebuild_cmd_ready);
  assign series_accept = factor_select_valid && factor_select_ready;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SELECT_IDLE;
    end else if (clear) begin
      state_q <= SELECT_IDLE;
    end else begin
      case (state_q)
        SELECT_IDLE: begin
          if (word_accept) begin
            state_q <= SELECT_TAU;
          end
        end
        SELECT_TAU: begin
          if (root_step_q == '0) begin
            state_q <= SELECT_SETTLE;
          end
        end
        SELECT_SETTLE: begin
          if (rebuild_cmd_ready) begin
            state_q <= SELECT_PASS;
          end
        end
        SELECT_PASS: begin
          if (pass_accept) begin
            state_q <= ctrl_select_pass.reused ? SELECT_DECIDE : SELECT_SERIES;
          end
        end
        SELECT_SERIES: begin
          if (series_accept) begin
            state_q <= factor_select_series.done ? SELECT_DECIDE : SELECT_REBUILD;
          end
        end
        SELECT_REBUILD: begin
          if (rebuild_result_valid) begin
            state_q <= SELECT_CAND;
          end
        end
        SELECT_CAND: begin
          if (select_ctrl_cand_ready) begin
            state_q <= SELECT_SERIES;
          end
        end
        SELECT_DECIDE: begin
          state_q <= SELECT_RESULT;
        end
        SELECT_RESULT: begin
          if (select_ctrl_pass_ready) begin
            state_q <= result_release_q ? SELECT_WORD : SELECT_PASS;
          end
        end
        SELECT_WORD: begin
          if (select_ctrl_word_ready) begin
            state_q <= SELECT_IDLE;
          end
        end
        default: begin
          state_q <= SELECT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (word_accept) begin
      word_q <= ctrl_select_word;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_accept) begin
      pass_q <= ctrl_select_pass;
    end
  end

  // Square root bit by bit, from the top bit down
  assign root_trial   = root_q | (ROOT_W'(1) << (root_step_q - 1'b1));
  assign trial_square = (PRODUCT_W + 2)'(root_trial) * (PRODUCT_W + 2)'(root_trial);
  assign informative_n = word_q.erase_en ? word_q.code.n - word_q.erasures : word_q.code.n;
  assign tau_square    = PRODUCT_W'(word_q.k - 1'b1) * PRODUCT_W'(informative_n);

  always_ff @(posedge clk) begin
    if (word_accept) begin
      root_q      <= '0;
      root_step_q <= ROOT_STEP_W'(SYM_W);
    end else if (state_q == SELECT_TAU && root_step_q != '0) begin
      if (trial_square <= (PRODUCT_W + 2)'(tau_square)) begin
        root_q <= root_trial;
      end
      root_step_q <= root_step_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SELECT_SETTLE) begin
      threshold_q <= informative_n - POS_W'(root_q) - 1'b1;
      if (word_q.erase_en && word_q.erasures != '0) begin
        guard_limit_q <= POS_W'(word_q.code.nk) - POS_W'(2) - word_q.erasures;
      end else begin
        guard_limit_q <= '1;
      end
    end
  end

  // Series in, one rebuild each
  assign free_slot = (best_valid_q && kept_count_q >= best_slot_q) ?
      kept_count_q + 1'b1 : kept_count_q;

  // The code fields are taken in the cycle of the word command, so the
  // rebuild's constants start one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else if (clear) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= word_accept;
    end
  end

  assign rebuild_setup = setup_q;
  assign rebuild_cmd_valid   = (state_q == SELECT_SERIES) && factor_select_valid
      && !factor_select_series.done;
  assign rebuild_cmd.terms = factor_select_series.terms;
  assign rebuild_cmd.slot = free_slot;
  assign rebuild_result_ready = (state_q == SELECT_REBUILD);

  always_ff @(posedge clk) begin
    if (series_accept && !factor_select_series.done) begin
      series_terms_q <= factor_select_series.terms;
      cand_index_q   <= factor_select_series.count;
    end
  end

  // A candidate beyond the erasure guard is dropped as one with a nonzero
  // syndrome is
  always_ff @(posedge clk) begin
    if (rebuild_result_valid && rebuild_result_ready) begin
      cand_result_q      <= rebuild_result;
      cand_result_q.kept <= rebuild_result.kept
          && (rebuild_result.informative <= guard_limit_q);
    end
  end

  assign better = cand_result_q.kept && (!win_valid_q || cand_result_q.metric < win_metric_q);
  assign cand_take = (state_q == SELECT_CAND) && select_ctrl_cand_ready;

  // Pass winner, the smallest M and the first found on ties
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      series_count_q <= '0;
      kept_count_q   <= '0;
      win_valid_q    <= 1'b0;
    end else if (clear) begin
      series_count_q <= '0;
      kept_count_q   <= '0;
      win_valid_q    <= 1'b0;
    end else if (pass_accept && !ctrl_select_pass.reused) begin
      series_count_q <= '0;
      kept_count_q   <= '0;
      win_valid_q    <= 1'b0;
    end else if (series_accept && factor_select_series.done) begin
      series_count_q <= factor_select_series.count;
    end else if (state_q == SELECT_CAND && select_ctrl_cand_ready) begin
      if (cand_result_q.kept) begin
        kept_count_q <= kept_count_q + 1'b1;
      end
      if (better) begin
        win_valid_q <= 1'b1;
      end
    end
  end

  // Kept candidates of the last computed pass by slot, with their metrics. A
  // reused pass keeps them, as it keeps the winner.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_slots_q <= '0;
    end else if (clear || word_accept) begin
      kept_slots_q <= '0;
    end else if (pass_accept && !ctrl_select_pass.reused) begin
      kept_slots_q <= '0;
    end else if (cand_take && cand_result_q.kept) begin
      kept_slots_q[free_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_take && cand_result_q.kept) begin
      slot_metric_q[free_slot] <= cand_result_q.metric;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SELECT_CAND && select_ctrl_cand_ready && better) begin
      win_index_q    <= cand_index_q;
      win_metric_q   <= cand_result_q.metric;
      win_distance_q <= cand_result_q.distance;
      win_informative_q <= cand_result_q.informative;
      win_slot_q     <= free_slot;
      win_terms_q    <= series_terms_q;
    end
  end

  // Stopping rules. A reused pass keeps the previous winner, so under rule B
  // it stops whenever that winner exists.
  assign stop_a = win_valid_q && (win_informative_q <= threshold_q);
  assign stop_b = win_valid_q && (pass_q.reused || (prev_valid_q && win_terms_q == prev_terms_q));
  assign stop = word_q.stop_rule_b ? stop_b : stop_a;
  assign release_word = stop || (pass_q.list_size == word_q.max_list);

  always_ff @(posedge clk) begin
    if (state_q == SELECT_DECIDE) begin
      result_stop_q    <= stop;
      result_release_q <= release_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q  <= 1'b0;
      best_valid_q  <= 1'b0;
      passes_q      <= '0;
      parity_seen_q <= 1'b0;
    end else if (clear) begin
      prev_valid_q  <= 1'b0;
      best_valid_q  <= 1'b0;
      passes_q      <= '0;
      parity_seen_q <= 1'b0;
    end else if (word_accept) begin
      prev_valid_q  <= 1'b0;
      best_valid_q  <= 1'b0;
      passes_q      <= '0;
      parity_seen_q <= 1'b0;
    end else begin
      if (state_q == SELECT_DECIDE) begin
        prev_valid_q <= win_valid_q;
        if (win_valid_q && (!best_valid_q || win_metric_q < best_metric_q)) begin
          best_valid_q <= 1'b1;
        end
        if (!pass_q.reused) begin
          passes_q <= passes_q + 1'b1;
        end
      end
      if (series_accept && factor_select_series.parity_error) begin
        parity_seen_q <= 1'b1;
      end
      if (slot_parity_error != '0) begin
        parity_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SELECT_DECIDE) begin
      prev_terms_q <= win_terms_q;
      if (win_valid_q && (!best_valid_q || win_metric_q < best_metric_q)) begin
        best_metric_q   <= win_metric_q;
        best_distance_q <= win_distance_q;
        best_slot_q     <= win_slot_q;
      end
    end
  end

  // Rebuild unit
  cbt_rebuild u_rebuild (
      .clk                  (clk),
      .rst_n                (rst_n),
      .select_rebuild_code  (word_q.code),
      .select_rebuild_setup (rebuild_setup),
      .select_rebuild_erase_en(word_q.erase_en),
      .select_rebuild_valid (rebuild_cmd_valid),
      .select_rebuild_ready (rebuild_cmd_ready),
      .select_rebuild_cmd   (rebuild_cmd),
      .rebuild_reenc_rd_en  (rebuild_reenc_rd_en),
      .rebuild_reenc_rd_addr(rebuild_reenc_rd_addr),
      .reenc_rebuild_rd_data(reenc_select_rd_data),
      .rebuild_llr_rd_en    (rebuild_llr_rd_en),
      .rebuild_llr_rd_addr  (rebuild_llr_rd_addr),
      .llr_rebuild_rd_data  (llr_select_rd_data),
      .rebuild_word_wr_en   (word_wr_en),
      .rebuild_word_wr_slot (word_wr_slot),
      .rebuild_word_wr_addr (word_wr_addr),
      .rebuild_word_wr_data (word_wr_data),
      .rebuild_select_valid (rebuild_result_valid),
      .rebuild_select_ready (rebuild_result_ready),
      .rebuild_select_result(rebuild_result),
      .clear                (clear)
  );

  assign select_reenc_rd_en   = rebuild_reenc_rd_en;
  assign select_reenc_rd_addr = rebuild_reenc_rd_addr;

  // Word RAM, one slot per candidate of a pass and one for the running best
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_write[slot] = word_wr_en && word_wr_slot == SLOT_W'(slot);
    assign slot_read[slot]  = release_word_rd_en[slot];

    cbt_ram_sp #(
        .WIDTH(SYM_W),
        .DEPTH(N_MAX + 1)
    ) u_word_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_enable (slot_read[slot]),
        .write_enable(slot_write[slot]),
        .address     (slot_write[slot] ? word_wr_addr : release_word_rd_addr),
        .write_data  (word_wr_data),
        .read_data   (word_release_rd_data[slot]),
        .parity_error(slot_parity_error[slot]),
        .clear       (clear)
    );
  end

  assign select_llr_rd_en   = rebuild_llr_rd_en;
  assign select_llr_rd_addr = rebuild_llr_rd_addr;

  // Candidate set of the release
  assign select_release_best_valid = best_valid_q;
  assign select_release_best_slot  = best_slot_q;
  assign select_release_metric     = slot_metric_q;

  always_comb begin
    select_release_member = kept_slots_q;
    if (best_valid_q) begin
      select_release_member[best_slot_q] = 1'b1;
    end
  end

  // Beats
  assign select_ctrl_cand_valid                  = (state_q == SELECT_CAND);
  assign select_ctrl_cand.index                  = cand_index_q;
  assign select_ctrl_cand.kept                   = cand_result_q.kept;
  assign select_ctrl_cand.metric                 = cand_result_q.metric;
  assign select_ctrl_cand.distance               = cand_result_q.distance;

  assign select_ctrl_pass_valid                  = (state_q == SELECT_RESULT);
  assign select_ctrl_pass_result.list_size       = pass_q.list_size;
  assign select_ctrl_pass_result.reused          = pass_q.reused;
  assign select_ctrl_pass_result.series          = series_count_q;
  assign select_ctrl_pass_result.kept            = kept_count_q;
  assign select_ctrl_pass_result.winner_valid    = win_valid_q;
  assign select_ctrl_pass_result.winner          = win_index_q;
  assign select_ctrl_pass_result.winner_metric   = win_metric_q;
  assign select_ctrl_pass_result.winner_distance = win_informative_q;
  assign select_ctrl_pass_result.stop            = result_stop_q;
  assign select_ctrl_pass_result.release_word    = result_release_q;
  assign select_ctrl_pass_result.parity_error    = parity_seen_q;

  assign select_ctrl_word_valid                  = (state_q == SELECT_WORD);
  assign select_ctrl_word_result.status          = best_valid_q ? STATUS_OK : STATUS_FAILED;
  assign select_ctrl_word_result.list_size       = pass_q.list_size;
  assign select_ctrl_word_result.passes          = passes_q;
  assign select_ctrl_word_result.corrected       = best_valid_q ? best_distance_q : '0;

  // Word RAM slots with a bad read in this cycle
  always_comb begin
    parity_errors = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      parity_errors = parity_errors + SLOT_COUNT_W'(slot_parity_error[slot]);
    end
  end

endmodule
