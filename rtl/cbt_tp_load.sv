// Load of the test-pattern decoder. We read the word's retention slot one
// position per cycle, copy every symbol into the fallback's own store and
// rebuild its hard decision, reliability, erasure mark and second-choice bit on
// the way. Positions that are not erased go into a sorted register of four
// entries, and erased ones are counted with the points of the first 32 kept.
// The word is offered once its last position is in, and the next word is taken
// only after the offer.
module cbt_tp_load
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // words from the scheduler
    input  logic    sched_load_valid,
    output logic    sched_load_ready,
    input  tp_req_t sched_load_req,

    // retention slot reads
    output logic                      load_ret_rd_en,
    output logic     [RET_SLOT_W-1:0] load_ret_rd_slot,
    output logic     [     POS_W-1:0] load_ret_rd_addr,
    input  logic                      ret_load_rd_valid,
    input  sym_llr_t                  ret_load_rd_data,
    input  logic                      ret_load_rd_parity_error,

    // copy writes
    output logic                 load_copy_wr_en,
    output logic     [POS_W-1:0] load_copy_wr_addr,
    output sym_llr_t             load_copy_wr_data,

    // loaded word
    output logic     load_patterns_valid,
    input  logic     load_patterns_ready,
    output tp_req_t  load_patterns_req,
    output tp_word_t load_patterns_word,
    output logic     load_patterns_parity_error
);

  localparam int unsigned BIT_INDEX_W = $clog2(BITS_PER_SYM);

  typedef enum logic [1:0] {
    LOAD_IDLE  = 2'd0,
    LOAD_READ  = 2'd1,
    LOAD_DRAIN = 2'd2,
    LOAD_OFFER = 2'd3
  } load_state_e;

  // Stream index, point and end of word of a position in the pipeline
  typedef struct packed {
    logic [POS_W-1:0] index;
    gf_t              point;
    logic             last;
  } position_t;

  // Magnitude of one bit's sum and the bit it belongs to
  typedef struct packed {
    logic [REL_W-1:0]       magnitude;
    logic [BIT_INDEX_W-1:0] bit_index;
  } bit_rel_t;

  // Entry of the sorted register, ordered by (rel, test.index)
  typedef struct packed {
    logic             valid;
    logic [REL_W-1:0] rel;
    tp_test_t         test;
  } rank_t;

  load_state_e                      state_q;
  load_state_e                      state_d;
  logic                             take;
  logic                             offer_fire;
  tp_req_t                          req_q;
  logic        [         POS_W-1:0] word_n;
  gf_t                              point_fold;

  logic        [         POS_W-1:0] read_index_q;
  logic                             read_last;
  logic                             read_pending_q;
  logic                             receive;
  logic        [         POS_W-1:0] receive_index_q;
  gf_t                              receive_point_q;
  logic                             parity_seen_q;

  logic                             valid_s1;
  sym_llr_t                         llr_s1;
  position_t                        position_s1;

  logic                             valid_s2;
  logic        [         SYM_W-1:0] hard_s2;
  bit_rel_t    [  BITS_PER_SYM-1:0] magnitude_s2;
  logic                             erased_s2;
  position_t                        position_s2;
  bit_rel_t    [BITS_PER_SYM/2-1:0] least_level1;
  bit_rel_t    [BITS_PER_SYM/4-1:0] least_level2;
  bit_rel_t                         least_s2;

  logic                             valid_s3;
  logic        [         REL_W-1:0] rel_s3;
  gf_t                              flip_s3;
  logic        [         SYM_W-1:0] hard_s3;
  logic                             erased_s3;
  position_t                        position_s3;

  rank_t                            rank_new;
  rank_t       [    TP_ETA_MAX-1:0] rank_q;
  rank_t       [    TP_ETA_MAX-1:0] rank_next;
  logic        [    TP_ETA_MAX-1:0] rank_before;
  erasures_t                        erase_q;
  erasures_t                        erase_next;

  // Multiply by alpha^-1: a right shift, folding in p(x) when bit 0 is set
  function automatic gf_t times_alpha_inv(input gf_t value, input gf_t fold);
    return {1'b0, value[SYM_W-1:1]} ^ (value[0] ? fold : '0);
  endfunction

  // The lower bit wins a tie
  function automatic bit_rel_t least_of(input bit_rel_t low, input bit_rel_t high);
    return (high.magnitude < low.magnitude) ? high : low;
  endfunction

  // Control
  assign sched_load_ready = (state_q == LOAD_IDLE) && !clear;
  assign take = sched_load_valid && sched_load_ready;
  assign load_patterns_valid = (state_q == LOAD_OFFER);
  assign offer_fire = load_patterns_valid && load_patterns_ready;

  assign word_n = req_q.esc.ctx.hdr.prof.user.n;
  assign point_fold = {1'b1, req_q.esc.ctx.hdr.prof.user.poly[SYM_W-1:1]};
  assign read_last = (read_index_q == word_n - 1'b1);

  always_comb begin
    state_d = state_q;
    case (state_q)
      LOAD_IDLE:  if (take) state_d = LOAD_READ;
      LOAD_READ:  if (read_last) state_d = LOAD_DRAIN;
      LOAD_DRAIN: if (valid_s3 && position_s3.last) state_d = LOAD_OFFER;
      LOAD_OFFER: if (offer_fire) state_d = LOAD_IDLE;
      default:    state_d = LOAD_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOAD_IDLE;
    end else if (clear) begin
      state_q <= LOAD_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      req_q <= sched_load_req;
    end
  end

  // Reads of stream indices 0 to n - 1
  assign load_ret_rd_en   = (state_q == LOAD_READ);
  assign load_ret_rd_slot = req_q.esc.ctx.ret_slot;
  assign load_ret_rd_addr = read_index_q;

  always_ff @(posedge clk) begin
    if (take) begin
      read_index_q <= '0;
    end else if (load_ret_rd_en) begin
      read_index_q <= read_index_q + 1'b1;
    end
  end

  // The store answers one cycle after the read. An answer to a read issued
  // before a clear is dropped, because the pending flag is cleared with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (clear) begin
      read_pending_q <= 1'b0;
    end else if (read_pending_q != load_ret_rd_en) begin
      read_pending_q <= load_ret_rd_en;
    end
  end

  assign receive = ret_load_rd_valid && read_pending_q;

  // Index and point of the next position to arrive
  always_ff @(posedge clk) begin
    if (take) begin
      receive_index_q <= '0;
      receive_point_q <= sched_load_req.esc.ctx.hdr.prof.alpha_top;
    end else if (receive) begin
      receive_index_q <= receive_index_q + 1'b1;
      receive_point_q <= times_alpha_inv(receive_point_q, point_fold);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      parity_seen_q <= 1'b0;
    end else if (receive && ret_load_rd_parity_error) begin
      parity_seen_q <= 1'b1;
    end
  end

  // Capture, also the copy write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= receive;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (receive) begin
      llr_s1            <= ret_load_rd_data;
      position_s1.index <= receive_index_q;
      position_s1.point <= receive_point_q;
      position_s1.last  <= (receive_index_q == word_n - 1'b1);
    end
  end

  assign load_copy_wr_en   = valid_s1;
  assign load_copy_wr_addr = position_s1.index;
  assign load_copy_wr_data = llr_s1;

  // Hard decision, bit magnitudes and erasure mark. The magnitude of -128
  // wraps to 8'h80, which reads as 128 unsigned.
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      position_s2 <= position_s1;
      erased_s2   <= req_q.esc.ctx.hdr.prof.user.erase_en && (llr_s1 == '0);
      for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
        hard_s2[b] <= llr_s1[b][LLR_W-1];
        magnitude_s2[b].magnitude <= llr_s1[b][LLR_W-1] ? (~llr_s1[b] + REL_W'(1)) : llr_s1[b];
        magnitude_s2[b].bit_index <= BIT_INDEX_W'(b);
      end
    end
  end

  // Reliability and least reliable bit, a three-level tree
  always_comb begin
    for (int unsigned pair = 0; pair < BITS_PER_SYM / 2; pair++) begin
      least_level1[pair] = least_of(magnitude_s2[2*pair], magnitude_s2[2*pair+1]);
    end
    for (int unsigned pair = 0; pair < BITS_PER_SYM / 4; pair++) begin
      least_level2[pair] = least_of(least_level1[2*pair], least_level1[2*pair+1]);
    end
    least_s2 = least_of(least_level2[0], least_level2[1]);
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      rel_s3      <= least_s2.magnitude;
      flip_s3     <= gf_t'(1) << least_s2.bit_index;
      hard_s3     <= hard_s2;
      erased_s3   <= erased_s2;
      position_s3 <= position_s2;
    end
  end

  // Sorted insertion
  // Indices arrive in increasing order, so a later position never displaces
  // an earlier one of the same reliability.
  always_comb begin
    rank_new.valid      = 1'b1;
    rank_new.rel        = rel_s3;
    rank_new.test.index = position_s3.index;
    rank_new.test.flip  = flip_s3;
    rank_new.test.point = position_s3.point;
    rank_new.test.hard  = hard_s3;
    for (int unsigned slot = 0; slot < TP_ETA_MAX; slot++) begin
      rank_before[slot] = !rank_q[slot].valid
          || ({rank_new.rel, rank_new.test.index} < {rank_q[slot].rel, rank_q[slot].test.index});
    end
    rank_next = rank_q;
    if (rank_before[0]) begin
      rank_next[0] = rank_new;
    end
    for (int unsigned slot = 1; slot < TP_ETA_MAX; slot++) begin
      if (rank_before[slot]) begin
        rank_next[slot] = rank_before[slot-1] ? rank_q[slot-1] : rank_new;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int unsigned slot = 0; slot < TP_ETA_MAX; slot++) begin
        rank_q[slot].valid <= 1'b0;
      end
    end else if (valid_s3 && !erased_s3) begin
      rank_q <= rank_next;
    end
  end

  // Erasure count and the first 32 points
  always_comb begin
    erase_next = erase_q;
    for (int unsigned slot = 0; slot < ERASE_POINTS; slot++) begin
      if (erase_q.count == ERASE_CNT_W'(slot)) begin
        erase_next.point[slot] = position_s3.point;
      end
    end
    erase_next.count = erase_q.count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      erase_q <= '0;
    end else if (valid_s3 && erased_s3) begin
      erase_q <= erase_next;
    end
  end

  // Offer, from the working registers, which hold still until the next take
  always_comb begin
    load_patterns_word.eta      = req_q.eta;
    load_patterns_word.erasures = erase_q;
    for (int unsigned slot = 0; slot < TP_ETA_MAX; slot++) begin
      load_patterns_word.test[slot] = '0;
      if (rank_q[slot].valid && (TP_ETA_W'(slot) < req_q.eta)) begin
        load_patterns_word.test[slot] = rank_q[slot].test;
      end
    end
  end

  assign load_patterns_req          = req_q;
  assign load_patterns_parity_error = parity_seen_q;

endmodule
