// Extrinsic bytes of one symbol position per cycle, with a latency of
// LATENCY = 2 cycles when the output is not stalled. The first stage compares
// every pair of candidate metrics, takes each candidate's metric minus the
// best one's, and finds for every bit the cheapest valid candidate whose bit
// differs from the best symbol. The second stage picks that candidate's D,
// forms s D - lambda and saturates it, or gives s beta where no candidate
// differs. Each stage moves on when the next one is free, so bubbles close up.
module cbt_extrinsic
  import cbt_pkg::*;
#(
    parameter int unsigned TAG_BITS = 1
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       in_valid,
    output logic                                       in_ready,
    input  sym_llr_t                                   in_llr,
    input  logic     [EXT_CANDS-1:0][       SYM_W-1:0] in_cand_sym,
    input  logic     [EXT_CANDS-1:0]                   in_cand_valid,
    input  logic     [EXT_CANDS-1:0][EXT_METRIC_W-1:0] in_cand_metric,
    input  logic     [EXT_CAND_W-1:0]                  in_best,
    input  logic     [    BETA_W-1:0]                  in_beta,
    input  logic     [  TAG_BITS-1:0]                  in_tag,
    output logic                                       out_valid,
    input  logic                                       out_ready,
    output ext_sym_t                                   out_ext,
    output logic     [  TAG_BITS-1:0]                  out_tag
);

  // Read by the bound assertions and by the units that place this one
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LATENCY = 2;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned DIFF_W = EXT_METRIC_W + 1;
  localparam int unsigned GAP_W = EXT_BYTE_W + 1;
  localparam int unsigned SUM_W = GAP_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(127);
  localparam logic signed [SUM_W-1:0] SUM_MIN = -SUM_W'(127);

  typedef logic signed [GAP_W-1:0] gap_t;

  typedef struct packed {
    logic [BITS_PER_SYM-1:0][EXT_CANDS-1:0] winner;
    gap_t [EXT_CANDS-1:0]                   gap;
    logic [EXT_CANDS-1:0]                   clamp;
    logic [SYM_W-1:0]                       best_sym;
    sym_llr_t                               llr;
    logic [BETA_W-1:0]                      beta;
    logic [TAG_BITS-1:0]                    tag;
  } select_t;

  typedef struct packed {
    ext_sym_t            ext;
    logic [TAG_BITS-1:0] tag;
  } result_t;

  // Handshake
  logic                                            valid_s1_q;
  logic                                            valid_s2_q;
  logic                                            ready_s1;
  logic                                            ready_s2;
  logic                                            load_s1;
  logic                                            load_s2;

  // Competitors
  logic    [EXT_CANDS-1:0]                         pick_s0;
  logic    [    SYM_W-1:0]                         best_sym_s0;
  logic    [EXT_METRIC_W-1:0]                      best_metric_s0;
  logic    [EXT_CANDS-1:0][DIFF_W-1:0]             diff_s0;
  gap_t    [EXT_CANDS-1:0]                         gap_s0;
  logic    [EXT_CANDS-1:0]                         clamp_s0;
  logic    [EXT_CANDS-1:0][SYM_W-1:0]              differ_s0;
  logic    [EXT_CANDS-1:0][EXT_CANDS-1:0]          cheaper_s0;
  logic    [BITS_PER_SYM-1:0][EXT_CANDS-1:0]       winner_s0;
  select_t                                         select_s0;
  select_t                                         select_s1_q;

  // Values
  gap_t    [EXT_CANDS-1:0]                         clamped_s1;
  result_t                                         result_s1;
  result_t                                         result_s2_q;

  assign ready_s2  = !valid_s2_q || out_ready;
  assign ready_s1  = !valid_s1_q || ready_s2;
  assign in_ready  = ready_s1;
  assign load_s1   = in_valid && ready_s1;
  assign load_s2   = valid_s1_q && ready_s2;
  assign out_valid = valid_s2_q;
  assign out_ext   = result_s2_q.ext;
  assign out_tag   = result_s2_q.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else if (clear) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      if (ready_s1) begin
        valid_s1_q <= in_valid;
      end
      if (ready_s2) begin
        valid_s2_q <= valid_s1_q;
      end
    end
  end

  // Best symbol and metric
  // An index past the last candidate selects nothing, so the mux is a plain
  // AND-OR and never reads outside the array.
  always_comb begin
    best_sym_s0    = '0;
    best_metric_s0 = '0;
    for (int cand = 0; cand < EXT_CANDS; cand++) begin
      pick_s0[cand] = in_best == EXT_CAND_W'(cand);
      best_sym_s0 |= in_cand_sym[cand] & {SYM_W{pick_s0[cand]}};
      best_metric_s0 |= in_cand_metric[cand] & {EXT_METRIC_W{pick_s0[cand]}};
    end
  end

  // Gaps and differing bits
  // The difference keeps a sign bit, so a candidate cheaper than the best
  // gives a negative D instead of wrapping to a large one. Only its low bits,
  // its sign and a flag for a value outside -256..255 go on to the next stage.
  always_comb begin
    for (int cand = 0; cand < EXT_CANDS; cand++) begin
      diff_s0[cand] = {1'b0, in_cand_metric[cand]} - {1'b0, best_metric_s0};
      gap_s0[cand] = {diff_s0[cand][DIFF_W-1], diff_s0[cand][GAP_W-2:0]};
      clamp_s0[cand] = diff_s0[cand][DIFF_W-1:GAP_W-1] != '0
                       && diff_s0[cand][DIFF_W-1:GAP_W-1] != '1;
      differ_s0[cand] = (in_cand_sym[cand] ^ best_sym_s0) & {SYM_W{in_cand_valid[cand]}};
    end
  end

  // Pairwise order
  // Equal metrics go to the lower index, so exactly one competitor wins.
  always_comb begin
    for (int cand = 0; cand < EXT_CANDS; cand++) begin
      for (int other = 0; other < EXT_CANDS; other++) begin
        if (other == cand) begin
          cheaper_s0[cand][other] = 1'b1;
        end else if (cand < other) begin
          cheaper_s0[cand][other] = in_cand_metric[cand] <= in_cand_metric[other];
        end else begin
          cheaper_s0[cand][other] = in_cand_metric[cand] < in_cand_metric[other];
        end
      end
    end
  end

  // Cheapest competitor of each bit
  always_comb begin
    for (int bit_idx = 0; bit_idx < BITS_PER_SYM; bit_idx++) begin
      for (int cand = 0; cand < EXT_CANDS; cand++) begin
        winner_s0[bit_idx][cand] = differ_s0[cand][bit_idx];
        for (int other = 0; other < EXT_CANDS; other++) begin
          winner_s0[bit_idx][cand] &= !differ_s0[other][bit_idx] || cheaper_s0[cand][other];
        end
      end
    end
  end

  assign select_s0.winner   = winner_s0;
  assign select_s0.gap      = gap_s0;
  assign select_s0.clamp    = clamp_s0;
  assign select_s0.best_sym = best_sym_s0;
  assign select_s0.llr      = in_llr;
  assign select_s0.beta     = in_beta;
  assign select_s0.tag      = in_tag;

  always_ff @(posedge clk) begin
    if (load_s1) begin
      select_s1_q <= select_s0;
    end
  end

  // Clamped gaps
  // Because |lambda| is at most 128, every D outside -256..255 saturates the
  // byte exactly as the clamped value does, so the narrow gap gives the
  // full-width result for any input.
  always_comb begin
    for (int cand = 0; cand < EXT_CANDS; cand++) begin
      if (select_s1_q.clamp[cand]) begin
        clamped_s1[cand] = {select_s1_q.gap[cand][GAP_W-1],
                            {(GAP_W - 1){!select_s1_q.gap[cand][GAP_W-1]}}};
      end else begin
        clamped_s1[cand] = select_s1_q.gap[cand];
      end
    end
  end

  // Signed difference and saturation
  always_comb begin
    logic                         flip;
    gap_t                         gap;
    logic signed [     SUM_W-1:0] gap_extended;
    logic signed [     SUM_W-1:0] llr_extended;
    logic signed [     SUM_W-1:0] sum;
    logic        [EXT_BYTE_W-1:0] beta_byte;

    for (int bit_idx = 0; bit_idx < BITS_PER_SYM; bit_idx++) begin
      gap = '0;
      for (int cand = 0; cand < EXT_CANDS; cand++) begin
        gap |= clamped_s1[cand] & {GAP_W{select_s1_q.winner[bit_idx][cand]}};
      end
      flip         = select_s1_q.best_sym[bit_idx];
      gap_extended = SUM_W'(gap);
      llr_extended = SUM_W'($signed(select_s1_q.llr[bit_idx]));
      sum          = (flip ? -gap_extended : gap_extended) - llr_extended;
      beta_byte    = {1'b0, select_s1_q.beta};

      if (select_s1_q.winner[bit_idx] == '0) begin
        result_s1.ext[bit_idx] = flip ? -beta_byte : beta_byte;
      end else if (sum > SUM_MAX) begin
        result_s1.ext[bit_idx] = EXT_BYTE_W'(SUM_MAX);
      end else if (sum < SUM_MIN) begin
        result_s1.ext[bit_idx] = EXT_BYTE_W'(SUM_MIN);
      end else begin
        result_s1.ext[bit_idx] = sum[EXT_BYTE_W-1:0];
      end
    end
    result_s1.tag = select_s1_q.tag;
  end

  always_ff @(posedge clk) begin
    if (load_s2) begin
      result_s2_q <= result_s1;
    end
  end

endmodule
