// Root search and Forney values of the errata locator, in stream order. The
// eight lanes start on stream indices 0 to 7 after set-up steps that raise
// each lane's point X to the power of every term, six of them or, for a word
// that one scan cycle covers, as many as n - k needs, then step eight
// indices per cycle, so the root count and every root's index are known when
// the scan ends and the word is offered to the correction stream. Roots leave
// one per cycle into a Horner evaluator of Omega beside the one pipelined
// inverter, and each value is written to the correction stream's root bank of
// the word as it comes out. Every root carries its bank through the Forney
// pipeline, which keeps Omega and the field of each bank, so the lanes take
// the next word in the last scan cycle while earlier roots are still on
// their way.
module cbt_chien
  import cbt_pkg::*;
#(
    // Root banks of the correction stream, and headers that can wait for it.
    // The defaults are the hard path's, so that a layout of the unit alone
    // is the one the block uses.
    parameter  int unsigned BANKS       = ROOT_BANKS,
    parameter  int unsigned HEADERS     = CHIEN_HEADERS,
    // Banks of eight roots for words of n <= 8, numbered after the full ones.
    // A search that names its own bank count takes none.
    parameter  int unsigned SHORT_BANKS = (BANKS == ROOT_BANKS) ? ROOT_SHORT_BANKS : 0,
    // The erasure guard on L
    parameter  bit          GUARD       = 1'b1,
    localparam int unsigned BANK_W      = $clog2(BANKS + SHORT_BANKS)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 kes_chien_valid,
    output logic                                 kes_chien_ready,
    input  errata_t                              kes_chien_locator,
    input  errata_eval_t                         kes_chien_evaluator,
    input  logic         [             NK_W-1:0] kes_chien_length,
    input  logic         [      ERASE_CNT_W-1:0] kes_chien_erasures,
    input  syndromes_t                           kes_chien_syndromes,
    input  word_ctx_t                            kes_chien_ctx,
    output logic                                 chien_correct_valid,
    input  logic                                 chien_correct_ready,
    output logic         [      BANK_W-1:0] chien_correct_bank,
    output logic                                 chien_correct_accepted,
    output logic         [             NK_W-1:0] chien_correct_count,
    output logic         [      ERASE_CNT_W-1:0] chien_correct_erasures,
    output syndromes_t                           chien_correct_syndromes,
    output word_ctx_t                            chien_correct_ctx,
    output logic                                 chien_correct_clear,
    output logic                                 chien_correct_root_valid,
    output logic         [      BANK_W-1:0] chien_correct_root_bank,
    output logic         [$clog2(NK_MAX)-1:0]    chien_correct_root_slot,
    output logic         [            POS_W-1:0] chien_correct_root_index,
    output logic                                 chien_correct_value_valid,
    output logic         [      BANK_W-1:0] chien_correct_value_bank,
    output logic         [$clog2(NK_MAX)-1:0]    chien_correct_value_slot,
    output gf_t                                  chien_correct_value,
    input  logic                                 correct_chien_release_valid,
    input  logic         [      BANK_W-1:0] correct_chien_release_bank,
    output logic                                 parity_error
);

  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TERMS = NK_MAX + 1;
  localparam int unsigned COL_X = TERMS;
  localparam int unsigned COLS = TERMS + 1;
  localparam int unsigned INIT_STEPS = $clog2(TERMS);
  localparam int unsigned CHAIN_THIRD = (NK_MAX + 2) / 3;
  localparam int unsigned SLOT_W = $clog2(NK_MAX);
  localparam int unsigned BLOCK_DEPTH = 4;
  localparam int unsigned HORNER_STAGES = NK_MAX - 1;
  localparam int unsigned EXP_STAGES = SYM_W;
  localparam int unsigned DEN_STAGE = EXP_STAGES + 1;
  localparam int unsigned INV_LATENCY = cbt_gf_pkg::GF_INV_LATENCY;
  localparam int unsigned INV_FEED = HORNER_STAGES - INV_LATENCY;
  localparam int unsigned HIT_W = $clog2(LANES + 1);
  localparam int unsigned HEADER_W = (HEADERS > 1) ? $clog2(HEADERS) : 1;
  localparam int unsigned HELD_W = $clog2(HEADERS + 1);
  localparam int unsigned ALL_BANKS = BANKS + SHORT_BANKS;
  localparam int unsigned SHORT_SLOTS = (SHORT_BANKS > 0) ? SHORT_BANKS : 1;
  localparam int unsigned SHORT_W = (SHORT_SLOTS > 1) ? $clog2(SHORT_SLOTS) : 1;
  localparam int unsigned FULL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  // Bank and header arrays are read through views padded to every value of
  // their index, so that no read can pass the end of an array
  localparam int unsigned BANK_SPAN = 1 << BANK_W;
  localparam int unsigned HEADER_SPAN = 1 << HEADER_W;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_INIT = 2'd1,
    ST_SCAN = 2'd2
  } state_e;

  // Header fields known at the load. Every field that steers the word, goes
  // into its record or moves a pointer or credit is held in flops. The RAM
  // holds the syndromes and the profile fields that only shape the decode,
  // which a parity error may corrupt because it then poisons the word.
  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [ERASE_CNT_W-1:0] erasures;
    logic [SEQ_W-1:0]       seq;
    logic [ROB_IDX_W-1:0]   rob_idx;
    logic [RET_SLOT_W-1:0]  ret_slot;
    logic [HARD_SLOT_W-1:0] hard_slot;
    logic [TAG_W-1:0]       tag;
    logic [CW_IDX_W-1:0]    cw_index;
    logic [COPY_W-1:0]      copies;
    logic                   length_error;
    logic                   incomplete;
    logic                   poisoned;
    logic [PROF_IDX_W-1:0]  index;
    logic [NK_W-1:0]        nk;
    logic [T_W-1:0]         t;
    logic [POS_W-1:0]       n;
    logic [POS_W-1:0]       k;
    logic [DEPTH_W-1:0]     depth;
    logic [TP_ETA_W-1:0]    tp_eta;
    logic [LIST_W-1:0]      max_list;
    logic                   ext_en;
    logic                   erase_en;
    logic [ERASE_MAX_W-1:0] erase_max;
  } header_route_t;

  typedef struct packed {
    syndromes_t                   syndromes;
    logic [NK_MAX-1:0][SYM_W-1:0] roots;
    gf_red_t                      red;
    gf_t                          alpha_fcr;
    gf_t                          alpha_1mfcr;
    gf_t                          alpha_top;
    logic [SYM_W-1:0]             poly;
    logic [SYM_W-1:0]             fcr;
    logic [BUDGET_W-1:0]          budget;
    logic                         stop_rule;
    logic                         overload;
    logic [BETA_W-1:0]            beta;
  } header_shape_t;

  // One block of the scan with at least one root
  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [LANES-1:0]            mask;
    logic [POS_W-1:0]            index;
    logic [LANES-1:0][SYM_W-1:0] point;
    logic [LANES-1:0][SYM_W-1:0] odd;
  } block_t;

  // Multiply by alpha^-1: a right shift, folding in p(x) when bit 0 is set
  function automatic gf_t times_alpha_inv(input gf_t value, input gf_t fold);
    return {1'b0, value[SYM_W-1:1]} ^ (value[0] ? fold : '0);
  endfunction

  // alpha_top times alpha^-steps, the point of stream index steps
  function automatic gf_t point_of(input gf_t top, input gf_t fold, input int unsigned steps);
    gf_t point;
    point = top;
    for (int unsigned i = 0; i < LANES - 1; i++) begin
      if (i < steps) begin
        point = times_alpha_inv(point, fold);
      end
    end
    return point;
  endfunction

  // Last set-up step of a word. A word of n <= 8 needs no scan factors, so
  // its steps stop once every column up to n - k has its power of X.
  function automatic logic [2:0] init_last_of(input logic [POS_W-1:0] n,
                                              input logic [NK_W-1:0] nk);
    logic [2:0] last;
    last = 3'(INIT_STEPS - 1);
    if (n <= POS_W'(LANES)) begin
      last = '0;
      for (int unsigned b = 1; b < INIT_STEPS; b++) begin
        if ((nk >> b) != '0) begin
          last = 3'(b);
        end
      end
    end
    return last;
  endfunction

  // Exponent of X beside P(X) in the Forney denominator, FCR - 1 + 32 -
  // (n - k) mod 255, because the odd columns sum to X^(n-k-1) Psi'(X^-1)
  function automatic gf_t exponent_of(input gf_t fcr, input logic [NK_W-1:0] nk);
    logic [9:0] sum;
    sum = 10'(fcr) + 10'(NK_MAX - 1 + 255) - 10'(nk);
    if (sum >= 10'(510)) begin
      sum = sum - 10'(510);
    end else if (sum >= 10'(255)) begin
      sum = sum - 10'(255);
    end
    return SYM_W'(sum);
  endfunction

  state_e                                    state_q;
  logic         [                   2:0]     step_q;
  logic         [                   2:0]     init_last_q;
  logic                                      load;

  // Word of the scan
  gf_red_t                                   red_q;
  gf_t                                       alpha_inv_q;
  logic         [             POS_W-1:0]     n_q;
  logic         [              NK_W-1:0]     nk_q;
  logic                                      erase_en_q;
  logic         [       ERASE_MAX_W-1:0]     erase_max_q;
  logic         [              NK_W-1:0]     length_q;
  logic         [       ERASE_CNT_W-1:0]     erasures_q;
  logic                                      high_clear_q;
  logic                                      locator_ok_q;
  logic                                      locator_ok_d;
  errata_t                                   locator_aligned;
  logic                                      locator_high_clear;

  // Forney constants of each bank's word. A short bank keeps the first
  // eight coefficients of Omega, because the rest are 0 for n <= 8.
  errata_eval_t                              omega_q       [BANKS];
  gf_t                                       omega_short_q [SHORT_SLOTS][LANES];
  errata_eval_t                              omega_bank    [BANK_SPAN];
  logic         [             SYM_W-1:0]     exponent_q    [ALL_BANKS];
  logic         [             SYM_W-1:0]     exponent_bank [BANK_SPAN];
  gf_red_t                                   bank_red_q    [ALL_BANKS];
  gf_red_t                                   bank_red      [BANK_SPAN];

  // Banks of the correction stream, and roots of each bank still short of
  // their value
  logic         [        ALL_BANKS-1:0]      bank_busy_q;
  logic         [           FULL_W-1:0]      full_next_q;
  logic         [          SHORT_W-1:0]      short_next_q;
  logic                                      short_word;
  logic         [           BANK_W-1:0]      full_bank;
  logic         [           BANK_W-1:0]      short_bank;
  logic         [           BANK_W-1:0]      bank_next;
  logic         [           BANK_W-1:0]      bank_q;
  logic         [              NK_W-1:0]     pending_q     [ALL_BANKS];
  logic         [        BANK_SPAN-1:0]      bank_busy;
  logic         [              NK_W-1:0]     pending_bank  [BANK_SPAN];
  logic                                      full_free;
  logic                                      short_free;
  logic                                      bank_free;
  logic                                      clear_q;

  // Lanes
  gf_t                                       power_q       [TERMS];
  gf_t                                       power_d       [TERMS];
  gf_t                                       base_q        [LANES];
  gf_t                                       lane_q        [LANES] [COLS];
  logic         [             LANES-1:0]     lane_hit;
  gf_t                                       lane_odd      [LANES];

  // Scan
  logic         [             POS_W-1:0]     scan_index_q;
  logic         [             POS_W-1:0]     scan_left_q;
  logic                                      scan_last;
  logic                                      scan_go;
  logic                                      scan_advance;
  logic                                      scan_end;
  logic                                      reload;
  logic         [             HIT_W-1:0]     hit_count;
  logic         [              NK_W-1:0]     found_q;
  logic         [              NK_W-1:0]     found_d;

  // Headers, from the load until the correction stream takes them
  header_route_t                             header_route_in;
  header_route_t                             header_route_q[HEADERS];
  header_route_t                             header_route_view[HEADER_SPAN];
  logic                                      header_accepted_view[HEADER_SPAN];
  logic         [              NK_W-1:0]     header_count_view[HEADER_SPAN];
  header_route_t                             header_route;
  header_shape_t                             header_shape_in;
  header_shape_t                             header_shape;
  logic                                      header_read;
  logic                                      header_fetch;
  logic                                      header_reread;
  logic                                      header_read_q;
  logic                                      header_fetched_q;
  logic                                      header_checked_q;
  logic                                      header_retried_q;
  logic                                      header_parity;
  logic                                      header_error;
  logic                                      header_poison_q;
  logic                                      parity_error_q;
  logic                                      header_accepted_q[HEADERS];
  logic         [              NK_W-1:0]     header_count_q[HEADERS];
  logic         [          HEADER_W-1:0]     header_load_ptr_q;
  logic         [          HEADER_W-1:0]     header_scan_ptr_q;
  logic         [          HEADER_W-1:0]     header_take_ptr_q;
  logic         [            HELD_W-1:0]     header_held_q;
  logic         [            HELD_W-1:0]     header_ready_q;
  logic                                      header_room;
  logic                                      header_take;

  // Blocks with roots and the serializer
  block_t                                    block_in;
  block_t                                    block;
  logic                                      block_push;
  logic                                      block_push_ready;
  logic                                      block_valid;
  logic                                      block_pop;
  logic         [$clog2(BLOCK_DEPTH+1)-1:0] block_count;
  logic         [             LANES-1:0]     served_mask_q;
  logic         [             LANES-1:0]     pending;
  logic         [             LANES-1:0]     pending_rest;
  logic         [            LANE_W-1:0]     serve_lane;
  logic                                      serve_root;
  logic         [              NK_W-1:0]     served_q      [ALL_BANKS];
  logic         [              NK_W-1:0]     served_bank   [BANK_SPAN];

  logic                                      root_valid_q;
  logic         [       BANK_W-1:0]     root_bank_q;
  logic         [            SLOT_W-1:0]     root_slot_q;
  logic         [             POS_W-1:0]     root_index_q;
  gf_t                                       root_point_q;
  gf_t                                       root_odd_q;

  // Forney
  logic                                      horner_valid_q[1:HORNER_STAGES];
  logic         [       BANK_W-1:0]     horner_bank_q [1:HORNER_STAGES];
  logic         [            SLOT_W-1:0]     horner_slot_q [1:HORNER_STAGES];
  gf_t                                       horner_point_q[1:HORNER_STAGES];
  gf_t                                       horner_acc_q  [1:HORNER_STAGES];
  gf_t                                       horner_product[1:HORNER_STAGES];
  gf_t                                       exp_acc_q     [1:EXP_STAGES];
  gf_t                                       exp_base_q    [1:EXP_STAGES];
  gf_t                                       exp_odd_q     [1:EXP_STAGES];
  gf_t                                       exp_product   [2:EXP_STAGES];
  gf_t                                       den_q         [DEN_STAGE:INV_FEED];
  gf_t                                       den_product;
  // Inverter status, read by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      inv_valid;
  gf_red_t                                   inv_red;
  logic         [            SLOT_W-1:0]     inv_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t                                       inv_value;
  gf_t                                       error_value;
  logic                                      value_valid_q;
  logic         [       BANK_W-1:0]     value_bank_q;
  logic         [            SLOT_W-1:0]     value_slot_q;
  gf_t                                       value_q;

  // The lanes take the next word in the last scan cycle when that cycle is
  // sure to advance. The test reads only flops (a free entry in the block
  // queue), because the serializer's pop already depends on the load.
  always_comb begin
    full_bank                = '0;
    full_bank[FULL_W-1:0]    = full_next_q;
  end

  assign short_bank      = BANK_W'(BANKS + 32'(short_next_q));
  assign full_free       = !bank_busy[full_bank] && (pending_bank[full_bank] == '0);
  assign short_free      = (SHORT_BANKS > 0) && !bank_busy[short_bank]
      && (pending_bank[short_bank] == '0);
  assign short_word      = (SHORT_BANKS > 0) && (kes_chien_ctx.hdr.prof.user.n <= POS_W'(LANES));
  assign bank_next       = short_word ? short_bank : full_bank;
  assign bank_free       = short_word ? short_free : full_free;
  assign reload          = (state_q == ST_SCAN) && scan_last
      && (block_count != $bits(block_count)'(BLOCK_DEPTH));
  assign kes_chien_ready = bank_free && header_room && ((state_q == ST_IDLE) || reload);
  assign load            = kes_chien_ready && kes_chien_valid;

  // Scan state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q  <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (load) begin
            state_q <= ST_INIT;
            step_q  <= '0;
          end
        end
        ST_INIT: begin
          if (step_q == init_last_q) begin
            state_q <= ST_SCAN;
          end
          step_q <= step_q + 1'b1;
        end
        ST_SCAN: begin
          if (scan_end) begin
            state_q <= load ? ST_INIT : ST_IDLE;
            step_q  <= '0;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      red_q       <= kes_chien_ctx.hdr.prof.red;
      alpha_inv_q <= {1'b1, kes_chien_ctx.hdr.prof.user.poly[SYM_W-1:1]};
      n_q         <= kes_chien_ctx.hdr.prof.user.n;
      nk_q        <= kes_chien_ctx.hdr.prof.nk;
      erase_en_q  <= kes_chien_ctx.hdr.prof.user.erase_en;
      erase_max_q <= kes_chien_ctx.hdr.prof.user.erase_max;
      length_q    <= kes_chien_length;
      erasures_q  <= kes_chien_erasures;
      high_clear_q <= locator_high_clear;
      init_last_q <= init_last_of(kes_chien_ctx.hdr.prof.user.n, kes_chien_ctx.hdr.prof.nk);
    end
  end

  // Locator aligned to n - k, so that column u takes Psi_(n-k-u). The terms
  // are padded to every value of the 6-bit index. Terms past n - k would be
  // lost, so the load notes whether all of them are 0.
  always_comb begin
    logic [(1 << NK_W)-1:0][SYM_W-1:0] padded;
    padded             = '0;
    padded[NK_MAX:0]   = kes_chien_locator;
    locator_aligned    = '0;
    for (int unsigned c = 0; c < TERMS; c++) begin
      if (NK_W'(c) <= kes_chien_ctx.hdr.prof.nk) begin
        locator_aligned[c] = padded[kes_chien_ctx.hdr.prof.nk - NK_W'(c)];
      end
    end
    locator_high_clear = 1'b1;
    for (int unsigned c = 0; c < TERMS; c++) begin
      if (NK_W'(c) > kes_chien_ctx.hdr.prof.nk && kes_chien_locator[c] != '0) begin
        locator_high_clear = 1'b0;
      end
    end
  end

  // Forney constants, kept until the bank's last value is out
  always_ff @(posedge clk) begin
    if (load) begin
      bank_red_q[bank_next] <= kes_chien_ctx.hdr.prof.red;
      exponent_q[bank_next] <= exponent_of(kes_chien_ctx.hdr.prof.user.fcr,
                                           kes_chien_ctx.hdr.prof.nk);
    end
    if (load && !short_word) begin
      omega_q[full_next_q] <= kes_chien_evaluator;
    end
    if (load && short_word) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        omega_short_q[short_next_q][i] <= kes_chien_evaluator[i];
      end
    end
  end

  // Bank views. Omega of a short bank is padded with zeros, and a bank
  // number past the last bank reads zeros.
  always_comb begin
    bank_busy = '0;
    for (int unsigned b = 0; b < BANK_SPAN; b++) begin
      omega_bank[b]    = '0;
      exponent_bank[b] = '0;
      bank_red[b]      = '0;
      pending_bank[b]  = '0;
      served_bank[b]   = '0;
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      omega_bank[b] = omega_q[b];
    end
    for (int unsigned b = BANKS; b < ALL_BANKS; b++) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        omega_bank[b][i] = omega_short_q[b-BANKS][i];
      end
    end
    for (int unsigned b = 0; b < ALL_BANKS; b++) begin
      bank_busy[b]     = bank_busy_q[b];
      exponent_bank[b] = exponent_q[b];
      bank_red[b]      = bank_red_q[b];
      pending_bank[b]  = pending_q[b];
      served_bank[b]   = served_q[b];
    end
  end

  // Banks in turn, the short ones for words of n <= 8 and the full ones for
  // the rest. A bank is taken again once the correction stream has released
  // it and every root of its last word has its value, because a word the
  // stream does not correct can be released before then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q  <= '0;
      full_next_q  <= '0;
      short_next_q <= '0;
      bank_q       <= '0;
      clear_q      <= 1'b0;
    end else begin
      clear_q <= load;
      if (correct_chien_release_valid) begin
        bank_busy_q[correct_chien_release_bank] <= 1'b0;
      end
      if (load) begin
        bank_busy_q[bank_next] <= 1'b1;
        bank_q                 <= bank_next;
      end
      if (load && !short_word) begin
        full_next_q <= (full_next_q == FULL_W'(BANKS - 1)) ? '0 : full_next_q + 1'b1;
      end
      if (load && short_word) begin
        short_next_q <= (short_next_q == SHORT_W'(SHORT_SLOTS - 1)) ? '0 : short_next_q + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < ALL_BANKS; b++) begin : g_pending
    logic [NK_W-1:0] found_here;
    logic            value_here;

    assign found_here = (block_push && block_push_ready && bank_q == BANK_W'(b))
        ? NK_W'(hit_count) : '0;
    assign value_here = value_valid_q && (value_bank_q == BANK_W'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[b] <= '0;
      end else if (found_here != '0 || value_here) begin
        pending_q[b] <= pending_q[b] + found_here - NK_W'(value_here);
      end
    end
  end

  // Locator acceptance: the erasure limit, 2L - f within n - k, the erasure
  // guard if on (L at most n - k - 2 once f >= 1) and a degree of exactly L.
  // Lane 0 still holds the aligned locator in the first set-up step, with
  // Psi_j in column n - k - j.
  always_comb begin
    logic [NK_W+ERASE_CNT_W-1:0] reach;
    logic [NK_W-1:0]             top_column;
    reach        = (NK_W + ERASE_CNT_W)'(nk_q) + (NK_W + ERASE_CNT_W)'(erasures_q);
    top_column   = nk_q - length_q;
    locator_ok_d = (length_q <= nk_q) && high_clear_q
        && ((NK_W + ERASE_CNT_W)'({length_q, 1'b0}) <= reach)
        && !(GUARD && erasures_q != '0
             && (NK_W + 1)'(length_q) + (NK_W + 1)'(2) > (NK_W + 1)'(nk_q))
        && !(erase_en_q
             && erasures_q > ERASE_CNT_W'(erase_max_q));
    for (int unsigned c = 0; c < TERMS; c++) begin
      if (NK_W'(c) == top_column && lane_q[0][c] == '0) begin
        locator_ok_d = 1'b0;
      end
      if (NK_W'(c) < top_column && lane_q[0][c] != '0) begin
        locator_ok_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_INIT && step_q == '0) begin
      locator_ok_q <= locator_ok_d;
    end
  end

  // Scan steps alpha^(-8u) for term u. The chain of alpha^-1 steps runs in
  // thirds of at most 11 links, because 16 links in one set-up cycle missed
  // the clock in synthesis, and three squarings follow.
  always_comb begin
    gf_t chain;
    chain = '0;
    for (int unsigned u = 0; u < TERMS; u++) begin
      power_d[u] = power_q[u];
    end
    if (step_q == 3'd0) begin
      chain      = 8'h01;
      power_d[0] = 8'h01;
      for (int unsigned u = 1; u <= CHAIN_THIRD; u++) begin
        chain      = times_alpha_inv(chain, alpha_inv_q);
        power_d[u] = chain;
      end
    end else if (step_q == 3'd1) begin
      chain = power_q[CHAIN_THIRD];
      for (int unsigned u = CHAIN_THIRD + 1; u <= 2 * CHAIN_THIRD; u++) begin
        chain      = times_alpha_inv(chain, alpha_inv_q);
        power_d[u] = chain;
      end
    end else if (step_q == 3'd2) begin
      chain = power_q[2*CHAIN_THIRD];
      for (int unsigned u = 2 * CHAIN_THIRD + 1; u <= NK_MAX; u++) begin
        chain      = times_alpha_inv(chain, alpha_inv_q);
        power_d[u] = chain;
      end
    end else begin
      for (int unsigned u = 0; u < TERMS; u++) begin
        power_d[u] = cbt_gf_pkg::gf_sq_f(power_q[u], red_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_INIT) begin
      power_q <= power_d;
    end
  end

  // Lanes. Column u of lane m holds Psi_(n-k-u) X^u for the lane's point X,
  // so the columns sum to X^(n-k) Psi(X^-1), and column COL_X holds X itself.
  // Set-up step b multiplies the columns whose u has bit b set by X^(2^b).
  for (genvar m = 0; m < LANES; m++) begin : g_lane
    gf_t lane_d[COLS];
    logic lane_live;

    // Point of stream index m, X = alpha^(n-1-m)
    always_ff @(posedge clk) begin
      if (load) begin
        base_q[m] <= point_of(kes_chien_ctx.hdr.prof.alpha_top,
                              {1'b1, kes_chien_ctx.hdr.prof.user.poly[SYM_W-1:1]}, m);
      end else if (state_q == ST_INIT) begin
        base_q[m] <= cbt_gf_pkg::gf_sq_f(base_q[m], red_q);
      end
    end

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic column_step;
      gf_t  product;

      if (c == COL_X) begin : g_point_step
        assign column_step = (step_q == 3'd0);
      end else begin : g_term_step
        assign column_step = ((c >> step_q) & 1) != 0;
      end

      if (c == 0) begin : g_constant
        assign product = lane_q[m][c];
      end else begin : g_multiply
        gf_t factor;

        if (c == COL_X) begin : g_point
          assign factor = (state_q == ST_INIT) ? base_q[m] : power_q[1];
        end else begin : g_term
          assign factor = (state_q == ST_INIT) ? base_q[m] : power_q[c];
        end

        cbt_gf_mul u_gf_mul (
            .a_in       (lane_q[m][c]),
            .b_in       (factor),
            .red_in     (red_q),
            .product_out(product)
        );
      end

      if (c == COL_X) begin : g_point_load
        assign lane_d[c] = load ? 8'h01 : product;
      end else begin : g_term_load
        assign lane_d[c] = load ? locator_aligned[c] : product;
      end

      always_ff @(posedge clk) begin
        if (load || scan_advance || (state_q == ST_INIT && column_step)) begin
          lane_q[m][c] <= lane_d[c];
        end
      end
    end

    // Evaluation; lanes at or past index n never hit
    assign lane_live = (scan_left_q > POS_W'(m));

    always_comb begin
      gf_t sum;
      gf_t odd;
      sum = '0;
      odd = '0;
      for (int unsigned u = 0; u < TERMS; u++) begin
        sum ^= lane_q[m][u];
        if (u % 2 == 1) begin
          odd ^= lane_q[m][u];
        end
      end
      lane_odd[m] = odd;
      lane_hit[m] = (sum == '0) && lane_live && locator_ok_q;
    end
  end

  // Scan position. A block with roots waits while the block queue is full.
  assign scan_last    = (scan_left_q <= POS_W'(LANES));
  assign scan_go      = (state_q == ST_SCAN);
  assign block_push   = scan_go && (lane_hit != '0);
  assign scan_advance = scan_go && ((lane_hit == '0) || block_push_ready);
  assign scan_end     = scan_advance && scan_last;

  always_ff @(posedge clk) begin
    if (state_q == ST_INIT && step_q == '0) begin
      scan_index_q <= '0;
      scan_left_q  <= n_q;
    end else if (scan_advance) begin
      scan_index_q <= scan_index_q + POS_W'(LANES);
      scan_left_q  <= scan_left_q - POS_W'(LANES);
    end
  end

  always_comb begin
    hit_count = '0;
    for (int unsigned m = 0; m < LANES; m++) begin
      hit_count = hit_count + HIT_W'(lane_hit[m]);
    end
  end

  assign found_d = found_q + NK_W'(hit_count);

  always_ff @(posedge clk) begin
    if (load) begin
      found_q <= '0;
    end else if (scan_advance) begin
      found_q <= found_d;
    end
  end

  // Headers in load order. A word's entry is written at its load and offered
  // once its scan has counted every root, so the lanes can run several words
  // ahead of the correction stream while their roots are still in the Forney
  // pipeline.
  assign header_room = (header_held_q != HELD_W'(HEADERS));
  assign header_take = chien_correct_valid && chien_correct_ready;

  function automatic logic [HEADER_W-1:0] header_next(input logic [HEADER_W-1:0] pointer);
    return (pointer == HEADER_W'(HEADERS - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_load_ptr_q <= '0;
      header_scan_ptr_q <= '0;
      header_take_ptr_q <= '0;
      header_held_q     <= '0;
      header_ready_q    <= '0;
    end else begin
      if (load) begin
        header_load_ptr_q <= header_next(header_load_ptr_q);
      end
      if (scan_end) begin
        header_scan_ptr_q <= header_next(header_scan_ptr_q);
      end
      if (header_take) begin
        header_take_ptr_q <= header_next(header_take_ptr_q);
      end
      if (load != header_take) begin
        header_held_q <= load ? header_held_q + 1'b1 : header_held_q - 1'b1;
      end
      if (scan_end != header_take) begin
        header_ready_q <= scan_end ? header_ready_q + 1'b1 : header_ready_q - 1'b1;
      end
    end
  end

  // Header entries, split at the load
  always_comb begin
    header_route_in.bank         = bank_next;
    header_route_in.erasures     = kes_chien_erasures;
    header_route_in.seq          = kes_chien_ctx.seq;
    header_route_in.rob_idx      = kes_chien_ctx.rob_idx;
    header_route_in.ret_slot     = kes_chien_ctx.ret_slot;
    header_route_in.hard_slot    = kes_chien_ctx.hard_slot;
    header_route_in.tag          = kes_chien_ctx.hdr.tag;
    header_route_in.cw_index     = kes_chien_ctx.hdr.cw_index;
    header_route_in.copies       = kes_chien_ctx.hdr.copies;
    header_route_in.length_error = kes_chien_ctx.hdr.length_error;
    header_route_in.incomplete   = kes_chien_ctx.hdr.incomplete;
    header_route_in.poisoned     = kes_chien_ctx.hdr.poisoned;
    header_route_in.index        = kes_chien_ctx.hdr.prof.index;
    header_route_in.nk           = kes_chien_ctx.hdr.prof.nk;
    header_route_in.t            = kes_chien_ctx.hdr.prof.t;
    header_route_in.n            = kes_chien_ctx.hdr.prof.user.n;
    header_route_in.k            = kes_chien_ctx.hdr.prof.user.k;
    header_route_in.depth        = kes_chien_ctx.hdr.prof.user.depth;
    header_route_in.tp_eta       = kes_chien_ctx.hdr.prof.user.tp_eta;
    header_route_in.max_list     = kes_chien_ctx.hdr.prof.user.max_list;
    header_route_in.ext_en       = kes_chien_ctx.hdr.prof.user.ext_en;
    header_route_in.erase_en     = kes_chien_ctx.hdr.prof.user.erase_en;
    header_route_in.erase_max    = kes_chien_ctx.hdr.prof.user.erase_max;

    header_shape_in.syndromes    = kes_chien_syndromes;
    header_shape_in.roots        = kes_chien_ctx.hdr.prof.roots;
    header_shape_in.red          = kes_chien_ctx.hdr.prof.red;
    header_shape_in.alpha_fcr    = kes_chien_ctx.hdr.prof.alpha_fcr;
    header_shape_in.alpha_1mfcr  = kes_chien_ctx.hdr.prof.alpha_1mfcr;
    header_shape_in.alpha_top    = kes_chien_ctx.hdr.prof.alpha_top;
    header_shape_in.poly         = kes_chien_ctx.hdr.prof.user.poly;
    header_shape_in.fcr          = kes_chien_ctx.hdr.prof.user.fcr;
    header_shape_in.budget       = kes_chien_ctx.hdr.prof.user.budget;
    header_shape_in.stop_rule    = kes_chien_ctx.hdr.prof.user.stop_rule;
    header_shape_in.overload     = kes_chien_ctx.hdr.prof.user.overload;
    header_shape_in.beta         = kes_chien_ctx.hdr.prof.user.beta;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      header_route_q[header_load_ptr_q] <= header_route_in;
    end
  end

  // Header views, padded past the last entry
  always_comb begin
    for (int unsigned h = 0; h < HEADER_SPAN; h++) begin
      header_route_view[h]    = '0;
      header_accepted_view[h] = 1'b0;
      header_count_view[h]    = '0;
    end
    for (int unsigned h = 0; h < HEADERS; h++) begin
      header_route_view[h]    = header_route_q[h];
      header_accepted_view[h] = header_accepted_q[h];
      header_count_view[h]    = header_count_q[h];
    end
  end

  assign header_route = header_route_view[header_take_ptr_q];

  // The read register holds the shape of the entry at the take pointer. It
  // is read the cycle after that entry's load, or in the cycle its
  // predecessor is taken, and is offered from the cycle after its parity is
  // seen, because the parity tree would otherwise sit in front of the
  // correction stream's read address. A first parity error reads the entry
  // again. A second one poisons the word.
  assign header_fetch     = (header_take || !header_fetched_q)
      && (header_held_q > (header_take ? HELD_W'(1) : '0));
  assign header_error     = header_read_q && header_parity;
  assign header_reread    = header_error && !header_retried_q;
  assign header_read      = header_fetch || header_reread;

  if (HEADERS > 1) begin : g_shape_ram
    logic [HEADER_W-1:0] header_take_next;

    assign header_take_next = header_take ? header_next(header_take_ptr_q) : header_take_ptr_q;

    cbt_ram_1r1w #(
        .WIDTH($bits(header_shape_t)),
        .DEPTH(HEADERS)
    ) u_header_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (load),
        .write_address(header_load_ptr_q),
        .write_data   (header_shape_in),
        .read_enable  (header_read),
        .read_address (header_take_next),
        .read_data    (header_shape),
        .parity_error (header_parity),
        .clear        (1'b0)
    );
  end else begin : g_shape_flops
    // One entry is written only while the header is empty, so flops serve
    header_shape_t header_shape_q;

    always_ff @(posedge clk) begin
      if (load) begin
        header_shape_q <= header_shape_in;
      end
    end

    assign header_shape  = header_shape_q;
    assign header_parity = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_read_q    <= 1'b0;
      header_fetched_q <= 1'b0;
      header_checked_q <= 1'b0;
      header_retried_q <= 1'b0;
      header_poison_q  <= 1'b0;
      parity_error_q   <= 1'b0;
    end else begin
      header_read_q  <= header_read;
      parity_error_q <= header_error;
      if (header_fetch) begin
        header_fetched_q <= 1'b1;
        header_retried_q <= 1'b0;
      end else if (header_take) begin
        header_fetched_q <= 1'b0;
      end
      if (header_reread) begin
        header_retried_q <= 1'b1;
      end
      if (header_read) begin
        header_checked_q <= 1'b0;
      end else if (header_read_q) begin
        header_checked_q <= 1'b1;
      end else if (header_take) begin
        header_checked_q <= 1'b0;
      end
      if (header_read_q && !header_reread) begin
        header_poison_q <= header_error;
      end
    end
  end

  assign parity_error = parity_error_q;

  always_ff @(posedge clk) begin
    if (scan_end) begin
      header_count_q[header_scan_ptr_q] <= found_d;
    end
  end

  // Cleared at the load, so that an entry never pairs a stale acceptance
  // with a new word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_accepted_q <= '{default: 1'b0};
    end else begin
      if (load) begin
        header_accepted_q[header_load_ptr_q] <= 1'b0;
      end
      if (scan_end) begin
        header_accepted_q[header_scan_ptr_q] <= locator_ok_q && (found_d == length_q);
      end
    end
  end

  assign chien_correct_valid     = (header_ready_q != '0) && header_checked_q;
  assign chien_correct_bank      = header_route.bank;
  assign chien_correct_accepted  = header_accepted_view[header_take_ptr_q];
  assign chien_correct_count     = header_count_view[header_take_ptr_q];
  assign chien_correct_erasures  = header_route.erasures;
  assign chien_correct_syndromes = header_shape.syndromes;

  always_comb begin
    chien_correct_ctx.seq                      = header_route.seq;
    chien_correct_ctx.rob_idx                  = header_route.rob_idx;
    chien_correct_ctx.ret_slot                 = header_route.ret_slot;
    chien_correct_ctx.hard_slot                = header_route.hard_slot;
    chien_correct_ctx.hdr.tag                  = header_route.tag;
    chien_correct_ctx.hdr.cw_index             = header_route.cw_index;
    chien_correct_ctx.hdr.copies               = header_route.copies;
    chien_correct_ctx.hdr.length_error         = header_route.length_error;
    chien_correct_ctx.hdr.incomplete           = header_route.incomplete;
    chien_correct_ctx.hdr.poisoned             = header_route.poisoned || header_poison_q;
    chien_correct_ctx.hdr.prof.index           = header_route.index;
    chien_correct_ctx.hdr.prof.nk              = header_route.nk;
    chien_correct_ctx.hdr.prof.t               = header_route.t;
    chien_correct_ctx.hdr.prof.user.n          = header_route.n;
    chien_correct_ctx.hdr.prof.user.k          = header_route.k;
    chien_correct_ctx.hdr.prof.user.depth      = header_route.depth;
    chien_correct_ctx.hdr.prof.user.tp_eta     = header_route.tp_eta;
    chien_correct_ctx.hdr.prof.user.max_list   = header_route.max_list;
    chien_correct_ctx.hdr.prof.user.ext_en     = header_route.ext_en;
    chien_correct_ctx.hdr.prof.user.erase_en   = header_route.erase_en;
    chien_correct_ctx.hdr.prof.user.erase_max  = header_route.erase_max;
    chien_correct_ctx.hdr.prof.roots           = header_shape.roots;
    chien_correct_ctx.hdr.prof.red             = header_shape.red;
    chien_correct_ctx.hdr.prof.alpha_fcr       = header_shape.alpha_fcr;
    chien_correct_ctx.hdr.prof.alpha_1mfcr     = header_shape.alpha_1mfcr;
    chien_correct_ctx.hdr.prof.alpha_top       = header_shape.alpha_top;
    chien_correct_ctx.hdr.prof.user.poly       = header_shape.poly;
    chien_correct_ctx.hdr.prof.user.fcr        = header_shape.fcr;
    chien_correct_ctx.hdr.prof.user.budget     = header_shape.budget;
    chien_correct_ctx.hdr.prof.user.stop_rule  = header_shape.stop_rule;
    chien_correct_ctx.hdr.prof.user.overload   = header_shape.overload;
    chien_correct_ctx.hdr.prof.user.beta       = header_shape.beta;
  end

  // Blocks with roots
  always_comb begin
    block_in.bank  = bank_q;
    block_in.mask  = lane_hit;
    block_in.index = scan_index_q;
    for (int unsigned m = 0; m < LANES; m++) begin
      block_in.point[m] = lane_q[m][COL_X];
      block_in.odd[m]   = lane_odd[m];
    end
  end

  cbt_fifo #(
      .WIDTH($bits(block_t)),
      .DEPTH(BLOCK_DEPTH)
  ) u_block_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_push),
      .in_ready (block_push_ready),
      .in_data  (block_in),
      .out_valid(block_valid),
      .out_ready(block_pop),
      .out_data (block),
      .count    (block_count),
      .clear    (1'b0)
  );

  // Serializer, lowest lane first, which is stream order
  assign pending      = block_valid ? (block.mask & ~served_mask_q) : '0;
  assign pending_rest = pending & (pending - 1'b1);
  // No root leaves in a load cycle, so that the root bank port can name the
  // restarted bank in the cycle after
  assign serve_root   = (pending != '0) && !load;
  assign block_pop    = serve_root && (pending_rest == '0);

  always_comb begin
    serve_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (pending[lane]) begin
        serve_lane = LANE_W'(lane);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_mask_q <= '0;
    end else if (block_pop) begin
      served_mask_q <= '0;
    end else if (serve_root) begin
      served_mask_q <= served_mask_q | (LANES'(1) << serve_lane);
    end
  end

  // Root number within the word. A bank restarts its count at the load, when
  // none of its roots are left in the queue.
  for (genvar b = 0; b < ALL_BANKS; b++) begin : g_served
    always_ff @(posedge clk) begin
      if (load && bank_next == BANK_W'(b)) begin
        served_q[b] <= '0;
      end else if (serve_root && block.bank == BANK_W'(b)) begin
        served_q[b] <= served_q[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q <= 1'b0;
    end else begin
      root_valid_q <= serve_root;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_root) begin
      root_bank_q  <= block.bank;
      root_slot_q  <= SLOT_W'(served_bank[block.bank]);
      root_index_q <= block.index + POS_W'(serve_lane);
      root_point_q <= block.point[serve_lane];
      root_odd_q   <= block.odd[serve_lane];
    end
  end

  // The bank's counters restart with the word, and the root bank port names
  // it in that cycle. The previous word of the bank was released and its last
  // value written before this load.
  assign chien_correct_clear      = clear_q;
  assign chien_correct_root_valid = root_valid_q;
  assign chien_correct_root_bank  = clear_q ? bank_q : root_bank_q;
  assign chien_correct_root_slot  = root_slot_q;
  assign chien_correct_root_index = root_index_q;

  // Forney. With R(X) = X^31 Omega(X^-1) and the odd columns P(X) =
  // X^(n-k-1) Psi'(X^-1), the value is R(X) / (X^e P(X)) with e = fcr - 1 +
  // 32 - (n - k). Horner's rule gives R(X), and X^e P(X) enters the inverter at the stage that makes its
  // inverse come out beside the last Horner stage. Each stage takes the
  // Omega coefficient and the field of the bank its root carries.
  for (genvar s = 1; s <= HORNER_STAGES; s++) begin : g_horner
    gf_t                    acc_in;
    gf_t                    point_in;
    logic [BANK_W-1:0] bank_in;

    if (s == 1) begin : g_head
      assign bank_in  = root_bank_q;
      assign acc_in   = omega_bank[bank_in][0];
      assign point_in = root_point_q;
    end else begin : g_body
      assign bank_in  = horner_bank_q[s-1];
      assign acc_in   = horner_acc_q[s-1];
      assign point_in = horner_point_q[s-1];
    end

    cbt_gf_mul u_gf_mul (
        .a_in       (acc_in),
        .b_in       (point_in),
        .red_in     (bank_red[bank_in]),
        .product_out(horner_product[s])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        horner_valid_q[s] <= 1'b0;
      end else if (s == 1) begin
        horner_valid_q[s] <= root_valid_q;
      end else begin
        horner_valid_q[s] <= horner_valid_q[s-1];
      end
    end

    if (s == 1) begin : g_head_data
      always_ff @(posedge clk) begin
        if (root_valid_q) begin
          horner_bank_q[s]  <= bank_in;
          horner_slot_q[s]  <= root_slot_q;
          horner_point_q[s] <= root_point_q;
          horner_acc_q[s]   <= horner_product[s] ^ omega_bank[bank_in][s];
        end
      end
    end else begin : g_body_data
      always_ff @(posedge clk) begin
        if (horner_valid_q[s-1]) begin
          horner_bank_q[s]  <= bank_in;
          horner_slot_q[s]  <= horner_slot_q[s-1];
          horner_point_q[s] <= horner_point_q[s-1];
          horner_acc_q[s]   <= horner_product[s] ^ omega_bank[bank_in][s];
        end
      end
    end
  end

  // X^e by squaring, one exponent bit per stage, beside Horner stage e
  for (genvar e = 1; e <= EXP_STAGES; e++) begin : g_exp
    if (e == 1) begin : g_head
      logic    head_bit;
      gf_red_t head_red;

      assign head_bit = exponent_bank[root_bank_q][0];
      assign head_red = bank_red[root_bank_q];

      always_ff @(posedge clk) begin
        if (root_valid_q) begin
          exp_acc_q[e]  <= head_bit ? root_point_q : 8'h01;
          exp_base_q[e] <= cbt_gf_pkg::gf_sq_f(root_point_q, head_red);
          exp_odd_q[e]  <= root_odd_q;
        end
      end
    end else begin : g_body
      logic    body_bit;
      gf_red_t body_red;

      assign body_bit = exponent_bank[horner_bank_q[e-1]][e-1];
      assign body_red = bank_red[horner_bank_q[e-1]];

      cbt_gf_mul u_gf_mul (
          .a_in       (exp_acc_q[e-1]),
          .b_in       (exp_base_q[e-1]),
          .red_in     (body_red),
          .product_out(exp_product[e])
      );

      always_ff @(posedge clk) begin
        if (horner_valid_q[e-1]) begin
          exp_acc_q[e]  <= body_bit ? exp_product[e] : exp_acc_q[e-1];
          exp_base_q[e] <= cbt_gf_pkg::gf_sq_f(exp_base_q[e-1], body_red);
          exp_odd_q[e]  <= exp_odd_q[e-1];
        end
      end
    end
  end

  cbt_gf_mul u_den_mul (
      .a_in       (exp_acc_q[EXP_STAGES]),
      .b_in       (exp_odd_q[EXP_STAGES]),
      .red_in     (bank_red[horner_bank_q[EXP_STAGES]]),
      .product_out(den_product)
  );

  for (genvar s = DEN_STAGE; s <= INV_FEED; s++) begin : g_den
    if (s == DEN_STAGE) begin : g_product
      always_ff @(posedge clk) begin
        if (horner_valid_q[s-1]) begin
          den_q[s] <= den_product;
        end
      end
    end else begin : g_carry
      always_ff @(posedge clk) begin
        if (horner_valid_q[s-1]) begin
          den_q[s] <= den_q[s-1];
        end
      end
    end
  end

  cbt_gf_inv #(
      .TAG_W(SLOT_W)
  ) u_gf_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (horner_valid_q[INV_FEED]),
      .in_operand (den_q[INV_FEED]),
      .in_red     (bank_red[horner_bank_q[INV_FEED]]),
      .in_tag     (horner_slot_q[INV_FEED]),
      .out_valid  (inv_valid),
      .out_inverse(inv_value),
      .out_red    (inv_red),
      .out_tag    (inv_slot),
      .clear      (1'b0)
  );

  cbt_gf_mul u_value_mul (
      .a_in       (horner_acc_q[HORNER_STAGES]),
      .b_in       (inv_value),
      .red_in     (bank_red[horner_bank_q[HORNER_STAGES]]),
      .product_out(error_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_valid_q <= 1'b0;
    end else begin
      value_valid_q <= horner_valid_q[HORNER_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (horner_valid_q[HORNER_STAGES]) begin
      value_bank_q <= horner_bank_q[HORNER_STAGES];
      value_slot_q <= horner_slot_q[HORNER_STAGES];
      value_q      <= error_value;
    end
  end

  assign chien_correct_value_valid = value_valid_q;
  assign chien_correct_value_bank  = value_bank_q;
  assign chien_correct_value_slot  = value_slot_q;
  assign chien_correct_value       = value_q;

endmodule
