// Release stage of the test-pattern decoder. We take a word's selection from
// the collector, copy the difference lists into our own buffers while a check
// reads the whole copy of the word, and free the collector's bank as soon as
// the lists are in. The check also runs the screen on the winner. A parity
// error restarts or poisons the word, otherwise the stream reads the copy once
// more, one position per cycle, merges the lists into the symbols of C, sends
// the k message bytes, recomputes the syndromes of d by Horner's rule and, on
// an extrinsic profile, feeds its own cbt_extrinsic instance.
module cbt_tp_release
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic             flush_abort,
    input logic [REL_W-1:0] screen_thr,

    // selection from the collector
    input  logic       collect_release_valid,
    output logic       collect_release_ready,
    input  tp_req_t    collect_release_req,
    // The release rebuilds h, r and the erasure marks from the copy itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  tp_word_t   collect_release_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tp_select_t collect_release_select,

    // list reads
    output logic                      release_collect_rd_en,
    output logic     [EXT_CAND_W-1:0] release_collect_rd_cand,
    output logic     [ TP_DIFF_W-1:0] release_collect_rd_addr,
    input  tp_diff_t                  collect_release_rd_data,
    output logic                      release_collect_done,

    // copy reads
    output logic                 release_copy_rd_en,
    output logic     [POS_W-1:0] release_copy_rd_addr,
    input  sym_llr_t             copy_release_rd_data,
    input  logic                 copy_release_rd_parity_error,

    // data stream
    output logic                 release_dma_valid,
    input  logic                 release_dma_ready,
    output logic [    SYM_W-1:0] release_dma_byte,
    output logic                 release_dma_last,
    output logic [    SEQ_W-1:0] release_dma_seq,
    output logic [ROB_IDX_W-1:0] release_dma_rob_idx,

    // extrinsic stream
    output logic                 release_ext_valid,
    input  logic                 release_ext_ready,
    output ext_sym_t             release_ext_data,
    output logic                 release_ext_last,
    output logic [    SEQ_W-1:0] release_ext_seq,
    output logic [ROB_IDX_W-1:0] release_ext_rob_idx,

    // restart through the load
    output logic    release_restart_valid,
    input  logic    release_restart_ready,
    output tp_req_t release_restart_req,

    // result
    output logic         release_done_valid,
    input  logic         release_done_ready,
    output word_result_t release_done_result,
    output logic         word_ok,
    output logic         word_screened,
    output logic         word_failed,
    output logic [  1:0] parity_errors
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned LEAD = 2;
  localparam int unsigned LEAD_W = $clog2(LEAD + 1);

  typedef enum logic [2:0] {
    RELEASE_IDLE    = 3'd0,
    RELEASE_CHECK   = 3'd1,
    RELEASE_DECIDE  = 3'd2,
    RELEASE_RESTART = 3'd3,
    RELEASE_STREAM  = 3'd4,
    RELEASE_FINISH  = 3'd5
  } release_state_e;

  typedef enum logic [1:0] {
    OUTCOME_NONE     = 2'd0,
    OUTCOME_OK       = 2'd1,
    OUTCOME_SCREENED = 2'd2,
    OUTCOME_FAILED   = 2'd3
  } outcome_e;

  // One copy read on its way to the data
  typedef struct packed {
    logic                                 check;
    logic [POS_W-1:0]                     position;
    logic [TP_KEEP-1:0][SYM_W-1:0]        diff;
  } fetch_t;

  typedef struct packed {
    gf_t  symbol;
    logic last;
  } release_byte_t;

  typedef struct packed {
    sym_llr_t                        llr;
    logic [EXT_CANDS-1:0][SYM_W-1:0] symbols;
    logic                            last;
  } release_position_t;

  typedef struct packed {
    word_result_t result;
    outcome_e     outcome;
  } release_done_t;

  // Word
  release_state_e state_q;
  logic take;
  logic abort_now;
  tp_req_t req_q;
  // The lowest patterns of C travel with the selection but are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  tp_select_t select_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POS_W-1:0] n_q;
  logic [POS_W-1:0] k_q;
  logic [EXT_CAND_W-1:0] take_list_cands;
  logic [EXT_CAND_W-1:0] list_cands_q;

  // List copy
  logic lists_held_q;
  logic list_issue_done_q;
  logic [EXT_CAND_W-1:0] list_cand_q;
  logic [TP_DIFF_W-1:0] list_addr_q;
  logic [TP_DIFF_W-1:0] list_length;
  logic list_last_entry;
  logic list_fill_q;
  logic [EXT_CAND_W-1:0] list_fill_cand_q;
  logic [TP_DIFF_W-1:0] list_fill_addr_q;
  logic lists_in;
  tp_diff_t list_q[TP_KEEP][TP_DIFF_MAX];

  // Copy reads and merge
  logic [LEAD_W-1:0] lead_q;
  logic [POS_W-1:0] position_q;
  logic [POS_W-1:0] last_position_q;
  logic issue_done_q;
  logic check_issue;
  logic stream_issue;
  logic issue;
  logic merge_en;
  logic [TP_KEEP-1:0][TP_DIFF_W-1:0] pointer_q;
  tp_diff_t [TP_KEEP-1:0] head;
  logic [TP_KEEP-1:0] hit;
  fetch_t fetch_in;
  logic fetch_valid_q;
  fetch_t fetch_q;

  // Check and screen
  logic check_valid_q;
  sym_llr_t check_llr_q;
  logic check_fix_q;
  logic check_erased;
  logic check_high;
  logic check_informative;
  logic check_error_q;
  logic any_fix_q;
  logic all_high_q;
  logic check_done;

  // Decision
  logic parity_seen;
  logic restart_word;
  logic poison_word;
  logic screen_word;
  logic release_word;
  logic release_mode_q;
  logic ext_word_q;
  logic screened_q;
  logic poisoned_q;
  logic restart_fire;

  // Stream
  logic [FIFO_COUNT_W-1:0] byte_count;
  logic [FIFO_COUNT_W-1:0] position_count;
  logic room;
  gf_t hard_symbol;
  release_byte_t byte_in;
  release_position_t position_in;
  logic stream_fetch;
  logic byte_push;
  logic position_push;
  // The issue keeps room in both FIFOs, so their in_ready is never low at a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic byte_in_ready;
  logic position_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  release_byte_t byte_out;
  logic position_out_valid;
  logic position_out_ready;
  release_position_t position_out;
  logic [EXT_CANDS-1:0] cand_valid;
  logic dma_fire;
  logic ext_fire;
  logic fetch_done_q;
  logic bytes_done_q;
  logic ext_done_q;
  logic stream_error_q;
  logic stream_done;
  syndromes_t recheck_q;
  syndromes_t recheck_d;
  logic [NK_MAX-1:0] lane_active;

  // Result
  logic finish;
  release_done_t done_in;
  release_done_t done_q;
  logic done_valid_q;
  logic done_fire;
  rec_flags_t request_flags;
  logic aborted_q;

  // Take and state
  assign collect_release_ready = (state_q == RELEASE_IDLE) && !clear;
  assign take = collect_release_valid && collect_release_ready;
  assign abort_now = flush_abort && ((state_q == RELEASE_CHECK) || (state_q == RELEASE_DECIDE)
      || (state_q == RELEASE_RESTART));
  assign finish = (state_q == RELEASE_FINISH) && (!done_valid_q || release_done_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RELEASE_IDLE;
    end else if (clear) begin
      state_q <= RELEASE_IDLE;
    end else begin
      case (state_q)
        RELEASE_IDLE: begin
          if (take) state_q <= RELEASE_CHECK;
        end
        RELEASE_CHECK: begin
          if (abort_now) state_q <= RELEASE_FINISH;
          else if (check_done) state_q <= RELEASE_DECIDE;
        end
        RELEASE_DECIDE: begin
          if (abort_now) state_q <= RELEASE_FINISH;
          else if (restart_word) state_q <= RELEASE_RESTART;
          else state_q <= RELEASE_STREAM;
        end
        RELEASE_RESTART: begin
          if (abort_now) state_q <= RELEASE_FINISH;
          else if (restart_fire) state_q <= RELEASE_IDLE;
        end
        RELEASE_STREAM: begin
          if (stream_done) state_q <= RELEASE_FINISH;
        end
        RELEASE_FINISH: begin
          if (finish) state_q <= RELEASE_IDLE;
        end
        default: state_q <= RELEASE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      req_q        <= collect_release_req;
      select_q     <= collect_release_select;
      n_q          <= collect_release_req.esc.ctx.hdr.prof.user.n;
      k_q          <= collect_release_req.esc.ctx.hdr.prof.user.k;
      list_cands_q <= take_list_cands;
    end
  end

  // List copy, winner first
  // Without the extrinsic output the stream needs the winner's list alone.
  assign take_list_cands = collect_release_req.esc.ctx.hdr.prof.user.ext_en
      ? collect_release_select.kept : EXT_CAND_W'(collect_release_select.kept != '0);

  // The winner's entry i names a stream index of i or more, so with the copy
  // reads LEAD cycles behind, every entry is in its buffer before the check's
  // merge compares it.
  always_comb begin
    list_length = '0;
    for (int unsigned cand = 0; cand < TP_KEEP; cand++) begin
      if (list_cand_q == EXT_CAND_W'(cand)) list_length = select_q.length[cand];
    end
    list_last_entry = (list_addr_q + 1'b1 >= list_length);
  end

  assign release_collect_rd_en   = (state_q == RELEASE_CHECK) && !list_issue_done_q
      && (list_addr_q < list_length) && !flush_abort;
  assign release_collect_rd_cand = list_cand_q;
  assign release_collect_rd_addr = list_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_issue_done_q <= 1'b1;
      list_fill_q       <= 1'b0;
      lists_held_q      <= 1'b0;
    end else if (clear) begin
      list_issue_done_q <= 1'b1;
      list_fill_q       <= 1'b0;
      lists_held_q      <= 1'b0;
    end else begin
      if (take) begin
        list_issue_done_q <= take_list_cands == '0;
      end else if ((state_q == RELEASE_CHECK) && list_last_entry
                   && (list_cand_q + 1'b1 == list_cands_q)) begin
        list_issue_done_q <= 1'b1;
      end
      list_fill_q <= release_collect_rd_en;
      if (take) begin
        lists_held_q <= 1'b1;
      end else if (release_collect_done) begin
        lists_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      list_cand_q <= '0;
      list_addr_q <= '0;
    end else if ((state_q == RELEASE_CHECK) && !list_issue_done_q) begin
      if (list_last_entry) begin
        list_cand_q <= list_cand_q + 1'b1;
        list_addr_q <= '0;
      end else begin
        list_addr_q <= list_addr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_collect_rd_en) begin
      list_fill_cand_q <= list_cand_q;
      list_fill_addr_q <= list_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned cand = 0; cand < TP_KEEP; cand++) begin
      for (int unsigned entry = 0; entry < TP_DIFF_MAX; entry++) begin
        if (list_fill_q && (list_fill_cand_q == EXT_CAND_W'(cand))
            && (list_fill_addr_q == TP_DIFF_W'(entry))) begin
          list_q[cand][entry] <= collect_release_rd_data;
        end
      end
    end
  end

  assign lists_in = list_issue_done_q && !list_fill_q;
  assign release_collect_done = lists_held_q
      && (lists_in || (state_q != RELEASE_CHECK) || abort_now);

  // Copy reads: positions 0 to n - 1 for the check, then those of the stream
  assign check_issue  = (state_q == RELEASE_CHECK) && (lead_q == '0) && !issue_done_q;
  assign stream_issue = (state_q == RELEASE_STREAM) && !issue_done_q && room;
  assign issue        = check_issue || stream_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_done_q <= 1'b1;
      lead_q       <= '0;
    end else if (clear) begin
      issue_done_q <= 1'b1;
      lead_q       <= '0;
    end else if (take) begin
      issue_done_q <= 1'b0;
      lead_q       <= LEAD_W'(LEAD);
    end else if ((state_q == RELEASE_DECIDE) && !restart_word) begin
      issue_done_q <= 1'b0;
    end else begin
      if (issue && (position_q == last_position_q)) issue_done_q <= 1'b1;
      if (lead_q != '0) lead_q <= lead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      position_q      <= '0;
      last_position_q <= collect_release_req.esc.ctx.hdr.prof.user.n - 1'b1;
    end else if (state_q == RELEASE_DECIDE) begin
      position_q      <= '0;
      last_position_q <= (release_word ? n_q : k_q) - 1'b1;
    end else if (issue) begin
      position_q <= position_q + 1'b1;
    end
  end

  assign release_copy_rd_en   = issue;
  assign release_copy_rd_addr = position_q;

  // Merge of the lists, one pointer per candidate
  // The check merges the winner's list alone, since the others may still be
  // on their way in.
  assign merge_en = check_issue || (stream_issue && release_mode_q);

  always_comb begin
    for (int unsigned cand = 0; cand < TP_KEEP; cand++) begin
      head[cand] = '0;
      for (int unsigned entry = 0; entry < TP_DIFF_MAX; entry++) begin
        if (pointer_q[cand] == TP_DIFF_W'(entry)) head[cand] = list_q[cand][entry];
      end
      hit[cand] = merge_en && (EXT_CAND_W'(cand) < select_q.kept)
          && (check_issue ? (cand == 0) : 1'b1)
          && (pointer_q[cand] < select_q.length[cand]) && (head[cand].index == position_q);
    end
  end

  always_ff @(posedge clk) begin
    if (take || (state_q == RELEASE_DECIDE)) begin
      pointer_q <= '0;
    end else begin
      for (int unsigned cand = 0; cand < TP_KEEP; cand++) begin
        if (hit[cand]) pointer_q[cand] <= pointer_q[cand] + 1'b1;
      end
    end
  end

  always_comb begin
    fetch_in.check    = check_issue;
    fetch_in.position = position_q;
    for (int unsigned cand = 0; cand < TP_KEEP; cand++) begin
      fetch_in.diff[cand] = hit[cand] ? head[cand].diff : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      check_valid_q <= 1'b0;
    end else if (clear) begin
      fetch_valid_q <= 1'b0;
      check_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= issue;
      check_valid_q <= fetch_valid_q && fetch_q.check;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) fetch_q <= fetch_in;
  end

  assign parity_errors = {1'b0, fetch_valid_q && copy_release_rd_parity_error};

  // Check: parity and the screen
  function automatic logic [REL_W:0] magnitude(input llr_t value);
    logic signed [REL_W:0] wide;
    wide = (REL_W + 1)'(value);
    return wide[REL_W] ? -wide : wide;
  endfunction

  always_ff @(posedge clk) begin
    if (fetch_valid_q && fetch_q.check) begin
      check_llr_q <= copy_release_rd_data;
      check_fix_q <= fetch_q.diff[0] != '0;
    end
  end

  // r(j) >= SCREEN_THR holds exactly when every bit's magnitude reaches it
  always_comb begin
    check_high = 1'b1;
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      check_high &= magnitude(check_llr_q[b]) >= {1'b0, screen_thr};
    end
    check_erased = req_q.esc.ctx.hdr.prof.user.erase_en && (check_llr_q == '0);
    check_informative = check_fix_q && !check_erased;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      check_error_q <= 1'b0;
      any_fix_q     <= 1'b0;
      all_high_q    <= 1'b1;
    end else begin
      if (fetch_valid_q && fetch_q.check && copy_release_rd_parity_error) check_error_q <= 1'b1;
      if (check_valid_q && check_informative) begin
        any_fix_q  <= 1'b1;
        all_high_q <= all_high_q && check_high;
      end
    end
  end

  assign check_done = lists_in && issue_done_q && !fetch_valid_q && !check_valid_q;

  // Decision
  assign parity_seen  = select_q.parity_error || check_error_q;
  assign restart_word = parity_seen && !req_q.esc.flags.retried;
  assign poison_word  = parity_seen && req_q.esc.flags.retried;
  assign screen_word  = !parity_seen && (select_q.found != '0) && any_fix_q && all_high_q;
  assign release_word = !parity_seen && (select_q.found != '0) && !screen_word;

  always_ff @(posedge clk) begin
    if (state_q == RELEASE_DECIDE) begin
      release_mode_q <= release_word;
      ext_word_q     <= release_word && req_q.esc.ctx.hdr.prof.user.ext_en;
      screened_q     <= screen_word;
      poisoned_q     <= poison_word;
    end
  end

  // Restart
  always_comb begin
    release_restart_req = req_q;
    release_restart_req.esc.flags.retried = 1'b1;
  end

  assign release_restart_valid = (state_q == RELEASE_RESTART) && !flush_abort;
  assign restart_fire = release_restart_valid && release_restart_ready;

  // Stream: symbols of C from the copy and the lists
  assign room = ({1'b0, byte_count} + (FIFO_COUNT_W + 1)'(fetch_valid_q) < (FIFO_COUNT_W + 1)'(FIFO_DEPTH))
      && ({1'b0, position_count} + (FIFO_COUNT_W + 1)'(fetch_valid_q) < (FIFO_COUNT_W + 1)'(FIFO_DEPTH));

  always_comb begin
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      hard_symbol[b] = copy_release_rd_data[b][LLR_W-1];
    end
    byte_in.symbol = hard_symbol ^ fetch_q.diff[0];
    byte_in.last   = fetch_q.position == k_q - 1'b1;
    position_in.llr = copy_release_rd_data;
    for (int unsigned cand = 0; cand < EXT_CANDS; cand++) begin
      position_in.symbols[cand] = hard_symbol ^ fetch_q.diff[cand];
    end
    position_in.last = fetch_q.position == n_q - 1'b1;
  end

  assign stream_fetch  = fetch_valid_q && !fetch_q.check;
  assign byte_push     = stream_fetch && (fetch_q.position < k_q);
  assign position_push = stream_fetch && ext_word_q;

  cbt_fifo #(
      .WIDTH($bits(release_byte_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_byte_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (byte_push),
      .in_ready (byte_in_ready),
      .in_data  (byte_in),
      .out_valid(release_dma_valid),
      .out_ready(release_dma_ready),
      .out_data (byte_out),
      .count    (byte_count),
      .clear    (clear)
  );

  assign release_dma_byte    = byte_out.symbol;
  assign release_dma_last    = byte_out.last;
  assign release_dma_seq     = req_q.esc.ctx.seq;
  assign release_dma_rob_idx = req_q.esc.ctx.rob_idx;

  cbt_fifo #(
      .WIDTH($bits(release_position_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_position_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (position_push),
      .in_ready (position_in_ready),
      .in_data  (position_in),
      .out_valid(position_out_valid),
      .out_ready(position_out_ready),
      .out_data (position_out),
      .count    (position_count),
      .clear    (clear)
  );

  always_comb begin
    for (int unsigned cand = 0; cand < EXT_CANDS; cand++) begin
      cand_valid[cand] = EXT_CAND_W'(cand) < select_q.kept;
    end
  end

  cbt_extrinsic #(
      .TAG_BITS(1)
  ) u_extrinsic (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .in_valid      (position_out_valid),
      .in_ready      (position_out_ready),
      .in_llr        (position_out.llr),
      .in_cand_sym   (position_out.symbols),
      .in_cand_valid (cand_valid),
      .in_cand_metric(select_q.metric),
      .in_best       ('0),
      .in_beta       (req_q.esc.ctx.hdr.prof.user.beta),
      .in_tag        (position_out.last),
      .out_valid     (release_ext_valid),
      .out_ready     (release_ext_ready),
      .out_ext       (release_ext_data),
      .out_tag       (release_ext_last)
  );

  assign release_ext_seq     = req_q.esc.ctx.seq;
  assign release_ext_rob_idx = req_q.esc.ctx.rob_idx;

  // Syndromes of the streamed word, highest position first
  always_comb begin
    for (int unsigned lane = 0; lane < NK_MAX; lane++) begin
      lane_active[lane] = (NK_W + 1)'(lane) < {1'b0, req_q.esc.ctx.hdr.prof.nk};
    end
  end

  for (genvar lane = 0; lane < NK_MAX; lane++) begin : g_recheck
    gf_t product;

    cbt_gf_mul u_gf_mul (
        .a_in       ((fetch_q.position == '0) ? '0 : recheck_q[lane]),
        .b_in       (req_q.esc.ctx.hdr.prof.roots[lane]),
        .red_in     (req_q.esc.ctx.hdr.prof.red),
        .product_out(product)
    );

    assign recheck_d[lane] = lane_active[lane] ? (product ^ byte_in.symbol) : '0;
  end

  always_ff @(posedge clk) begin
    if (stream_fetch && release_mode_q) recheck_q <= recheck_d;
  end

  // End of the stream
  assign dma_fire = release_dma_valid && release_dma_ready;
  assign ext_fire = release_ext_valid && release_ext_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_done_q <= 1'b0;
      bytes_done_q <= 1'b0;
      ext_done_q   <= 1'b0;
    end else if (clear || (state_q == RELEASE_DECIDE)) begin
      fetch_done_q <= 1'b0;
      bytes_done_q <= 1'b0;
      ext_done_q   <= 1'b0;
    end else begin
      if (stream_fetch && (fetch_q.position == last_position_q)) fetch_done_q <= 1'b1;
      if (dma_fire && release_dma_last) bytes_done_q <= 1'b1;
      if (ext_fire && release_ext_last) ext_done_q <= 1'b1;
    end
  end

  assign stream_done = (state_q == RELEASE_STREAM) && fetch_done_q && bytes_done_q
      && (ext_done_q || !ext_word_q);

  always_ff @(posedge clk) begin
    if (state_q == RELEASE_DECIDE) begin
      stream_error_q <= 1'b0;
    end else if (stream_fetch && copy_release_rd_parity_error) begin
      stream_error_q <= 1'b1;
    end
  end

  // Result
  // A stream that has started runs to its end, and a flush during it still
  // makes the word ABORTED.
  always_ff @(posedge clk) begin
    if (take) begin
      aborted_q <= 1'b0;
    end else if (abort_now || ((state_q == RELEASE_STREAM) && flush_abort)) begin
      aborted_q <= 1'b1;
    end
  end

  // The timeout of a watchdog abort stays with the engine's attempt
  always_comb begin
    request_flags = req_q.esc.flags;
    request_flags.timeout = 1'b0;
  end

  always_comb begin
    done_in.result = '0;
    done_in.result.tp_route  = req_q.route;
    done_in.result.rob_idx   = req_q.esc.ctx.rob_idx;
    done_in.result.ret_slot  = req_q.esc.ctx.ret_slot;
    done_in.result.path      = PATH_SOFT;
    done_in.result.list_size = req_q.list_size;
    done_in.result.passes    = req_q.passes;
    done_in.result.erasures  = req_q.esc.erasures;
    done_in.result.flags     = request_flags;
    done_in.outcome          = OUTCOME_NONE;
    if (aborted_q) begin
      done_in.result.status = STATUS_ABORTED;
    end else begin
      done_in.result.flags.screened = request_flags.screened || screened_q;
      done_in.result.flags.retried  = request_flags.retried || poisoned_q;
      done_in.result.flags.poisoned = poisoned_q || stream_error_q;
      // A word poisoned before its selection (a flag from the load, the
      // deltas or the collector) has no codeword count. The release check
      // comes after the selection, so an error there keeps it.
      if (!(poisoned_q && select_q.parity_error)) done_in.result.tp_found = select_q.found;
      if (poisoned_q || stream_error_q) begin
        done_in.result.status = STATUS_FAILED;
        done_in.outcome       = OUTCOME_FAILED;
      end else begin
        if (release_mode_q && (recheck_q == '0)) begin
          done_in.result.status    = STATUS_OK;
          done_in.result.corrected = SYM_W'(select_q.length[0]);
          done_in.outcome          = OUTCOME_OK;
        end else begin
          done_in.result.status = STATUS_FAILED;
          done_in.outcome       = screened_q ? OUTCOME_SCREENED : OUTCOME_FAILED;
        end
      end
    end
  end

  assign done_fire = done_valid_q && release_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (clear) begin
      done_valid_q <= 1'b0;
    end else if (finish) begin
      done_valid_q <= 1'b1;
    end else if (done_fire) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) done_q <= done_in;
  end

  assign release_done_valid  = done_valid_q;
  assign release_done_result = done_q.result;
  assign word_ok       = done_fire && (done_q.outcome == OUTCOME_OK);
  assign word_screened = done_fire && (done_q.outcome == OUTCOME_SCREENED);
  assign word_failed   = done_fire && (done_q.outcome == OUTCOME_FAILED);

endmodule
