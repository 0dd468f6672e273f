// Double-buffered frame buffer, written in arrival order and read codeword by
// codeword (codeword c, symbol i at beat i*D + c) at one symbol per cycle
// into a small output FIFO whose space is reserved at issue. Each bank is cut
// by address into SUBBANKS single-port RAMs of 2,048 / SUBBANKS words, so the
// last codeword of a frame, whose addresses rise, is done with the low
// sub-banks long before its read-out ends. We hand a sub-bank to the next
// frame's writes once a symbol of the last codeword above it has left the
// pipeline, so a reader and a writer never meet in one RAM. A small frame fits
// in one sub-bank and owns only that one, so several of them can be closed
// in a bank at once.
module cbt_deinterleave
  import cbt_pkg::*;
#(
    parameter  int unsigned SUBBANKS    = 4,
    localparam int unsigned SUBBANK_W   = $clog2(SUBBANKS),
    localparam int unsigned SUBBANK_LSB = BEAT_IDX_W - SUBBANK_W,
    localparam int unsigned SUB_DEPTH   = FRAME_SYMS / SUBBANKS
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Frame buffer writes
    input  logic                                         ingest_buffer_write_valid,
    input  logic                                         ingest_buffer_write_bank,
    input  logic        [  BEAT_IDX_W-1:0]               ingest_buffer_write_address,
    input  logic        [SOFT_TDATA_W-1:0]               ingest_buffer_write_data,
    // Closed frames
    input  logic                                         ingest_buffer_close_valid,
    output logic                                         buffer_ingest_close_ready,
    input  frame_desc_t                                  ingest_buffer_close_desc,
    input  logic                                         ingest_buffer_close_bank,
    input  logic                                         ingest_buffer_close_small,
    input  logic        [   SUBBANK_W-1:0]               ingest_buffer_close_subbank,
    input  logic        [       POS_W-1:0]               ingest_buffer_close_row,
    input  logic        [     DEPTH_W-1:0]               ingest_buffer_close_column,
    // Bank state
    output logic        [             1:0]               buffer_ingest_bank_free,
    output logic        [             1:0][SUBBANKS-1:0] buffer_ingest_subbank_free,
    // Frames in read-out order
    output logic                                         buffer_combine_desc_valid,
    input  logic                                         combine_buffer_desc_ready,
    output frame_desc_t                                  buffer_combine_desc,
    // Symbols
    output logic                                         buffer_combine_valid,
    input  logic                                         combine_buffer_ready,
    output logic        [SOFT_TDATA_W-1:0]               buffer_combine_llr,
    output logic                                         buffer_combine_poison,
    output logic                                         buffer_combine_first,
    output logic                                         buffer_combine_last,
    output logic                                         buffer_combine_frame_last,
    output logic        [    CW_IDX_W-1:0]               buffer_combine_cw_index,
    output logic                                         buffer_combine_incomplete,
    // Status and events
    output logic                                         buffer_idle,
    output logic                                         parity_error
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CLOSE_DEPTH = 2;
  localparam int unsigned CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam int unsigned SUB_ADDR_W = $clog2(SUB_DEPTH);
  // A bank holds at most one frame that is not a small frame and one small
  // frame per sub-bank
  localparam int unsigned BANK_COUNT_W = $clog2(SUBBANKS + 2);

  typedef struct packed {
    frame_desc_t          desc;
    logic                 bank;
    logic                 small_frame;
    logic [SUBBANK_W-1:0] subbank;
    logic [POS_W-1:0]     row;
    logic [DEPTH_W-1:0]   column;
  } closed_frame_t;

  // Read-out parameters of one frame
  typedef struct packed {
    logic                  bank;
    logic                  small_frame;
    logic [BEAT_IDX_W-1:0] base;
    logic [SUBBANK_W-1:0]  top;
    logic [DEPTH_W-1:0]    depth;
    logic [CW_IDX_W-1:0]   last_cw;
    logic [POS_W-1:0]      last_symbol;
    logic [POS_W-1:0]      stored_row;
    logic [DEPTH_W-1:0]    stored_column;
  } frame_plan_t;

  // One position in the read pipeline
  typedef struct packed {
    logic                  bank;
    logic                  small_frame;
    logic [SUBBANK_W-1:0]  top;
    logic [BEAT_IDX_W-1:0] address;
    logic                  present;
    logic                  retried;
    logic                  first;
    logic                  last;
    logic                  last_cw;
    logic                  frame_last;
    logic [CW_IDX_W-1:0]   cw_index;
    logic                  incomplete;
  } position_t;

  typedef struct packed {
    logic [SOFT_TDATA_W-1:0] llr;
    logic                    poison;
    logic                    first;
    logic                    last;
    logic                    frame_last;
    logic [CW_IDX_W-1:0]     cw_index;
    logic                    incomplete;
  } out_symbol_t;

  // Closed frame queue
  closed_frame_t                                                         close_entry;
  closed_frame_t                                                         close_head;
  logic                                                                  close_head_valid;
  logic                                                                  close_pop;
  logic          [CLOSE_COUNT_W-1:0]                                     close_count;

  // Sub-bank ownership
  logic          [              1:0][BANK_COUNT_W-1:0]                   busy_q;
  logic          [              1:0][    SUBBANKS-1:0]                   free_q;
  logic          [    SUBBANK_W-1:0]                                     close_top;
  logic          [    SUBBANK_W-1:0]                                     head_top;
  logic          [    SUBBANK_W-1:0]                                     address_sub_s2;
  logic          [              1:0]                                     close_into;
  logic          [              1:0]                                     leave_from;

  // Frame plans
  logic                                                                  pending_valid_q;
  frame_plan_t                                                           pending_q;
  logic                                                                  active_s0_q;
  frame_plan_t                                                           plan_s0_q;
  logic          [     CW_IDX_W-1:0]                                     cw_s0_q;
  logic          [        POS_W-1:0]                                     symbol_s0_q;
  logic          [   BEAT_IDX_W-1:0]                                     address_s0_q;

  // Read pipeline
  position_t                                                             position_s0;
  logic                                                                  final_s0;
  logic                                                                  issue_s0;
  logic                                                                  start_s0;
  logic                                                                  valid_s1_q;
  position_t                                                             position_s1_q;
  logic                                                                  valid_s2_q;
  position_t                                                             position_s2_q;
  logic          [ SOFT_TDATA_W-1:0]                                     llr_s2_q;
  logic                                                                  error_s2_q;
  logic                                                                  valid_held_q;
  position_t                                                             position_held_q;
  logic          [ SOFT_TDATA_W-1:0]                                     llr_held_q;
  logic                                                                  error_held_q;
  logic                                                                  retry_s2;
  logic                                                                  push_s2;
  logic          [ SOFT_TDATA_W-1:0]                                     llr_s1;
  logic                                                                  error_s1;
  logic          [  OUT_COUNT_W-1:0]                                     out_count;
  logic                                                                  out_space;
  out_symbol_t                                                           out_entry;
  out_symbol_t                                                           out_head;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                  close_in_ready;
  logic                                                                  out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM ports
  logic          [              1:0][    SUBBANKS-1:0]                   ram_read_enable;
  logic          [              1:0][    SUBBANKS-1:0]                   ram_write_enable;
  logic          [              1:0][    SUBBANKS-1:0][  SUB_ADDR_W-1:0] ram_address;
  logic          [              1:0][    SUBBANKS-1:0][SOFT_TDATA_W-1:0] ram_read_data;
  logic          [              1:0][    SUBBANKS-1:0]                   ram_parity_error;
  logic                                                                  read_request;
  logic                                                                  read_bank;
  logic          [   BEAT_IDX_W-1:0]                                     read_address;

  // Closed frame queue
  assign close_entry.desc   = ingest_buffer_close_desc;
  assign close_entry.bank   = ingest_buffer_close_bank;
  assign close_entry.small_frame   = ingest_buffer_close_small;
  assign close_entry.subbank = ingest_buffer_close_subbank;
  assign close_entry.row    = ingest_buffer_close_row;
  assign close_entry.column = ingest_buffer_close_column;

  cbt_fifo #(
      .WIDTH($bits(closed_frame_t)),
      .DEPTH(CLOSE_DEPTH)
  ) u_close_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ingest_buffer_close_valid),
      .in_ready (close_in_ready),
      .in_data  (close_entry),
      .out_valid(close_head_valid),
      .out_ready(close_pop),
      .out_data (close_head),
      .count    (close_count),
      .clear    (1'b0)
  );

  assign buffer_ingest_close_ready = (close_count != CLOSE_COUNT_W'(CLOSE_DEPTH));

  // Hand the descriptor on and keep the plan until the reader is free
  assign buffer_combine_desc_valid = close_head_valid && !pending_valid_q;
  assign buffer_combine_desc       = close_head.desc;
  assign close_pop                 = buffer_combine_desc_valid && combine_buffer_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (close_pop) begin
      pending_valid_q <= 1'b1;
    end else if (start_s0) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_pop) begin
      pending_q.bank <= close_head.bank;
      pending_q.small_frame <= close_head.small_frame;
      pending_q.base <= close_head.small_frame ? {close_head.subbank, (SUBBANK_LSB)'(0)} : '0;
      pending_q.top <= head_top;
      pending_q.depth <= close_head.desc.prof.user.depth;
      pending_q.last_cw <= CW_IDX_W'(close_head.desc.prof.user.depth - 1'b1);
      pending_q.last_symbol <= close_head.desc.prof.user.n - 1'b1;
      pending_q.stored_row <= close_head.row;
      pending_q.stored_column <= close_head.column;
    end
  end

  // Bank and sub-bank ownership. A closed frame counts in its bank until its
  // last position has left stage 2. A frame that is not a small frame holds
  // the sub-banks up to its last beat until the last codeword has passed
  // them, and only the count tells that its bank is free, because a short
  // frame frees all its sub-banks while its missing positions still stream
  // as zeros. Small frames may be written into those sub-banks meanwhile, so
  // its last position frees only the sub-banks up to its top. A small frame
  // holds its one sub-bank until its last position leaves.
  assign close_top = SUBBANK_W'((ingest_buffer_close_desc.beats - 1'b1) >> SUBBANK_LSB);
  assign head_top = SUBBANK_W'((close_head.desc.beats - 1'b1) >> SUBBANK_LSB);
  assign address_sub_s2 = position_s2_q.address[SUBBANK_LSB+:SUBBANK_W];

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      close_into[bank] = ingest_buffer_close_valid && (ingest_buffer_close_bank == bank[0]);
      leave_from[bank] = push_s2 && position_s2_q.frame_last && (position_s2_q.bank == bank[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      free_q <= '1;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (close_into[bank] != leave_from[bank]) begin
          busy_q[bank] <= close_into[bank] ? busy_q[bank] + 1'b1 : busy_q[bank] - 1'b1;
        end
        for (int unsigned sub = 0; sub < SUBBANKS; sub++) begin
          if (close_into[bank] && !ingest_buffer_close_small) begin
            free_q[bank][sub] <= (sub > 32'(close_top));
          end else if (close_into[bank] && (32'(ingest_buffer_close_subbank) == sub)) begin
            free_q[bank][sub] <= 1'b0;
          end else if (push_s2 && position_s2_q.last_cw && (position_s2_q.bank == bank[0])) begin
            if (position_s2_q.small_frame) begin
              if (position_s2_q.frame_last && (32'(address_sub_s2) == sub)) begin
                free_q[bank][sub] <= 1'b1;
              end
            end else if ((sub <= 32'(position_s2_q.top))
                && (position_s2_q.frame_last || (sub < 32'(address_sub_s2)))) begin
              free_q[bank][sub] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign buffer_ingest_subbank_free = free_q;
  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      buffer_ingest_bank_free[bank] = (busy_q[bank] == '0);
    end
  end

  // Empty once no closed frame holds a bank and the output FIFO has drained
  assign buffer_idle = (busy_q == '0) && (out_count == '0);

  // Position counters
  assign final_s0 = (symbol_s0_q == plan_s0_q.last_symbol) && (cw_s0_q == plan_s0_q.last_cw);
  assign start_s0 = pending_valid_q && (!active_s0_q || (issue_s0 && final_s0));

  always_comb begin
    position_s0.bank = plan_s0_q.bank;
    position_s0.small_frame = plan_s0_q.small_frame;
    position_s0.top = plan_s0_q.top;
    position_s0.address = address_s0_q;
    position_s0.present    = (symbol_s0_q < plan_s0_q.stored_row)
        || ((symbol_s0_q == plan_s0_q.stored_row) && (DEPTH_W'(cw_s0_q) <= plan_s0_q.stored_column));
    position_s0.retried = 1'b0;
    position_s0.first = (symbol_s0_q == '0);
    position_s0.last = (symbol_s0_q == plan_s0_q.last_symbol);
    position_s0.last_cw = (cw_s0_q == plan_s0_q.last_cw);
    position_s0.frame_last = final_s0;
    position_s0.cw_index = cw_s0_q;
    position_s0.incomplete = !((plan_s0_q.stored_row == plan_s0_q.last_symbol)
        && (DEPTH_W'(cw_s0_q) <= plan_s0_q.stored_column));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s0_q  <= 1'b0;
      cw_s0_q      <= '0;
      symbol_s0_q  <= '0;
      address_s0_q <= '0;
    end else if (start_s0) begin
      active_s0_q  <= 1'b1;
      cw_s0_q      <= '0;
      symbol_s0_q  <= '0;
      address_s0_q <= pending_q.base;
    end else if (issue_s0) begin
      if (final_s0) begin
        active_s0_q <= 1'b0;
      end else if (symbol_s0_q == plan_s0_q.last_symbol) begin
        cw_s0_q      <= cw_s0_q + 1'b1;
        symbol_s0_q  <= '0;
        address_s0_q <= (BEAT_IDX_W'(cw_s0_q) + 1'b1) | plan_s0_q.base;
      end else begin
        symbol_s0_q  <= symbol_s0_q + 1'b1;
        address_s0_q <= address_s0_q + BEAT_IDX_W'(plan_s0_q.depth);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_s0) begin
      plan_s0_q <= pending_q;
    end
  end

  // Issue. Space in the output FIFO is reserved for every position in flight,
  // and nothing new is issued while a retry drains.
  assign out_space = (32'(out_count) + 32'(valid_s1_q) + 32'(valid_s2_q) + 32'(valid_held_q))
      < OUT_DEPTH;
  assign issue_s0 = active_s0_q && out_space && !retry_s2 && !valid_held_q
      && !(valid_s1_q && position_s1_q.retried);

  assign retry_s2 = valid_s2_q && error_s2_q && !position_s2_q.retried;
  assign push_s2 = valid_s2_q && !retry_s2;

  // RAM requests
  assign read_request = retry_s2 || (issue_s0 && position_s0.present);
  assign read_bank = retry_s2 ? position_s2_q.bank : position_s0.bank;
  assign read_address = retry_s2 ? position_s2_q.address : position_s0.address;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar sub = 0; sub < SUBBANKS; sub++) begin : g_sub
      assign ram_write_enable[bank][sub] = ingest_buffer_write_valid
          && (ingest_buffer_write_bank == bank[0])
          && (ingest_buffer_write_address[SUBBANK_LSB+:SUBBANK_W] == SUBBANK_W'(unsigned'(sub)));
      assign ram_read_enable[bank][sub] = read_request
          && (read_bank == bank[0])
          && (read_address[SUBBANK_LSB+:SUBBANK_W] == SUBBANK_W'(unsigned'(sub)));
      assign ram_address[bank][sub] = ram_write_enable[bank][sub]
          ? ingest_buffer_write_address[SUB_ADDR_W-1:0]
          : read_address[SUB_ADDR_W-1:0];

      cbt_ram_sp #(
          .WIDTH(SOFT_TDATA_W),
          .DEPTH(SUB_DEPTH)
      ) u_ram (
          .clk         (clk),
          .rst_n       (rst_n),
          .read_enable (ram_read_enable[bank][sub]),
          .write_enable(ram_write_enable[bank][sub]),
          .address     (ram_address[bank][sub]),
          .write_data  (ingest_buffer_write_data),
          .read_data   (ram_read_data[bank][sub]),
          .parity_error(ram_parity_error[bank][sub]),
          .clear       (1'b0)
      );
    end
  end

  // Read data of the position in stage 1
  assign llr_s1 = ram_read_data[position_s1_q.bank][position_s1_q.address[SUBBANK_LSB+:SUBBANK_W]];
  assign error_s1 = position_s1_q.present
      && ram_parity_error[position_s1_q.bank][position_s1_q.address[SUBBANK_LSB+:SUBBANK_W]];

  // Pipeline valids. A parity error puts the stage-2 position back into stage
  // 1 for one more read and parks stage 1 in the held entry, which rejoins
  // behind it. An error on the second read passes the symbol on poisoned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q   <= 1'b0;
      valid_s2_q   <= 1'b0;
      valid_held_q <= 1'b0;
    end else begin
      if (retry_s2) begin
        valid_s1_q   <= 1'b1;
        valid_s2_q   <= 1'b0;
        valid_held_q <= valid_s1_q;
      end else begin
        valid_s1_q <= issue_s0;
        valid_s2_q <= valid_s1_q || valid_held_q;
        if (!valid_s1_q) begin
          valid_held_q <= 1'b0;
        end
      end
    end
  end

  // Pipeline payloads
  always_ff @(posedge clk) begin
    if (retry_s2) begin
      position_s1_q         <= position_s2_q;
      position_s1_q.retried <= 1'b1;
    end else if (issue_s0) begin
      position_s1_q <= position_s0;
    end
    if (retry_s2) begin
      position_held_q <= position_s1_q;
      llr_held_q      <= llr_s1;
      error_held_q    <= error_s1;
    end
    if (!retry_s2 && valid_s1_q) begin
      position_s2_q <= position_s1_q;
      llr_s2_q      <= llr_s1;
      error_s2_q    <= error_s1;
    end else if (!retry_s2 && valid_held_q) begin
      position_s2_q <= position_held_q;
      llr_s2_q      <= llr_held_q;
      error_s2_q    <= error_held_q;
    end
  end

  // Output FIFO. Positions past the end of a short frame are never read and
  // leave as zero LLRs.
  assign out_entry.llr        = position_s2_q.present ? llr_s2_q : '0;
  assign out_entry.poison     = error_s2_q;
  assign out_entry.first      = position_s2_q.first;
  assign out_entry.last       = position_s2_q.last;
  assign out_entry.frame_last = position_s2_q.frame_last;
  assign out_entry.cw_index   = position_s2_q.cw_index;
  assign out_entry.incomplete = position_s2_q.incomplete;

  cbt_fifo #(
      .WIDTH($bits(out_symbol_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_s2),
      .in_ready (out_in_ready),
      .in_data  (out_entry),
      .out_valid(buffer_combine_valid),
      .out_ready(combine_buffer_ready),
      .out_data (out_head),
      .count    (out_count),
      .clear    (1'b0)
  );

  assign buffer_combine_llr        = out_head.llr;
  assign buffer_combine_poison     = out_head.poison;
  assign buffer_combine_first      = out_head.first;
  assign buffer_combine_last       = out_head.last;
  assign buffer_combine_frame_last = out_head.frame_last;
  assign buffer_combine_cw_index   = out_head.cw_index;
  assign buffer_combine_incomplete = out_head.incomplete;

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error <= 1'b0;
    end else begin
      parity_error <= valid_s2_q && error_s2_q;
    end
  end

endmodule
