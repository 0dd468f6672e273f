// Check and release of the word the selector chose. The check reads every
// position the release will read and drops the data, so that a parity error
// still finds the engine able to restart the word. The stream then reads the
// same positions again, one per cycle, sends the k message bytes and, for an
// extrinsic word, feeds all n positions through the extrinsic datapath.
module cbt_soft_release
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           ctrl_release_check,
    input  logic                                           ctrl_release_stream,
    input  logic                                           ctrl_release_ext_en,
    input  logic                [             BETA_W-1:0] ctrl_release_beta,
    input  logic                [              POS_W-1:0] n,
    input  logic                [              POS_W-1:0] k,
    input  logic                                           select_release_best_valid,
    input  logic                [             SLOT_W-1:0] select_release_best_slot,
    input  logic                [              SLOTS-1:0] select_release_member,
    input  logic                [              SLOTS-1:0][METRIC_W-1:0] select_release_metric,
    output logic                                           release_ctrl_check_done,
    output logic                                           release_ctrl_stream_done,
    output logic                [              SLOTS-1:0] release_word_rd_en,
    output logic                [              POS_W-1:0] release_word_rd_addr,
    input  logic                [              SLOTS-1:0][SYM_W-1:0] word_release_rd_data,
    output logic                                           release_llr_rd_en,
    output logic                [              POS_W-1:0] release_llr_rd_addr,
    input  sym_llr_t                                       llr_release_rd_data,
    output logic                                           release_dma_valid,
    input  logic                                           release_dma_ready,
    output logic                [              SYM_W-1:0] release_dma_byte,
    output logic                                           release_dma_last,
    output logic                                           release_ext_valid,
    input  logic                                           release_ext_ready,
    output ext_sym_t                                       release_ext_data,
    output logic                                           release_ext_last,
    output logic                                           release_sched_fire,
    output logic                                           release_sched_last,
    input  logic                                           clear
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    gf_t  symbol;
    logic last;
  } release_byte_t;

  typedef struct packed {
    sym_llr_t                        llr;
    logic [SLOTS-1:0][SYM_W-1:0]     symbols;
    logic                            last;
  } release_position_t;

  logic                                 start;
  logic                                 ext_word;
  logic                                 checking_q;
  logic                                 streaming_q;
  logic                                 ext_word_q;
  logic              [     SLOTS-1:0]   read_slots_q;
  logic                                 read_llr_q;
  logic              [     POS_W-1:0]   last_position_q;
  logic              [     POS_W-1:0]   read_position_q;
  logic                                 read_done_q;
  logic                                 check_done_q;
  logic                                 room;
  logic                                 issue;
  logic                                 fetch_valid_q;
  logic              [     POS_W-1:0]   fetch_position_q;
  gf_t                                  hard_symbol;
  release_byte_t                        fetch_byte;
  release_position_t                    fetch_position;
  logic                                 byte_push;
  logic                                 position_push;
  // The issue keeps room in both FIFOs, and the bound checker holds in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 byte_in_ready;
  logic                                 position_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [   COUNT_W-1:0]   byte_count;
  logic              [   COUNT_W-1:0]   position_count;
  release_byte_t                        byte_out;
  logic                                 position_out_valid;
  logic                                 position_out_ready;
  release_position_t                    position_out;
  logic                                 dma_fire;
  logic                                 ext_fire;
  logic                                 bytes_done_q;
  logic                                 ext_done_q;
  logic                                 bytes_end;
  logic                                 ext_end;

  // Word mode, taken at each command
  assign start = ctrl_release_check || ctrl_release_stream;
  assign ext_word = ctrl_release_ext_en && select_release_best_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q  <= 1'b0;
      streaming_q <= 1'b0;
    end else if (clear) begin
      checking_q  <= 1'b0;
      streaming_q <= 1'b0;
    end else if (start) begin
      checking_q  <= ctrl_release_check;
      streaming_q <= ctrl_release_stream;
    end else if (release_ctrl_stream_done) begin
      streaming_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ext_word_q      <= ext_word;
      read_llr_q      <= ext_word || !select_release_best_valid;
      last_position_q <= (ext_word ? n : k) - 1'b1;
      read_slots_q    <= '0;
      if (ext_word) begin
        read_slots_q <= select_release_member;
      end else if (select_release_best_valid) begin
        read_slots_q[select_release_best_slot] <= 1'b1;
      end
    end
  end

  // Reads, one position per cycle
  assign room = 32'(byte_count) + 32'(fetch_valid_q) < DEPTH - 1
      && 32'(position_count) + 32'(fetch_valid_q) < DEPTH - 1;
  assign issue = !read_done_q && (checking_q || (streaming_q && room));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q   <= 1'b1;
      fetch_valid_q <= 1'b0;
    end else if (clear) begin
      read_done_q   <= 1'b1;
      fetch_valid_q <= 1'b0;
    end else begin
      if (start) begin
        read_done_q <= 1'b0;
      end else if (issue && read_position_q == last_position_q) begin
        read_done_q <= 1'b1;
      end
      fetch_valid_q <= issue && streaming_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      read_position_q <= '0;
    end else if (issue) begin
      read_position_q <= read_position_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && streaming_q) begin
      fetch_position_q <= read_position_q;
    end
  end

  assign release_word_rd_en   = issue ? read_slots_q : '0;
  assign release_word_rd_addr = read_position_q;
  assign release_llr_rd_en    = issue && read_llr_q;
  assign release_llr_rd_addr  = read_position_q;

  // The last read's parity flag shows in the cycle after it, so the check is
  // done one cycle later still and the engine sees any error before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_done_q <= 1'b0;
    end else if (clear || start) begin
      check_done_q <= 1'b0;
    end else begin
      check_done_q <= checking_q && read_done_q;
    end
  end

  assign release_ctrl_check_done = check_done_q;

  // Fetched position into the byte and position FIFOs
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
      hard_symbol[bit_index] = llr_release_rd_data[bit_index][LLR_W-1];
    end
    fetch_byte.symbol = hard_symbol;
    if (read_slots_q != '0) begin
      fetch_byte.symbol = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (select_release_best_slot == SLOT_W'(slot)) begin
          fetch_byte.symbol = word_release_rd_data[slot];
        end
      end
    end
    fetch_byte.last        = fetch_position_q == k - 1'b1;
    fetch_position.llr     = llr_release_rd_data;
    fetch_position.symbols = word_release_rd_data;
    fetch_position.last    = fetch_position_q == n - 1'b1;
  end

  assign byte_push     = fetch_valid_q && fetch_position_q < k;
  assign position_push = fetch_valid_q && ext_word_q;

  cbt_fifo #(
      .WIDTH($bits(release_byte_t)),
      .DEPTH(DEPTH)
  ) u_byte_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (byte_push),
      .in_ready (byte_in_ready),
      .in_data  (fetch_byte),
      .out_valid(release_dma_valid),
      .out_ready(release_dma_ready),
      .out_data (byte_out),
      .count    (byte_count),
      .clear    (clear)
  );

  assign release_dma_byte = byte_out.symbol;
  assign release_dma_last = byte_out.last;

  cbt_fifo #(
      .WIDTH($bits(release_position_t)),
      .DEPTH(DEPTH)
  ) u_position_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (position_push),
      .in_ready (position_in_ready),
      .in_data  (fetch_position),
      .out_valid(position_out_valid),
      .out_ready(position_out_ready),
      .out_data (position_out),
      .count    (position_count),
      .clear    (clear)
  );

  // Extrinsic values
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
      .in_cand_valid (select_release_member),
      .in_cand_metric(select_release_metric),
      .in_best       (select_release_best_slot),
      .in_beta       (ctrl_release_beta),
      .in_tag        (position_out.last),
      .out_valid     (release_ext_valid),
      .out_ready     (release_ext_ready),
      .out_ext       (release_ext_data),
      .out_tag       (release_ext_last)
  );

  // End of both streams
  assign dma_fire  = release_dma_valid && release_dma_ready;
  assign ext_fire  = release_ext_valid && release_ext_ready;
  assign bytes_end = bytes_done_q || (dma_fire && release_dma_last);
  assign ext_end   = ext_done_q || (ext_fire && release_ext_last) || !ext_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bytes_done_q <= 1'b0;
      ext_done_q   <= 1'b0;
    end else if (clear || start) begin
      bytes_done_q <= 1'b0;
      ext_done_q   <= 1'b0;
    end else begin
      if (dma_fire && release_dma_last) begin
        bytes_done_q <= 1'b1;
      end
      if (ext_fire && release_ext_last) begin
        ext_done_q <= 1'b1;
      end
    end
  end

  assign release_ctrl_stream_done = streaming_q && bytes_end && ext_end;
  assign release_sched_fire = dma_fire || ext_fire;
  assign release_sched_last = release_sched_fire && bytes_end && ext_end;

endmodule
