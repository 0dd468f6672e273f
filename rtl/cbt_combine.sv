// Combining unit, single-copy build. Frame descriptors arrive in read-out
// order ahead of their symbols and wait in a small queue, whose head picks the
// route of the frame now streaming. A single copy (copy 0 with LAST_COPY)
// passes to word entry with its LLRs sign-extended and a word header on the
// first symbol of each codeword, and every other frame is consumed at full
// rate and counted. The combining store will add routes that open, add into
// and replay slots.
module cbt_combine
  import cbt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Frames in read-out order
    input  logic                           buffer_combine_desc_valid,
    output logic                           combine_buffer_desc_ready,
    input  frame_desc_t                    buffer_combine_desc,
    // Symbols
    input  logic                           buffer_combine_valid,
    output logic                           combine_buffer_ready,
    input  logic        [SOFT_TDATA_W-1:0] buffer_combine_llr,
    input  logic                           buffer_combine_poison,
    input  logic                           buffer_combine_first,
    input  logic                           buffer_combine_last,
    input  logic                           buffer_combine_frame_last,
    input  logic        [    CW_IDX_W-1:0] buffer_combine_cw_index,
    input  logic                           buffer_combine_incomplete,
    // Word entry
    output logic                           comb_entry_valid,
    input  logic                           comb_entry_ready,
    output sym_llr_t                       comb_entry_llr,
    output logic                           comb_entry_first,
    output logic                           comb_entry_last,
    output logic                           comb_entry_poison,
    output word_hdr_t                      comb_entry_hdr,
    // Events
    output logic                           frame_multicopy_dropped
);

  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  typedef enum logic {
    ROUTE_PASS = 1'b0,
    ROUTE_DROP = 1'b1
  } route_e;

  logic                           desc_head_valid;
  logic                           desc_pop;
  logic        [DESC_COUNT_W-1:0] desc_count;

  // The beat count and the queue's own ready are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t                    desc_head;
  logic                           desc_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  route_e                         route;
  logic                           symbol_take;

  // Frame queue
  cbt_fifo #(
      .WIDTH($bits(frame_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buffer_combine_desc_valid && combine_buffer_desc_ready),
      .in_ready (desc_in_ready),
      .in_data  (buffer_combine_desc),
      .out_valid(desc_head_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count),
      .clear    (1'b0)
  );

  assign combine_buffer_desc_ready = (desc_count != DESC_COUNT_W'(DESC_DEPTH));

  // Route of the streaming frame
  assign route = ((desc_head.copy == '0) && desc_head.last_copy) ? ROUTE_PASS : ROUTE_DROP;

  assign combine_buffer_ready = desc_head_valid && ((route == ROUTE_DROP) || comb_entry_ready);
  assign symbol_take = buffer_combine_valid && combine_buffer_ready;
  assign desc_pop = symbol_take && buffer_combine_frame_last;

  // Word entry
  assign comb_entry_valid = buffer_combine_valid && desc_head_valid && (route == ROUTE_PASS);
  assign comb_entry_first = buffer_combine_first;
  assign comb_entry_last = buffer_combine_last;
  assign comb_entry_poison = buffer_combine_poison;

  for (genvar bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin : g_extend
    localparam int unsigned SIGN = bit_index * LLR_IN_W + LLR_IN_W - 1;
    assign comb_entry_llr[bit_index] = {
      {(LLR_W - LLR_IN_W) {buffer_combine_llr[SIGN]}},
      buffer_combine_llr[bit_index*LLR_IN_W+:LLR_IN_W]
    };
  end

  always_comb begin
    comb_entry_hdr              = '0;
    comb_entry_hdr.prof         = desc_head.prof;
    comb_entry_hdr.tag          = desc_head.tag;
    comb_entry_hdr.cw_index     = buffer_combine_cw_index;
    comb_entry_hdr.copies       = '0;
    comb_entry_hdr.length_error = desc_head.length_error;
    comb_entry_hdr.incomplete   = buffer_combine_incomplete;
    comb_entry_hdr.poisoned     = 1'b0;
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_multicopy_dropped <= 1'b0;
    end else begin
      frame_multicopy_dropped <= desc_pop && (route == ROUTE_DROP);
    end
  end

endmodule
