// Correction stream of the hard path. Each word is read from the hard word
// buffer one symbol per cycle as soon as the Chien stage has counted its
// roots, corrected from the word's root bank, sent to the output DMA up to
// byte k-1 and folded into a re-check of its nk syndromes, and the decision
// stage then completes it or escalates it. Forney values still arrive while
// the word streams, so a symbol waits at the correction stage until the
// value of a root there has been written. A word of an extrinsic-enabled
// profile also streams n extrinsic symbols of C = {d} to the DMA. The first
// parity error of a word restarts it from the retention store, and the
// restarted run sends only the bytes and symbols not sent yet.
module cbt_correct
  import cbt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           chien_correct_valid,
    output logic                           chien_correct_ready,
    input  logic         [ROOT_BANK_W-1:0] chien_correct_bank,
    input  logic                           chien_correct_accepted,
    input  logic         [       NK_W-1:0] chien_correct_count,
    input  logic         [ERASE_CNT_W-1:0] chien_correct_erasures,
    input  syndromes_t                     chien_correct_syndromes,
    input  word_ctx_t                      chien_correct_ctx,
    input  logic                           chien_correct_clear,
    input  logic                           chien_correct_root_valid,
    input  logic         [ROOT_BANK_W-1:0] chien_correct_root_bank,
    input  logic  [$clog2(NK_MAX)-1:0]     chien_correct_root_slot,
    input  logic         [      POS_W-1:0] chien_correct_root_index,
    input  logic                           chien_correct_value_valid,
    input  logic         [ROOT_BANK_W-1:0] chien_correct_value_bank,
    input  logic  [$clog2(NK_MAX)-1:0]     chien_correct_value_slot,
    input  gf_t                            chien_correct_value,
    output logic                           correct_chien_release_valid,
    output logic         [ROOT_BANK_W-1:0] correct_chien_release_bank,
    input  logic                           entry_hbuf_wr_en,
    input  logic                           entry_hbuf_wr_ring,
    input  logic         [HARD_SLOT_W-1:0] entry_hbuf_wr_slot,
    input  logic         [      POS_W-1:0] entry_hbuf_wr_addr,
    input  hard_sym_t                      entry_hbuf_wr_data,
    output logic                           correct_ret_rd_en,
    output logic         [ RET_SLOT_W-1:0] correct_ret_rd_slot,
    output logic         [      POS_W-1:0] correct_ret_rd_addr,
    input  logic                           ret_correct_rd_valid,
    input  sym_llr_t                       ret_correct_rd_data,
    input  logic                           ret_correct_rd_parity_error,
    input  logic         [      REL_W-1:0] screen_thr,
    output logic                           correct_dma_valid,
    input  logic                           correct_dma_ready,
    output logic         [      SYM_W-1:0] correct_dma_byte,
    output logic                           correct_dma_last,
    output logic         [      SEQ_W-1:0] correct_dma_seq,
    output logic         [  ROB_IDX_W-1:0] correct_dma_rob_idx,
    output logic                           correct_ext_valid,
    input  logic                           correct_ext_ready,
    output ext_sym_t                       correct_ext_data,
    output logic                           correct_ext_last,
    output logic         [      SEQ_W-1:0] correct_ext_seq,
    output logic         [  ROB_IDX_W-1:0] correct_ext_rob_idx,
    output logic                           correct_rob_valid,
    output word_result_t                   correct_rob_result,
    output logic                           correct_esc_valid,
    input  logic                           correct_esc_ready,
    output esc_req_t                       correct_esc_req,
    output logic                           correct_entry_credit_valid,
    output logic         [HARD_SLOT_W-1:0] correct_entry_credit_slot,
    output logic                           correct_entry_ring_valid,
    output logic         [      POS_W-1:0] correct_entry_ring_count,
    output logic                           parity_error,
    output logic                           word_escalated,
    output logic                           word_screened
);

  localparam int unsigned ITEM_DEPTH = 3;
  localparam int unsigned WORD_DEPTH = 2;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int unsigned WORD_COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(NK_MAX);
  localparam int unsigned BANKS = ROOT_BANKS;
  localparam int unsigned ALL_BANKS = ROOT_BANKS + ROOT_SHORT_BANKS;
  // A word in a short bank has n <= 8, so at most eight roots
  localparam int unsigned SHORT_ROOTS = 8;
  localparam int unsigned SHORT_SLOT_W = $clog2(SHORT_ROOTS);
  localparam int unsigned PEND_W = 2;

  // One symbol on its way from the memories to the correction stage
  typedef struct packed {
    logic [POS_W-1:0] index;
    logic             first;
    logic             last;
    hard_sym_t        symbol;
    logic             retry;
    logic             poison;
  } item_t;

  typedef struct packed {
    logic [ROOT_BANK_W-1:0] bank;
    logic                   accepted;
    logic [NK_W-1:0]        count;
    logic [ERASE_CNT_W-1:0] erasures;
    syndromes_t             syndromes;
    word_ctx_t              ctx;
  } word_rec_t;

  typedef struct packed {
    logic [SYM_W-1:0]     data;
    logic                 last;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
  } dma_beat_t;

  typedef struct packed {
    logic                 last;
    logic [SEQ_W-1:0]     seq;
    logic [ROB_IDX_W-1:0] rob_idx;
  } ext_tag_t;

  typedef struct packed {
    ext_sym_t data;
    ext_tag_t tag;
  } ext_beat_t;

  // Hard symbol, reliability and erasure mark from the eight bit LLRs. The
  // smallest magnitude is taken as a tree of pairs, because a chain of eight
  // compares on the retention store's read data does not fit in the cycle.
  function automatic hard_sym_t hard_from_llrs(input sym_llr_t llrs, input logic erase_en);
    hard_sym_t                                 result;
    logic      [BITS_PER_SYM-1:0][REL_W-1:0] level;
    result.erased = erase_en && (llrs == '0);
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      result.hard[b] = llrs[b][LLR_W-1];
      level[b]       = llrs[b][LLR_W-1] ? -llrs[b] : llrs[b];
    end
    for (int unsigned width = BITS_PER_SYM / 2; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        level[i] = (level[2*i+1] < level[2*i]) ? level[2*i+1] : level[2*i];
      end
    end
    result.rel = level[0];
    return result;
  endfunction

  // Read stage
  logic                            r_busy_q;
  logic                            r_retry_q;
  logic                            r_erase_en_q;
  logic         [       POS_W-1:0] r_index_q;
  logic         [       POS_W-1:0] r_n_q;
  logic         [ HARD_SLOT_W-1:0] r_hard_slot_q;
  logic                            r_ring_q;
  logic         [ HARD_RING_W-1:0] r_ring_base_q;
  logic         [ HARD_RING_W-1:0] ring_next_q;
  logic                            start_ring;
  logic         [  RET_SLOT_W-1:0] r_ret_slot_q;
  logic                            item_space;
  logic                            revert;
  logic                            r_start_ok;
  logic                            r_start;
  logic                            r_issue;
  logic         [       POS_W-1:0] issue_index;
  logic         [       POS_W-1:0] issue_n;
  logic         [ HARD_SLOT_W-1:0] issue_hard_slot;
  logic                            issue_ring;
  logic         [ HARD_RING_W-1:0] issue_ring_base;
  logic         [ HARD_RING_W-1:0] issue_ring_address;
  logic         [       POS_W-1:0] issue_hbuf_address;
  logic         [  RET_SLOT_W-1:0] issue_ret_slot;
  logic                            issue_retry;
  logic                            issue_last;

  // Memory stage
  logic                            m_valid_q;
  logic                            m_retry_q;
  logic                            m_erase_en_q;
  logic                            m_first_q;
  logic                            m_last_q;
  logic         [       POS_W-1:0] m_index_q;
  hard_sym_t                       hbuf_data;
  logic                            hbuf_parity_error;
  logic                            m_parity_error;
  item_t                           m_item;

  // Queues
  logic                            item_push;
  logic                            item_valid;
  item_t                           item;
  logic         [ITEM_COUNT_W-1:0] item_count;
  logic                            word_room;
  logic                            word_valid;
  word_rec_t                       word_in;
  word_rec_t                       word;
  logic         [WORD_COUNT_W-1:0] word_count;
  // Queue status, read by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            item_push_ready;
  logic                            word_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Root banks, written by the Chien stage, the full ones first
  logic         [      POS_W-1:0]  root_index_q [BANKS][NK_MAX];
  gf_t                             root_value_q [BANKS][NK_MAX];
  logic         [      POS_W-1:0]  short_index_q[ROOT_SHORT_BANKS][SHORT_ROOTS];
  gf_t                             short_value_q[ROOT_SHORT_BANKS][SHORT_ROOTS];
  logic         [       NK_W-1:0]  root_known_q [ALL_BANKS];
  logic         [       NK_W-1:0]  value_known_q[ALL_BANKS];
  // Read through views padded to every bank number
  logic         [       NK_W-1:0]  root_known_view [1 << ROOT_BANK_W];
  logic         [       NK_W-1:0]  value_known_view[1 << ROOT_BANK_W];
  logic                            word_short;
  logic  [$clog2(ROOT_SHORT_BANKS)-1:0] word_short_bank;
  logic         [      POS_W-1:0]  next_root_index;
  gf_t                             next_root_value;

  // Correction stage
  logic                            fix_enable;
  logic         [        NK_W-1:0] error_ptr;
  logic                            root_left;
  logic                            root_known;
  logic                            value_known;
  logic                            root_here;
  logic                            root_wait;
  logic                            error_hit;
  gf_t                             fix_value;
  gf_t                             out_symbol;
  logic                            fixed;
  logic                            d_send;
  logic                            ext_send;
  logic                            d_offer;
  logic                            d_go;
  logic                            dma_push;
  logic                            ext_push;
  logic         [       POS_W-1:0] sent_q;
  logic         [       POS_W-1:0] ext_sent_q;
  logic         [        NK_W-1:0] error_ptr_q;
  logic         [       SYM_W-1:0] corrected_q;
  logic                            informative_fix;
  logic                            any_fix_q;
  logic                            all_high_q;
  logic                            retried_q;
  logic                            poison_q;
  syndromes_t                      recheck_q;
  syndromes_t                      recheck_d;
  logic                            dma_push_ready;
  dma_beat_t                       dma_beat;
  dma_beat_t                       dma_out;

  // Extrinsic side
  logic                            ext_push_ready;
  logic         [  EXT_CANDS-1:0][SYM_W-1:0] ext_cand_sym;
  ext_tag_t                        ext_tag;
  logic                            ext_pipe_valid;
  logic                            ext_pipe_ready;
  ext_sym_t                        ext_pipe_data;
  ext_tag_t                        ext_pipe_tag;
  ext_beat_t                       ext_pipe_beat;
  ext_beat_t                       ext_out;

  // Takes still owed to the decision
  logic                            data_last_push;
  logic                            data_last_take;
  logic                            ext_last_push;
  logic                            ext_last_take;
  logic         [      PEND_W-1:0] data_pend_q;
  logic         [      PEND_W-1:0] ext_pend_q;
  logic         [      PEND_W-1:0] data_pend_next;
  logic         [      PEND_W-1:0] ext_pend_next;
  logic                            data_wait_q;
  logic                            ext_wait_q;
  logic                            takes_done;

  // Credit, release and decision
  logic                            fin_free;
  logic                            credit_valid_q;
  logic         [ HARD_SLOT_W-1:0] credit_slot_q;
  logic                            credit_ring_q;
  logic         [       POS_W-1:0] credit_count_q;
  logic         [ ROOT_BANK_W-1:0] release_bank_q;
  logic                            parity_error_q;

  // Read issue. A new word is taken from the Chien stage on the cycle its
  // first read goes out, so a parity error on the last symbol of the previous
  // word can still send the read stage back to that word.
  assign item_space          = (item_count + ITEM_COUNT_W'(m_valid_q)) < ITEM_COUNT_W'(ITEM_DEPTH);
  assign revert              = m_valid_q && m_parity_error && !m_retry_q;
  assign r_start_ok          = !r_busy_q && item_space && !revert;
  // The word queue's room comes from its count alone, because a take in the
  // cycle of the last symbol's pop would put the whole correction stage in
  // front of the ring's read address
  assign word_room           = (word_count != WORD_COUNT_W'(WORD_DEPTH));
  assign r_start             = r_start_ok && chien_correct_valid && word_room;
  assign r_issue             = r_start || (r_busy_q && item_space && !revert);

  assign chien_correct_ready = r_start_ok && word_room;

  assign issue_index         = r_start ? '0 : r_index_q;
  assign issue_n             = r_start ? chien_correct_ctx.hdr.prof.user.n : r_n_q;
  assign issue_hard_slot     = r_start ? chien_correct_ctx.hard_slot : r_hard_slot_q;
  assign start_ring          = (chien_correct_ctx.hdr.prof.user.n <= POS_W'(HARD_RING_N));
  assign issue_ring          = r_start ? start_ring : r_ring_q;
  // A short word sits in the ring from where the previous one ended
  assign issue_ring_base     = r_start ? ring_next_q : r_ring_base_q;
  assign issue_ring_address  = issue_ring_base + HARD_RING_W'(issue_index);
  assign issue_hbuf_address  = issue_ring ? POS_W'(issue_ring_address) : issue_index;
  assign issue_ret_slot      = r_start ? chien_correct_ctx.ret_slot : r_ret_slot_q;
  assign issue_retry         = r_start ? 1'b0 : r_retry_q;
  assign issue_last          = (issue_index == issue_n - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_busy_q  <= 1'b0;
      r_retry_q <= 1'b0;
      r_index_q <= '0;
    end else if (revert) begin
      r_busy_q  <= 1'b1;
      r_retry_q <= 1'b1;
      r_index_q <= '0;
    end else if (r_issue) begin
      r_busy_q  <= !issue_last;
      r_retry_q <= issue_retry;
      r_index_q <= issue_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_next_q <= '0;
    end else if (r_start && start_ring) begin
      ring_next_q <= ring_next_q + HARD_RING_W'(chien_correct_ctx.hdr.prof.user.n);
    end
  end

  always_ff @(posedge clk) begin
    if (r_start) begin
      r_ring_q      <= start_ring;
      r_ring_base_q <= ring_next_q;
      r_n_q         <= chien_correct_ctx.hdr.prof.user.n;
      r_erase_en_q  <= chien_correct_ctx.hdr.prof.user.erase_en;
      r_hard_slot_q <= chien_correct_ctx.hard_slot;
      r_ret_slot_q  <= chien_correct_ctx.ret_slot;
    end
  end

  // The retention store is read in the second run only
  assign correct_ret_rd_en   = r_issue && issue_retry;
  assign correct_ret_rd_slot = issue_ret_slot;
  assign correct_ret_rd_addr = issue_index;

  cbt_hard_buf u_hard_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (entry_hbuf_wr_en),
      .write_ring   (entry_hbuf_wr_ring),
      .write_slot   (entry_hbuf_wr_slot),
      .write_address(entry_hbuf_wr_addr),
      .write_data   (entry_hbuf_wr_data),
      .read_enable  (r_issue && !issue_retry),
      .read_ring    (issue_ring),
      .read_slot    (issue_hard_slot),
      .read_address (issue_hbuf_address),
      .read_data    (hbuf_data),
      .parity_error (hbuf_parity_error)
  );

  // Memory stage. The item that meets the first parity error of a word in
  // the buffer is dropped, and the read stage starts the word again from the
  // retention store. An error in that second run poisons the word, which
  // streams on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= r_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (r_issue) begin
      m_retry_q    <= issue_retry;
      m_erase_en_q <= r_erase_en_q;
      m_first_q <= (issue_index == '0);
      m_last_q  <= issue_last;
      m_index_q <= issue_index;
    end
  end

  assign m_parity_error = m_retry_q ? (ret_correct_rd_valid && ret_correct_rd_parity_error)
      : hbuf_parity_error;

  assign m_item.index = m_index_q;
  assign m_item.first = m_first_q;
  assign m_item.last = m_last_q;
  assign m_item.symbol = m_retry_q ? hard_from_llrs(ret_correct_rd_data, m_erase_en_q) : hbuf_data;
  assign m_item.retry = m_retry_q;
  assign m_item.poison = m_retry_q && m_parity_error;

  assign item_push = m_valid_q && !revert;

  cbt_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_push),
      .in_ready (item_push_ready),
      .in_data  (m_item),
      .out_valid(item_valid),
      .out_ready(d_go),
      .out_data (item),
      .count    (item_count),
      .clear    (1'b0)
  );

  // Words between their first read and their decision
  assign word_in.bank      = chien_correct_bank;
  assign word_in.accepted  = chien_correct_accepted;
  assign word_in.count     = chien_correct_count;
  assign word_in.erasures  = chien_correct_erasures;
  assign word_in.syndromes = chien_correct_syndromes;
  assign word_in.ctx       = chien_correct_ctx;

  cbt_fifo #(
      .WIDTH($bits(word_rec_t)),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chien_correct_valid && r_start_ok),
      .in_ready (word_push_ready),
      .in_data  (word_in),
      .out_valid(word_valid),
      .out_ready(d_go && item.last),
      .out_data (word),
      .count    (word_count),
      .clear    (1'b0)
  );

  // Root banks. Indices and values arrive in stream order, so a count per
  // bank says how far each is known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_known_q  <= '{default: '0};
      value_known_q <= '{default: '0};
    end else begin
      if (chien_correct_root_valid) begin
        root_known_q[chien_correct_root_bank] <= NK_W'(chien_correct_root_slot) + 1'b1;
      end
      if (chien_correct_value_valid) begin
        value_known_q[chien_correct_value_bank] <= NK_W'(chien_correct_value_slot) + 1'b1;
      end
      if (chien_correct_clear) begin
        root_known_q[chien_correct_root_bank]  <= '0;
        value_known_q[chien_correct_root_bank] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chien_correct_root_valid && chien_correct_root_bank < ROOT_BANK_W'(BANKS)) begin
      root_index_q[chien_correct_root_bank[$clog2(BANKS)-1:0]][chien_correct_root_slot]
          <= chien_correct_root_index;
    end
    if (chien_correct_root_valid && chien_correct_root_bank >= ROOT_BANK_W'(BANKS)) begin
      short_index_q[$clog2(ROOT_SHORT_BANKS)'(chien_correct_root_bank - ROOT_BANK_W'(BANKS))]
          [SHORT_SLOT_W'(chien_correct_root_slot)] <= chien_correct_root_index;
    end
    if (chien_correct_value_valid && chien_correct_value_bank < ROOT_BANK_W'(BANKS)) begin
      root_value_q[chien_correct_value_bank[$clog2(BANKS)-1:0]][chien_correct_value_slot]
          <= chien_correct_value;
    end
    if (chien_correct_value_valid && chien_correct_value_bank >= ROOT_BANK_W'(BANKS)) begin
      short_value_q[$clog2(ROOT_SHORT_BANKS)'(chien_correct_value_bank - ROOT_BANK_W'(BANKS))]
          [SHORT_SLOT_W'(chien_correct_value_slot)] <= chien_correct_value;
    end
  end

  // Next unused root of the word
  assign word_short      = (word.bank >= ROOT_BANK_W'(BANKS));
  assign word_short_bank = $clog2(ROOT_SHORT_BANKS)'(word.bank - ROOT_BANK_W'(BANKS));
  assign next_root_index = word_short
      ? short_index_q[word_short_bank][SHORT_SLOT_W'(error_ptr)]
      : root_index_q[word.bank[$clog2(BANKS)-1:0]][SLOT_W'(error_ptr)];
  assign next_root_value = word_short
      ? short_value_q[word_short_bank][SHORT_SLOT_W'(error_ptr)]
      : root_value_q[word.bank[$clog2(BANKS)-1:0]][SLOT_W'(error_ptr)];

  // Correction. The roots are ascending, so one comparison per symbol
  // against the next unused root finds every correction. A symbol waits
  // while the next root is not known yet, or is here and has no value yet.
  assign fix_enable  = word.accepted && !word.ctx.hdr.incomplete;
  assign error_ptr   = item.first ? '0 : error_ptr_q;
  assign root_left   = fix_enable && (error_ptr < word.count);
  always_comb begin
    for (int unsigned b = 0; b < (1 << ROOT_BANK_W); b++) begin
      root_known_view[b]  = '0;
      value_known_view[b] = '0;
    end
    for (int unsigned b = 0; b < ALL_BANKS; b++) begin
      root_known_view[b]  = root_known_q[b];
      value_known_view[b] = value_known_q[b];
    end
  end

  assign root_known  = (error_ptr < root_known_view[word.bank]);
  assign value_known = (error_ptr < value_known_view[word.bank]);
  assign root_here   = (next_root_index == item.index);
  assign root_wait   = root_left && (!root_known || (root_here && !value_known));
  assign error_hit   = root_left && root_known && root_here;
  assign fix_value   = error_hit ? next_root_value : '0;
  assign fixed       = (fix_value != '0);
  assign out_symbol  = item.symbol.hard ^ fix_value;

  // Corrections at erased positions never count toward the screen
  assign informative_fix = fixed && !item.symbol.erased;

  // A symbol moves on only when each output that takes it has room. The two
  // pushes are qualified by each other's ready, so neither output ever takes
  // a symbol that stays in the queue.
  assign d_send = (item.index < word.ctx.hdr.prof.user.k) && (item.index == sent_q);
  assign ext_send = word.ctx.hdr.prof.user.ext_en && (item.index == ext_sent_q);
  assign d_offer = item_valid && word_valid && !root_wait && (!item.last || fin_free);
  assign dma_push = d_offer && d_send && (!ext_send || ext_push_ready);
  assign ext_push = d_offer && ext_send && (!d_send || dma_push_ready);
  assign d_go = d_offer && (!d_send || dma_push_ready) && (!ext_send || ext_push_ready);

  // Syndromes of the output, highest position first
  for (genvar i = 0; i < NK_MAX; i++) begin : g_recheck
    gf_t product;

    cbt_gf_mul u_gf_mul (
        .a_in       (item.first ? '0 : recheck_q[i]),
        .b_in       (word.ctx.hdr.prof.roots[i]),
        .red_in     (word.ctx.hdr.prof.red),
        .product_out(product)
    );

    assign recheck_d[i] = product ^ out_symbol;
  end

  always_ff @(posedge clk) begin
    if (d_go) begin
      recheck_q   <= recheck_d;
      error_ptr_q <= error_ptr + NK_W'(error_hit);
      corrected_q <= (item.first ? '0 : corrected_q) + SYM_W'(fixed);
      any_fix_q   <= (item.first ? 1'b0 : any_fix_q) || informative_fix;
      all_high_q  <= (item.first ? 1'b1 : all_high_q)
          && (!informative_fix || item.symbol.rel >= screen_thr);
      retried_q   <= (item.first ? 1'b0 : retried_q) || item.retry;
      poison_q    <= (item.first ? 1'b0 : poison_q) || item.poison;
    end
  end

  // Bytes and extrinsic symbols sent of the current word, kept across a
  // restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q     <= '0;
      ext_sent_q <= '0;
    end else if (d_go && item.last) begin
      sent_q     <= '0;
      ext_sent_q <= '0;
    end else if (d_go) begin
      sent_q     <= sent_q + POS_W'(d_send);
      ext_sent_q <= ext_sent_q + POS_W'(ext_send);
    end
  end

  assign dma_beat.data    = out_symbol;
  assign dma_beat.last    = (item.index == word.ctx.hdr.prof.user.k - 1'b1);
  assign dma_beat.seq     = word.ctx.seq;
  assign dma_beat.rob_idx = word.ctx.rob_idx;

  cbt_reg_slice #(
      .WIDTH($bits(dma_beat_t))
  ) u_dma_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_push),
      .in_ready (dma_push_ready),
      .in_data  (dma_beat),
      .out_valid(correct_dma_valid),
      .out_ready(correct_dma_ready),
      .out_data (dma_out)
  );

  assign correct_dma_byte    = dma_out.data;
  assign correct_dma_last    = dma_out.last;
  assign correct_dma_seq     = dma_out.seq;
  assign correct_dma_rob_idx = dma_out.rob_idx;

  // Extrinsic of C = {d}, with d the corrected symbol. With no competitor
  // every value is s BETA, so the LLR sums are not needed.
  always_comb begin
    ext_cand_sym    = '0;
    ext_cand_sym[0] = out_symbol;
  end

  assign ext_tag.last    = item.last;
  assign ext_tag.seq     = word.ctx.seq;
  assign ext_tag.rob_idx = word.ctx.rob_idx;

  cbt_extrinsic #(
      .TAG_BITS($bits(ext_tag_t))
  ) u_extrinsic (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (1'b0),
      .in_valid      (ext_push),
      .in_ready      (ext_push_ready),
      .in_llr        ('0),
      .in_cand_sym   (ext_cand_sym),
      .in_cand_valid (EXT_CANDS'(1)),
      .in_cand_metric('0),
      .in_best       ('0),
      .in_beta       (word.ctx.hdr.prof.user.beta),
      .in_tag        (ext_tag),
      .out_valid     (ext_pipe_valid),
      .out_ready     (ext_pipe_ready),
      .out_ext       (ext_pipe_data),
      .out_tag       (ext_pipe_tag)
  );

  // The slice keeps the DMA's ready out of the correction stage
  assign ext_pipe_beat.data = ext_pipe_data;
  assign ext_pipe_beat.tag  = ext_pipe_tag;

  cbt_reg_slice #(
      .WIDTH($bits(ext_beat_t))
  ) u_ext_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ext_pipe_valid),
      .in_ready (ext_pipe_ready),
      .in_data  (ext_pipe_beat),
      .out_valid(correct_ext_valid),
      .out_ready(correct_ext_ready),
      .out_data (ext_out)
  );

  assign correct_ext_data    = ext_out.data;
  assign correct_ext_last    = ext_out.tag.last;
  assign correct_ext_seq     = ext_out.tag.seq;
  assign correct_ext_rob_idx = ext_out.tag.rob_idx;

  // Last byte and last symbol in flight. The reorder buffer counts a word's
  // writes from the DMA's take, so the decision holds the word's outcome
  // until both of its lasts are taken. Only the deciding word can have a
  // last in flight when its last symbol passes, and the next word's lasts
  // are taken after its own, so one flag per output is enough.
  assign data_last_push = dma_push && dma_push_ready && dma_beat.last;
  assign data_last_take = correct_dma_valid && correct_dma_ready && correct_dma_last;
  assign ext_last_push  = ext_push && ext_push_ready && item.last;
  assign ext_last_take  = correct_ext_valid && correct_ext_ready && correct_ext_last;
  assign data_pend_next = data_pend_q + PEND_W'(data_last_push) - PEND_W'(data_last_take);
  assign ext_pend_next  = ext_pend_q + PEND_W'(ext_last_push) - PEND_W'(ext_last_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_pend_q <= '0;
      ext_pend_q  <= '0;
      data_wait_q <= 1'b0;
      ext_wait_q  <= 1'b0;
    end else begin
      data_pend_q <= data_pend_next;
      ext_pend_q  <= ext_pend_next;
      if (d_go && item.last) begin
        data_wait_q <= (data_pend_next != '0);
        ext_wait_q  <= (ext_pend_next != '0);
      end else begin
        if (data_last_take) begin
          data_wait_q <= 1'b0;
        end
        if (ext_last_take) begin
          ext_wait_q <= 1'b0;
        end
      end
    end
  end

  assign takes_done = (!data_wait_q || data_last_take) && (!ext_wait_q || ext_last_take);

  // Credit of the hard slot or the ring entries, and release of the root
  // bank, once the word's last symbol is through
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid_q <= 1'b0;
    end else begin
      credit_valid_q <= d_go && item.last;
    end
  end

  always_ff @(posedge clk) begin
    if (d_go && item.last) begin
      credit_slot_q  <= word.ctx.hard_slot;
      credit_ring_q  <= (word.ctx.hdr.prof.user.n <= POS_W'(HARD_RING_N));
      credit_count_q <= word.ctx.hdr.prof.user.n;
      release_bank_q <= word.bank;
    end
  end

  assign correct_entry_credit_valid  = credit_valid_q && !credit_ring_q;
  assign correct_entry_credit_slot   = credit_slot_q;
  assign correct_entry_ring_valid    = credit_valid_q && credit_ring_q;
  assign correct_entry_ring_count    = credit_count_q;
  assign correct_chien_release_valid = credit_valid_q;
  assign correct_chien_release_bank  = release_bank_q;

  // Decision
  cbt_correct_decide u_decide (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .stream_decide_valid     (d_go && item.last),
      .stream_decide_accepted  (word.accepted),
      .stream_decide_erasures  (word.erasures),
      .stream_decide_syndromes (word.syndromes),
      .stream_decide_ctx       (word.ctx),
      .stream_decide_recheck   (recheck_q),
      .stream_decide_corrected (corrected_q),
      .stream_decide_any_fix   (any_fix_q),
      .stream_decide_all_high  (all_high_q),
      .stream_decide_retried   (retried_q),
      .stream_decide_poison    (poison_q),
      .stream_decide_takes_done(takes_done),
      .decide_stream_free      (fin_free),
      .decide_rob_valid        (correct_rob_valid),
      .decide_rob_result       (correct_rob_result),
      .decide_esc_valid        (correct_esc_valid),
      .decide_esc_ready        (correct_esc_ready),
      .decide_esc_req          (correct_esc_req),
      .word_escalated          (word_escalated),
      .word_screened           (word_screened)
  );

  // Parity errors seen by the memory stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= m_valid_q && m_parity_error;
    end
  end

  assign parity_error = parity_error_q;

endmodule
