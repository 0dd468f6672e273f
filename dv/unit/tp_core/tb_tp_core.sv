// Testbench top: load, deltas, patterns and collector in a chain
module tb_tp_core
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
#(
    localparam int unsigned REQ_W       = $bits(tp_req_t),
    localparam int unsigned WORD_W      = $bits(tp_word_t),
    localparam int unsigned ADDR_W      = RET_SLOT_W + POS_W,
    localparam int unsigned COPY_BANKS  = 8,
    localparam int unsigned COPY_BANK_W = $clog2(COPY_BANKS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,

    // Scheduler side: a random request with the fields the units read
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic [           REQ_W-1:0] in_req_fill,
    input  logic [           SYM_W-1:0] prof_poly,
    input  logic [           SYM_W-1:0] prof_fcr,
    input  logic [           POS_W-1:0] prof_n,
    input  logic [           POS_W-1:0] prof_k,
    input  logic                        prof_erase_en,
    input  logic [     ERASE_MAX_W-1:0] prof_erase_max,
    input  logic [RED_CONSTS*SYM_W-1:0] prof_red,
    input  logic [           SYM_W-1:0] prof_alpha_fcr,
    input  logic [           SYM_W-1:0] prof_alpha_1mfcr,
    input  logic [           SYM_W-1:0] prof_alpha_top,
    input  logic [            NK_W-1:0] prof_nk,
    input  logic [             T_W-1:0] prof_t,
    input  logic [    NK_MAX*SYM_W-1:0] prof_roots,
    input  logic [      RET_SLOT_W-1:0] word_ret_slot,
    input  logic [    NK_MAX*SYM_W-1:0] word_syndromes,
    input  logic [     ERASE_CNT_W-1:0] word_erasures,
    input  logic [        TP_ETA_W-1:0] word_eta,
    output logic [           REQ_W-1:0] in_req,

    // Junk on the retention data outside a read
    input  logic [       RET_SYM_W-1:0] ret_junk,

    // Hand-offs along the chain
    output logic                        load_handoff,
    output logic                        delta_handoff,

    // Root beats from the patterns to the collector
    output logic                        beat_valid,
    output logic                        beat_ready,
    output logic                        beat_word_last,
    output logic                        beat_first,
    output logic                        beat_last,
    output logic [        TP_PAT_W-1:0] beat_pattern,
    output logic                        beat_decoded,
    output logic                        beat_root_valid,
    output logic [           POS_W-1:0] beat_index,
    output logic [           SYM_W-1:0] beat_value,
    output logic [           REQ_W-1:0] beat_req,
    output logic [          WORD_W-1:0] beat_word,
    output logic                        beat_parity_error,

    // Release side, driven by the test
    output logic                        rel_valid,
    input  logic                        rel_ready,
    output logic [           REQ_W-1:0] rel_req,
    output logic [          WORD_W-1:0] rel_word,
    output logic [      TP_FOUND_W-1:0] sel_found,
    output logic [      EXT_CAND_W-1:0] sel_kept,
    output logic [TP_KEEP*EXT_METRIC_W-1:0] sel_metric,
    output logic [  TP_KEEP*TP_PAT_W-1:0] sel_pattern,
    output logic [ TP_KEEP*TP_DIFF_W-1:0] sel_length,
    output logic                        sel_parity_error,
    input  logic                        rd_en,
    input  logic [      EXT_CAND_W-1:0] rd_cand,
    input  logic [       TP_DIFF_W-1:0] rd_addr,
    output logic [           POS_W-1:0] rd_index,
    output logic [           SYM_W-1:0] rd_diff,
    input  logic                        done
);

  tp_req_t       req;
  tp_req_t       load_req;
  tp_req_t       delta_req;
  tp_req_t       patterns_req;
  tp_req_t       collect_req;
  tp_word_t      load_word;
  tp_word_t      delta_word;
  tp_word_t      patterns_word;
  tp_word_t      collect_word;
  tp_deltas_t    deltas;
  tp_root_beat_t beat;
  tp_select_t    select;
  tp_diff_t      diff;
  sym_llr_t      ret_data;
  sym_llr_t      copy_wr_data;
  sym_llr_t      copy_rd_data;
  logic          load_take;
  logic          load_valid, load_ready;
  logic          delta_valid, delta_ready;
  logic          load_parity_error, delta_parity_error;
  logic          ret_rd_en, ret_rd_valid, ret_rd_parity_error;
  logic [RET_SLOT_W-1:0] ret_rd_slot;
  logic [     POS_W-1:0] ret_rd_addr;
  logic          copy_wr_en;
  logic [     POS_W-1:0] copy_wr_addr;
  logic          copy_rd_en;
  logic [     POS_W-1:0] copy_rd_addr;
  logic          copy_rd_parity_error;

  // Random request with the fields the units read: the profile, the slot,
  // the hard syndromes and f from the escalation, and eta
  always_comb begin
    req                                 = tp_req_t'(in_req_fill);
    req.esc.ctx.hdr.prof.user.poly      = prof_poly;
    req.esc.ctx.hdr.prof.user.fcr       = prof_fcr;
    req.esc.ctx.hdr.prof.user.n         = prof_n;
    req.esc.ctx.hdr.prof.user.k         = prof_k;
    req.esc.ctx.hdr.prof.user.erase_en  = prof_erase_en;
    req.esc.ctx.hdr.prof.user.erase_max = prof_erase_max;
    req.esc.ctx.hdr.prof.red            = gf_red_t'(prof_red);
    req.esc.ctx.hdr.prof.alpha_fcr      = prof_alpha_fcr;
    req.esc.ctx.hdr.prof.alpha_1mfcr    = prof_alpha_1mfcr;
    req.esc.ctx.hdr.prof.alpha_top      = prof_alpha_top;
    req.esc.ctx.hdr.prof.nk             = prof_nk;
    req.esc.ctx.hdr.prof.t              = prof_t;
    req.esc.ctx.hdr.prof.roots          = prof_roots;
    req.esc.ctx.ret_slot                = word_ret_slot;
    req.esc.syndromes                   = syndromes_t'(word_syndromes);
    req.esc.erasures                    = word_erasures;
    req.eta                             = word_eta;
  end

  assign in_req = req;

  // Retention store
  // The test writes ret_mem, ret_bad and copy_bad directly at slot * 256 +
  // address. ret_bad marks a read of the load, copy_bad a read of the
  // collector in the copy that the load writes from that slot.
  sym_llr_t          ret_mem [RET_SLOTS << POS_W];
  logic              ret_bad [RET_SLOTS << POS_W];
  logic              copy_bad[RET_SLOTS << POS_W];
  logic [ADDR_W-1:0] ret_rd_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ret_rd_valid <= 1'b0;
    else        ret_rd_valid <= ret_rd_en;
  end

  always_ff @(posedge clk) begin
    if (ret_rd_en) ret_rd_index <= {ret_rd_slot, ret_rd_addr};
  end

  assign ret_data            = ret_rd_valid ? ret_mem[ret_rd_index] : sym_llr_t'(ret_junk);
  assign ret_rd_parity_error = ret_rd_valid & ret_bad[ret_rd_index];

  // Copy RAM
  // The fallback keeps several words' copies at once (the one loading, the
  // one decoding and the one releasing), and neither the load's write port
  // nor the collector's read port names a bank. The bench gives each word
  // taken by the load the next of eight banks, and points the collector's
  // reads at the next bank from the cycle in which it takes the first beat of
  // a word's pattern 0.
  sym_llr_t                copy_mem     [COPY_BANKS << POS_W];
  logic                    copy_mem_bad [COPY_BANKS << POS_W];
  logic [ COPY_BANK_W-1:0] write_bank;
  logic [ COPY_BANK_W-1:0] write_next;
  logic [  RET_SLOT_W-1:0] write_slot;
  logic [ COPY_BANK_W-1:0] read_bank;
  logic [ COPY_BANK_W-1:0] read_next;
  logic [ COPY_BANK_W-1:0] read_bank_now;
  logic                    word_start;
  logic [COPY_BANK_W+POS_W-1:0] copy_rd_index;
  logic                    copy_rd_valid;

  assign word_start    = beat_valid & beat_ready & beat.first & (beat.pattern == '0);
  assign read_bank_now = word_start ? read_next : read_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank <= '0;
      write_next <= '0;
      read_bank  <= '0;
      read_next  <= '0;
    end else if (clear) begin
      read_next <= write_next;
    end else begin
      if (load_take) begin
        write_bank <= write_next;
        write_next <= write_next + 1'b1;
      end
      if (word_start) begin
        read_bank <= read_next;
        read_next <= read_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) write_slot <= req.esc.ctx.ret_slot;
    if (copy_wr_en) begin
      copy_mem[{write_bank, copy_wr_addr}]     <= copy_wr_data;
      copy_mem_bad[{write_bank, copy_wr_addr}] <= copy_bad[{write_slot, copy_wr_addr}];
    end
    if (copy_rd_en) copy_rd_index <= {read_bank_now, copy_rd_addr};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_rd_valid <= 1'b0;
    else        copy_rd_valid <= copy_rd_en;
  end

  assign copy_rd_data         = copy_rd_valid ? copy_mem[copy_rd_index] : sym_llr_t'(ret_junk);
  assign copy_rd_parity_error = copy_rd_valid & copy_mem_bad[copy_rd_index];

  // Handshakes
  assign load_take     = in_valid & in_ready & ~clear;
  assign load_handoff  = load_valid & load_ready;
  assign delta_handoff = delta_valid & delta_ready;

  // Beats and the word on plain ports
  assign beat_word_last    = beat.word_last;
  assign beat_first        = beat.first;
  assign beat_last         = beat.last;
  assign beat_pattern      = beat.pattern;
  assign beat_decoded      = beat.decoded;
  assign beat_root_valid   = beat.root_valid;
  assign beat_index        = beat.index;
  assign beat_value        = beat.value;
  assign beat_req          = patterns_req;
  assign beat_word         = patterns_word;

  assign rel_req           = collect_req;
  assign rel_word          = collect_word;
  assign sel_found         = select.found;
  assign sel_kept          = select.kept;
  assign sel_metric        = select.metric;
  assign sel_pattern       = select.pattern;
  assign sel_length        = select.length;
  assign sel_parity_error  = select.parity_error;
  assign rd_index          = diff.index;
  assign rd_diff           = diff.diff;

  cbt_tp_load u_load (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .clear                     (clear),
      .sched_load_valid          (in_valid),
      .sched_load_ready          (in_ready),
      .sched_load_req            (req),
      .load_ret_rd_en            (ret_rd_en),
      .load_ret_rd_slot          (ret_rd_slot),
      .load_ret_rd_addr          (ret_rd_addr),
      .ret_load_rd_valid         (ret_rd_valid),
      .ret_load_rd_data          (ret_data),
      .ret_load_rd_parity_error  (ret_rd_parity_error),
      .load_copy_wr_en           (copy_wr_en),
      .load_copy_wr_addr         (copy_wr_addr),
      .load_copy_wr_data         (copy_wr_data),
      .load_patterns_valid       (load_valid),
      .load_patterns_ready       (load_ready),
      .load_patterns_req         (load_req),
      .load_patterns_word        (load_word),
      .load_patterns_parity_error(load_parity_error)
  );

  cbt_tp_delta u_delta (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .clear                      (clear),
      .load_delta_valid           (load_valid),
      .load_delta_ready           (load_ready),
      .load_delta_req             (load_req),
      .load_delta_word            (load_word),
      .load_delta_parity_error    (load_parity_error),
      .delta_patterns_valid       (delta_valid),
      .delta_patterns_ready       (delta_ready),
      .delta_patterns_req         (delta_req),
      .delta_patterns_word        (delta_word),
      .delta_patterns_deltas      (deltas),
      .delta_patterns_parity_error(delta_parity_error)
  );

  cbt_tp_patterns u_patterns (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .clear                        (clear),
      .delta_patterns_valid         (delta_valid),
      .delta_patterns_ready         (delta_ready),
      .delta_patterns_req           (delta_req),
      .delta_patterns_word          (delta_word),
      .delta_patterns_deltas        (deltas),
      .delta_patterns_parity_error  (delta_parity_error),
      .patterns_collect_valid       (beat_valid),
      .patterns_collect_ready       (beat_ready),
      .patterns_collect_beat        (beat),
      .patterns_collect_req         (patterns_req),
      .patterns_collect_word        (patterns_word),
      .patterns_collect_parity_error(beat_parity_error)
  );

  cbt_tp_collect u_collect (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .clear                        (clear),
      .patterns_collect_valid       (beat_valid),
      .patterns_collect_ready       (beat_ready),
      .patterns_collect_beat        (beat),
      .patterns_collect_req         (patterns_req),
      .patterns_collect_word        (patterns_word),
      .patterns_collect_parity_error(beat_parity_error),
      .collect_copy_rd_en           (copy_rd_en),
      .collect_copy_rd_addr         (copy_rd_addr),
      .copy_collect_rd_data         (copy_rd_data),
      .copy_collect_rd_parity_error (copy_rd_parity_error),
      .collect_release_valid        (rel_valid),
      .collect_release_ready        (rel_ready),
      .collect_release_req          (collect_req),
      .collect_release_word         (collect_word),
      .collect_release_select       (select),
      .release_collect_rd_en        (rd_en),
      .release_collect_rd_cand      (rd_cand),
      .release_collect_rd_addr      (rd_addr),
      .collect_release_rd_data      (diff),
      .release_collect_done         (done)
  );

endmodule
