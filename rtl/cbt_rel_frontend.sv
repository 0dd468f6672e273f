// Reliability front end of the soft engine. It reads a word's LLR sums from
// the retention store at one symbol per cycle and derives per position the
// hard decision, the normalizer and the three runner-up candidates with their
// penalties. The runners-up come from the three bits of smallest (magnitude,
// flipped value), sorted by an 8-lane network, so no stage looks at all 256
// symbol values. Results go into the position RAM, which the later units
// read once the word is done, and every normalizer goes to the sort unit's
// histogram as it is produced.
module cbt_rel_frontend
  import cbt_pkg::*;
  import cbt_soft_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ctrl_fe_valid,
    output logic                        ctrl_fe_ready,
    input  fe_cmd_t                     ctrl_fe_cmd,
    output logic                        fe_ret_rd_en,
    output logic       [RET_SLOT_W-1:0] fe_ret_rd_slot,
    output logic       [     POS_W-1:0] fe_ret_rd_addr,
    input  logic                        ret_fe_rd_valid,
    input  sym_llr_t                    ret_fe_rd_data,
    input  logic                        ret_fe_rd_parity_error,
    output logic                        fe_sort_key_valid,
    output sort_key_t                   fe_sort_key,
    output logic                        fe_ctrl_valid,
    input  logic                        fe_ctrl_ready,
    output fe_done_t                    fe_ctrl_done,
    input  logic                        reader_rel_rd_en,
    input  logic       [     POS_W-1:0] reader_rel_rd_addr,
    output rel_entry_t                  rel_reader_rd_data,
    output logic                        rel_reader_rd_parity_error,
    output logic                        parity_error,
    input  logic                        clear
);

  localparam int unsigned SORT_LAYERS = 6;
  localparam int unsigned LAYER_PAIRS = 4;
  localparam int unsigned LANE_IDX_W = 3;
  localparam int unsigned PAIR_SUM_W = SOFTPLUS_W + 1;
  localparam int unsigned QUAD_SUM_W = SOFTPLUS_W + 2;

  // Odd-even merge network for eight lanes; a pair of equal lanes is idle
  localparam logic [SORT_LAYERS-1:0][LAYER_PAIRS-1:0][LANE_IDX_W-1:0] PAIR_LOW = {
    {3'd5, 3'd3, 3'd1, 3'd0},
    {3'd3, 3'd2, 3'd0, 3'd0},
    {3'd3, 3'd2, 3'd1, 3'd0},
    {3'd5, 3'd1, 3'd0, 3'd0},
    {3'd5, 3'd4, 3'd1, 3'd0},
    {3'd6, 3'd4, 3'd2, 3'd0}
  };
  localparam logic [SORT_LAYERS-1:0][LAYER_PAIRS-1:0][LANE_IDX_W-1:0] PAIR_HIGH = {
    {3'd6, 3'd4, 3'd2, 3'd0},
    {3'd5, 3'd4, 3'd0, 3'd0},
    {3'd7, 3'd6, 3'd5, 3'd4},
    {3'd6, 3'd2, 3'd0, 3'd0},
    {3'd7, 3'd6, 3'd3, 3'd2},
    {3'd7, 3'd5, 3'd3, 3'd1}
  };

  // One flip of a single bit; the packed order is the spec's candidate order
  typedef struct packed {
    logic [MAG_W-1:0] magnitude;
    logic [SYM_W-1:0] symbol;
  } flip_t;

  typedef flip_t [BITS_PER_SYM-1:0] flip_lanes_t;

  // Position state carried next to the sort network
  typedef struct packed {
    logic             first;
    logic             last;
    logic [SYM_W-1:0] hard;
  } position_t;

  function automatic flip_lanes_t sort_layer(input flip_lanes_t lanes, input int unsigned layer);
    flip_lanes_t result;
    int unsigned low;
    int unsigned high;
    result = lanes;
    for (int unsigned pair = 0; pair < LAYER_PAIRS; pair++) begin
      low  = int'(PAIR_LOW[layer][pair]);
      high = int'(PAIR_HIGH[layer][pair]);
      if (low != high && lanes[high] < lanes[low]) begin
        result[low]  = lanes[high];
        result[high] = lanes[low];
      end
    end
    return result;
  endfunction

  // Command and read issue
  logic                                             active_q;
  logic                                             issuing_q;
  logic        [    RET_SLOT_W-1:0]                 slot_q;
  logic        [         POS_W-1:0]                 n_q;
  logic        [         POS_W-1:0]                 issue_index_q;
  logic                                             issue_first;
  logic                                             issue_last;
  logic                                             cmd_fire;
  logic                                             read_first_q;
  logic                                             read_last_q;

  // Capture and magnitude stages
  logic                                             valid_s1;
  sym_llr_t                                         llr_s1;
  logic                                             first_s1;
  logic                                             last_s1;
  position_t                                        position_s1;
  logic                                             valid_s2;
  logic        [  BITS_PER_SYM-1:0][     MAG_W-1:0] magnitude_s2;
  position_t                                        position_s2;

  // Sort network and normalizer tree
  logic        [   SORT_LAYERS-1:0]                 valid_sort_q;
  flip_lanes_t [   SORT_LAYERS-1:0]                 lanes_sort_q;
  position_t   [   SORT_LAYERS-1:0]                 position_sort_q;
  flip_lanes_t                                      lanes_init;
  logic        [  BITS_PER_SYM-1:0][SOFTPLUS_W-1:0] softplus_s3;
  logic        [BITS_PER_SYM/2-1:0][PAIR_SUM_W-1:0] pair_sum_s4;
  logic        [BITS_PER_SYM/4-1:0][QUAD_SUM_W-1:0] quad_sum_s5;
  logic        [        NORM_W-1:0]                 normalizer_s6;
  logic        [        NORM_W-1:0]                 normalizer_s7;
  logic        [        NORM_W-1:0]                 normalizer_s8;
  // Only lanes 0 to 2 of the last layer are read
  /* verilator lint_off UNUSEDSIGNAL */
  flip_lanes_t                                      lanes_sorted;
  /* verilator lint_on UNUSEDSIGNAL */

  // Candidate stages
  logic                                             valid_s9;
  logic                                             last_s9;
  logic        [         SYM_W-1:0]                 hard_s9;
  logic        [        NORM_W-1:0]                 normalizer_s9;
  flip_t       [               1:0]                 single_s9;
  flip_t                                            single_third_s9;
  logic        [        PAIR_W-1:0]                 pair_magnitude_s9;
  logic        [         SYM_W-1:0]                 pair_symbol_s9;
  logic                                             valid_s10;
  logic                                             last_s10;
  logic        [        NORM_W-1:0]                 normalizer_s10;
  logic        [    CANDIDATES-1:0][     SYM_W-1:0] cand_s10;
  logic        [    CANDIDATES-1:0][    PAIR_W-1:0] metric_s10;
  logic                                             pair_wins;

  // Write stage
  logic                                             valid_s11;
  logic                                             last_s11;
  rel_entry_t                                       entry_s11;
  logic        [         POS_W-1:0]                 write_index_q;
  logic                                             done_valid_q;
  logic                                             parity_seen_q;
  logic                                             parity_error_q;

  // Command and read issue
  assign ctrl_fe_ready  = !active_q;
  assign cmd_fire       = ctrl_fe_valid && ctrl_fe_ready;
  assign issue_first    = (issue_index_q == '0);
  assign issue_last     = (issue_index_q == n_q - 1'b1);

  assign fe_ret_rd_en   = issuing_q;
  assign fe_ret_rd_slot = slot_q;
  assign fe_ret_rd_addr = issue_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      issuing_q <= 1'b0;
    end else if (clear) begin
      active_q  <= 1'b0;
      issuing_q <= 1'b0;
    end else begin
      if (cmd_fire) begin
        active_q  <= 1'b1;
        issuing_q <= 1'b1;
      end else if (issuing_q && issue_last) begin
        issuing_q <= 1'b0;
      end
      if (fe_ctrl_valid && fe_ctrl_ready) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      slot_q        <= ctrl_fe_cmd.ret_slot;
      n_q           <= ctrl_fe_cmd.n;
      issue_index_q <= '0;
    end else if (issuing_q) begin
      issue_index_q <= issue_index_q + 1'b1;
    end
    if (issuing_q) begin
      read_first_q <= issue_first;
      read_last_q  <= issue_last;
    end
  end

  // Capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= ret_fe_rd_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_fe_rd_valid) begin
      llr_s1   <= ret_fe_rd_data;
      first_s1 <= read_first_q;
      last_s1  <= read_last_q;
    end
  end

  // Hard decision and magnitudes
  always_comb begin
    position_s1.first = first_s1;
    position_s1.last  = last_s1;
    position_s1.hard  = '0;
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      position_s1.hard[b] = llr_s1[b][LLR_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      position_s2 <= position_s1;
      for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
        magnitude_s2[b] <= llr_s1[b][LLR_W-1] ? -llr_s1[b] : llr_s1[b];
      end
    end
  end

  // Sort network, one layer per stage
  always_comb begin
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      lanes_init[b].magnitude = magnitude_s2[b];
      lanes_init[b].symbol    = position_s2.hard ^ SYM_W'(1 << b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sort_q <= '0;
    end else if (clear) begin
      valid_sort_q <= '0;
    end else begin
      valid_sort_q <= {valid_sort_q[SORT_LAYERS-2:0], valid_s2};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      lanes_sort_q[0]    <= sort_layer(lanes_init, 0);
      position_sort_q[0] <= position_s2;
    end
    for (int unsigned layer = 1; layer < SORT_LAYERS; layer++) begin
      if (valid_sort_q[layer-1]) begin
        lanes_sort_q[layer]    <= sort_layer(lanes_sort_q[layer-1], layer);
        position_sort_q[layer] <= position_sort_q[layer-1];
      end
    end
  end

  assign lanes_sorted = lanes_sort_q[SORT_LAYERS-1];

  // Normalizer, beside the first four layers
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
        softplus_s3[b] <= softplus_f(magnitude_s2[b]);
      end
    end
    if (valid_sort_q[0]) begin
      for (int unsigned pair = 0; pair < BITS_PER_SYM / 2; pair++) begin
        pair_sum_s4[pair] <= PAIR_SUM_W'(softplus_s3[2*pair]) + PAIR_SUM_W'(softplus_s3[2*pair+1]);
      end
    end
    if (valid_sort_q[1]) begin
      for (int unsigned quad = 0; quad < BITS_PER_SYM / 4; quad++) begin
        quad_sum_s5[quad] <= QUAD_SUM_W'(pair_sum_s4[2*quad]) + QUAD_SUM_W'(pair_sum_s4[2*quad+1]);
      end
    end
    if (valid_sort_q[2]) begin
      normalizer_s6 <= NORM_W'(quad_sum_s5[0]) + NORM_W'(quad_sum_s5[1]);
    end
    if (valid_sort_q[3]) begin
      normalizer_s7 <= normalizer_s6;
    end
    if (valid_sort_q[4]) begin
      normalizer_s8 <= normalizer_s7;
    end
  end

  // Sort key, as soon as the normalizer is known
  assign fe_sort_key_valid      = valid_sort_q[3];
  assign fe_sort_key.first      = position_sort_q[3].first;
  assign fe_sort_key.normalizer = normalizer_s6;

  // Runners-up. Ranks 1 and 2 are the two smallest single flips, and rank 3
  // is the third single flip or the pair of the first two, whichever is
  // smaller in (metric, value).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
    end else if (clear) begin
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
    end else begin
      valid_s9  <= valid_sort_q[SORT_LAYERS-1];
      valid_s10 <= valid_s9;
      valid_s11 <= valid_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_sort_q[SORT_LAYERS-1]) begin
      last_s9 <= position_sort_q[SORT_LAYERS-1].last;
      hard_s9 <= position_sort_q[SORT_LAYERS-1].hard;
      normalizer_s9 <= normalizer_s8;
      single_s9 <= {lanes_sorted[1], lanes_sorted[0]};
      single_third_s9 <= lanes_sorted[2];
      pair_magnitude_s9 <= PAIR_W'(lanes_sorted[0].magnitude) + PAIR_W'(lanes_sorted[1].magnitude);
      pair_symbol_s9    <= lanes_sorted[0].symbol ^ lanes_sorted[1].symbol
          ^ position_sort_q[SORT_LAYERS-1].hard;
    end
  end

  assign pair_wins = {pair_magnitude_s9, pair_symbol_s9}
      < {PAIR_W'(single_third_s9.magnitude), single_third_s9.symbol};

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      last_s10       <= last_s9;
      normalizer_s10 <= normalizer_s9;
      cand_s10[0]    <= hard_s9;
      metric_s10[0]  <= '0;
      for (int unsigned rank = 1; rank < CANDIDATES - 1; rank++) begin
        cand_s10[rank]   <= single_s9[rank-1].symbol;
        metric_s10[rank] <= PAIR_W'(single_s9[rank-1].magnitude);
      end
      cand_s10[CANDIDATES-1] <= pair_wins ? pair_symbol_s9 : single_third_s9.symbol;
      metric_s10[CANDIDATES-1] <= pair_wins ? pair_magnitude_s9 : PAIR_W'(single_third_s9.magnitude);
    end
  end

  // Penalties and the write into the position RAM
  always_ff @(posedge clk) begin
    if (valid_s10) begin
      last_s11             <= last_s10;
      entry_s11.cand       <= cand_s10;
      entry_s11.normalizer <= normalizer_s10;
      for (int unsigned rank = 0; rank < CANDIDATES; rank++) begin
        entry_s11.penalty[rank] <= (PEN_W'(metric_s10[rank]) << PEN_SHIFT) + PEN_W'(normalizer_s10);
      end
    end
    if (cmd_fire) begin
      write_index_q <= '0;
    end else if (valid_s11) begin
      write_index_q <= write_index_q + 1'b1;
    end
  end

  cbt_ram_sp #(
      .WIDTH($bits(rel_entry_t)),
      .DEPTH(N_MAX + 1)
  ) u_position_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (reader_rel_rd_en),
      .write_enable(valid_s11),
      .address     (valid_s11 ? write_index_q : reader_rel_rd_addr),
      .write_data  (entry_s11),
      .read_data   (rel_reader_rd_data),
      .parity_error(rel_reader_rd_parity_error),
      .clear       (clear)
  );

  // Completion and parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q   <= 1'b0;
      parity_seen_q  <= 1'b0;
      parity_error_q <= 1'b0;
    end else if (clear) begin
      done_valid_q   <= 1'b0;
      parity_seen_q  <= 1'b0;
      parity_error_q <= 1'b0;
    end else begin
      if (valid_s11 && last_s11) begin
        done_valid_q <= 1'b1;
      end else if (fe_ctrl_ready) begin
        done_valid_q <= 1'b0;
      end
      if (cmd_fire) begin
        parity_seen_q <= 1'b0;
      end else if (ret_fe_rd_valid && ret_fe_rd_parity_error) begin
        parity_seen_q <= 1'b1;
      end
      parity_error_q <= ret_fe_rd_valid && ret_fe_rd_parity_error;
    end
  end

  assign fe_ctrl_valid             = done_valid_q;
  assign fe_ctrl_done.parity_error = parity_seen_q;
  assign parity_error              = parity_error_q;

endmodule
