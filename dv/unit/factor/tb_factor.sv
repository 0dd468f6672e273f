// Testbench top for the factorizer and the selector. A register file stands in
// for the interpolation polynomial and two RAMs for the re-encoder and the
// LLRs. tb_route sends the series from the factorizer to the test (0), from
// the test to the selector (1) or from the factorizer to the selector (2).
// The release unit is driven as the engine drives it: the check starts with
// the pass result that releases the word, the word result is shown once the
// check is done, and the stream starts when it is taken.
module tb_factor
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            tb_poly_wr_en,
    input  logic         [                 COMPONENT_W-1:0] tb_poly_wr_component,
    input  logic         [                POLY_BLOCK_W-1:0] tb_poly_wr_block,
    input  coeff_block_t                                    tb_poly_wr_data,
    input  logic                                            cmd_valid,
    output logic                                            cmd_ready,
    input  logic         [                       SYM_W-1:0] cmd_poly,
    input  logic         [                        NK_W-1:0] cmd_nk,
    input  logic         [                      LIST_W-1:0] cmd_top_component,
    output logic                                            series_valid,
    input  logic                                            series_ready,
    output logic         [      $bits(factor_series_t)-1:0] series,
    output logic                                            poly_rd_en,
    output logic         [ cbt_factor_pkg::ROW_COUNT_W-1:0] factor_parity_errors,
    input  logic         [                             1:0] tb_route,
    input  logic                                            tb_series_valid,
    output logic                                            tb_series_ready,
    input  logic         [      $bits(factor_series_t)-1:0] tb_series,
    input  logic                                            tb_reenc_wr_en,
    input  logic         [                       POS_W-1:0] tb_reenc_wr_addr,
    input  logic         [        $bits(reenc_entry_t)-1:0] tb_reenc_wr_data,
    input  logic                                            tb_llr_wr_en,
    input  logic         [                       POS_W-1:0] tb_llr_wr_addr,
    input  logic         [                   RET_SYM_W-1:0] tb_llr_wr_data,
    input  logic                                            word_valid,
    output logic                                            word_ready,
    input  logic         [                       SYM_W-1:0] word_poly,
    input  logic         [                       POS_W-1:0] word_n,
    input  logic         [                       POS_W-1:0] word_k,
    input  logic         [                        NK_W-1:0] word_nk,
    input  syndromes_t                                      word_roots,
    input  logic         [                      LIST_W-1:0] word_max_list,
    input  logic                                            word_stop_rule_b,
    input  logic                                            word_erase_en,
    input  logic         [                 ERASE_CNT_W-1:0] word_erasures,
    input  logic                                            pass_valid,
    output logic                                            pass_ready,
    input  logic         [                      LIST_W-1:0] pass_list_size,
    input  logic                                            pass_reused,
    output logic                                            cand_valid,
    input  logic                                            cand_ready,
    output logic         [        $bits(select_cand_t)-1:0] cand,
    output logic                                            pass_result_valid,
    input  logic                                            pass_result_ready,
    output logic         [ $bits(select_pass_result_t)-1:0] pass_result,
    output logic                                            word_result_valid,
    input  logic                                            word_result_ready,
    output logic         [ $bits(select_word_result_t)-1:0] word_result,
    output logic                                            dma_valid,
    input  logic                                            dma_ready,
    output logic         [      $bits(select_symbol_t)-1:0] dma_symbol,
    input  logic                                            word_ext_en,
    input  logic         [                      BETA_W-1:0] word_beta,
    output logic                                            ext_valid,
    input  logic                                            ext_ready,
    output logic         [           $bits(ext_sym_t)-1:0] ext_data,
    output logic                                            ext_last,
    output logic         [cbt_factor_pkg::SLOT_COUNT_W-1:0] select_parity_errors
);

  coeff_block_t   poly_q       [COMPONENTS][POLY_BLOCKS];
  factor_cmd_t    cmd;
  factor_series_t series_beat;
  poly_addr_t     poly_rd_addr;
  coeff_block_t   poly_rd_data;

  assign cmd.red           = cbt_gf_pkg::gf_red_from_poly(cmd_poly);
  assign cmd.nk            = cmd_nk;
  assign cmd.top_component = cmd_top_component;
  assign series            = series_beat;

  // Series routing
  logic           factor_ready;
  logic           select_series_valid;
  logic           select_series_ready;
  factor_series_t select_series;

  always_comb begin
    factor_ready        = 1'b0;
    select_series_valid = 1'b0;
    select_series       = series_beat;
    tb_series_ready     = 1'b0;
    case (tb_route)
      2'd0: begin
        factor_ready = series_ready;
      end
      2'd1: begin
        select_series_valid = tb_series_valid;
        select_series       = factor_series_t'(tb_series);
        tb_series_ready     = select_series_ready;
      end
      default: begin
        factor_ready        = select_series_ready;
        select_series_valid = series_valid;
      end
    endcase
  end

  // Re-encoder and LLR stand-ins, data one cycle after the read
  reenc_entry_t                    reenc_q       [N_MAX+1];
  sym_llr_t                        llr_q         [N_MAX+1];
  logic                            reenc_rd_en;
  logic                [POS_W-1:0] reenc_rd_addr;
  reenc_entry_t                    reenc_rd_data;
  logic                            llr_rd_en;
  logic                [POS_W-1:0] llr_rd_addr;
  sym_llr_t                        llr_rd_data;
  select_word_t                    word_cmd;
  select_pass_t                    pass_cmd;
  select_cand_t                    cand_beat;
  select_pass_result_t             pass_beat;
  select_word_result_t             word_beat;
  select_symbol_t                  dma_beat;
  logic                            select_llr_rd_en;
  logic                [POS_W-1:0] select_llr_rd_addr;
  logic                            release_llr_rd_en;
  logic                [POS_W-1:0] release_llr_rd_addr;
  logic                            select_word_valid;
  logic                            select_word_ready;
  logic                            check_done;
  logic                            release_check;
  logic                            release_stream;
  logic                [SLOTS-1:0] release_word_rd_en;
  logic                [POS_W-1:0] release_word_rd_addr;
  logic                [SLOTS-1:0][SYM_W-1:0] word_release_rd_data;
  logic                            best_valid;
  logic               [SLOT_W-1:0] best_slot;
  logic                [SLOTS-1:0] member;
  logic                [SLOTS-1:0][METRIC_W-1:0] metric;
  logic                [POS_W-1:0] dma_position_q;
  gf_t                             dma_byte;
  logic                            dma_last;
  ext_sym_t                        ext_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            stream_done;
  logic                            release_fire;
  logic                            release_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (tb_reenc_wr_en) begin
      reenc_q[tb_reenc_wr_addr] <= reenc_entry_t'(tb_reenc_wr_data);
    end
    if (tb_llr_wr_en) begin
      llr_q[tb_llr_wr_addr] <= sym_llr_t'(tb_llr_wr_data);
    end
    if (reenc_rd_en) begin
      reenc_rd_data <= reenc_q[reenc_rd_addr];
    end
    if (llr_rd_en) begin
      llr_rd_data <= llr_q[llr_rd_addr];
    end
  end

  assign word_cmd.code.red    = cbt_gf_pkg::gf_red_from_poly(word_poly);
  assign word_cmd.code.n      = word_n;
  assign word_cmd.code.nk     = word_nk;
  assign word_cmd.code.roots  = word_roots;
  assign word_cmd.k           = word_k;
  assign word_cmd.max_list    = word_max_list;
  assign word_cmd.stop_rule_b = word_stop_rule_b;
  assign word_cmd.erase_en    = word_erase_en;
  assign word_cmd.erasures    = word_erasures;
  assign pass_cmd.list_size   = pass_list_size;
  assign pass_cmd.reused      = pass_reused;
  assign cand                 = cand_beat;
  assign pass_result          = pass_beat;
  assign word_result          = word_beat;
  assign dma_symbol           = dma_beat;
  assign ext_data             = ext_beat;

  cbt_select u_select (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_select_word_valid (word_valid),
      .ctrl_select_word_ready (word_ready),
      .ctrl_select_word       (word_cmd),
      .ctrl_select_pass_valid (pass_valid),
      .ctrl_select_pass_ready (pass_ready),
      .ctrl_select_pass       (pass_cmd),
      .factor_select_valid    (select_series_valid),
      .factor_select_ready    (select_series_ready),
      .factor_select_series   (select_series),
      .select_reenc_rd_en     (reenc_rd_en),
      .select_reenc_rd_addr   (reenc_rd_addr),
      .reenc_select_rd_data   (reenc_rd_data),
      .select_llr_rd_en       (select_llr_rd_en),
      .select_llr_rd_addr     (select_llr_rd_addr),
      .llr_select_rd_data     (llr_rd_data),
      .select_ctrl_cand_valid (cand_valid),
      .select_ctrl_cand_ready (cand_ready),
      .select_ctrl_cand       (cand_beat),
      .select_ctrl_pass_valid (pass_result_valid),
      .select_ctrl_pass_ready (pass_result_ready),
      .select_ctrl_pass_result(pass_beat),
      .select_ctrl_word_valid (select_word_valid),
      .select_ctrl_word_ready (select_word_ready),
      .select_ctrl_word_result(word_beat),
      .release_word_rd_en       (release_word_rd_en),
      .release_word_rd_addr     (release_word_rd_addr),
      .word_release_rd_data     (word_release_rd_data),
      .select_release_best_valid(best_valid),
      .select_release_best_slot (best_slot),
      .select_release_member    (member),
      .select_release_metric    (metric),
      .parity_errors          (select_parity_errors),
      .clear                  (1'b0)
  );

  // Release, sequenced as in the engine
  assign llr_rd_en         = select_llr_rd_en || release_llr_rd_en;
  assign llr_rd_addr       = release_llr_rd_en ? release_llr_rd_addr : select_llr_rd_addr;
  assign release_check     = pass_result_valid && pass_result_ready && pass_beat.release_word;
  assign word_result_valid = select_word_valid && check_done;
  assign select_word_ready = word_result_ready && check_done;
  assign release_stream    = select_word_valid && select_word_ready;

  always_ff @(posedge clk) begin
    if (release_stream) begin
      dma_position_q <= '0;
    end else if (dma_valid && dma_ready) begin
      dma_position_q <= dma_position_q + 1'b1;
    end
  end

  assign dma_beat.position = dma_position_q;
  assign dma_beat.symbol   = dma_byte;
  assign dma_beat.last     = dma_last;

  cbt_soft_release u_release (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_release_check       (release_check),
      .ctrl_release_stream      (release_stream),
      .ctrl_release_ext_en      (word_ext_en),
      .ctrl_release_beta        (word_beta),
      .n                        (word_n),
      .k                        (word_k),
      .select_release_best_valid(best_valid),
      .select_release_best_slot (best_slot),
      .select_release_member    (member),
      .select_release_metric    (metric),
      .release_ctrl_check_done  (check_done),
      .release_ctrl_stream_done (stream_done),
      .release_word_rd_en       (release_word_rd_en),
      .release_word_rd_addr     (release_word_rd_addr),
      .word_release_rd_data     (word_release_rd_data),
      .release_llr_rd_en        (release_llr_rd_en),
      .release_llr_rd_addr      (release_llr_rd_addr),
      .llr_release_rd_data      (llr_rd_data),
      .release_dma_valid        (dma_valid),
      .release_dma_ready        (dma_ready),
      .release_dma_byte         (dma_byte),
      .release_dma_last         (dma_last),
      .release_ext_valid        (ext_valid),
      .release_ext_ready        (ext_ready),
      .release_ext_data         (ext_beat),
      .release_ext_last         (ext_last),
      .release_sched_fire       (release_fire),
      .release_sched_last       (release_last),
      .clear                    (1'b0)
  );

  always_ff @(posedge clk) begin
    if (tb_poly_wr_en) begin
      poly_q[tb_poly_wr_component][tb_poly_wr_block] <= tb_poly_wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (poly_rd_en) begin
      poly_rd_data <= poly_q[poly_rd_addr.component][poly_rd_addr.block];
    end
  end

  cbt_factor u_factor (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_factor_valid   (cmd_valid),
      .ctrl_factor_ready   (cmd_ready),
      .ctrl_factor_cmd     (cmd),
      .factor_poly_rd_en   (poly_rd_en),
      .factor_poly_rd_addr (poly_rd_addr),
      .poly_factor_rd_data (poly_rd_data),
      .factor_select_valid (series_valid),
      .factor_select_ready (factor_ready),
      .factor_select_series(series_beat),
      .parity_errors       (factor_parity_errors),
      .clear               (1'b0)
  );

endmodule
