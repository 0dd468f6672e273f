// Chunk buffer between the interpolation engine and the factorizer. The
// chosen element is copied out of the interpolation engine chunk by chunk
// before its result is taken, so the engine is free for the next pass. The
// factorizer then reads block b of component j as places offset_j + 32 b to
// + 31 of the layout, taken from two buffered chunks by a byte rotation and
// cut to zero at the component's length, one cycle after its read.
module cbt_soft_chunks
  import cbt_pkg::*;
  import cbt_interp_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         ctrl_chunks_active,
    input  logic                         [   LIST_MAX:0] instantiated,
    input  logic                                         interp_ctrl_valid,
    output logic                                         interp_ctrl_ready,
    // The buffer takes the chosen element and its layout only
    /* verilator lint_off UNUSEDSIGNAL */
    input  interp_result_t                               interp_ctrl_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         fact_interp_rd_en,
    output logic                         [ELEMENT_W-1:0] fact_interp_rd_element,
    output logic                         [  CHUNK_W-1:0] fact_interp_rd_chunk,
    input  chunk_t                                       interp_fact_rd_data,
    input  logic                                         factor_poly_rd_en,
    input  cbt_factor_pkg::poly_addr_t                   factor_poly_rd_addr,
    output cbt_factor_pkg::coeff_block_t                 poly_factor_rd_data,
    input  logic                                         clear
);

  chunk_t [CHUNKS-1:0] chunk_q;
  logic [CHUNK_W:0] chunk_count_q;
  logic chunk_read_q;
  logic [CHUNK_W-1:0] chunk_index_q;
  span_t [ELEMENTS-1:0] layout_offset_q;
  span_t [ELEMENTS-1:0] layout_length_q;
  logic [SPAN_W:0] poly_place;
  logic [CHUNK_W+1:0] poly_chunk;
  chunk_t poly_low;
  chunk_t poly_high;
  chunk_t poly_shifted;
  cbt_factor_pkg::coeff_block_t poly_masked;
  cbt_factor_pkg::coeff_block_t poly_data_q;

  // Copy of the chosen element, then the result is taken
  assign fact_interp_rd_en = ctrl_chunks_active && !chunk_count_q[CHUNK_W];
  assign fact_interp_rd_element = interp_ctrl_result.chosen;
  assign fact_interp_rd_chunk = chunk_count_q[CHUNK_W-1:0];
  assign interp_ctrl_ready = ctrl_chunks_active && chunk_count_q[CHUNK_W] && !chunk_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_count_q <= '0;
      chunk_read_q  <= 1'b0;
    end else if (clear) begin
      chunk_count_q <= '0;
      chunk_read_q  <= 1'b0;
    end else begin
      chunk_read_q <= fact_interp_rd_en;
      if (!ctrl_chunks_active) begin
        chunk_count_q <= '0;
      end else if (fact_interp_rd_en) begin
        chunk_count_q <= chunk_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fact_interp_rd_en) begin
      chunk_index_q <= fact_interp_rd_chunk;
    end
    if (chunk_read_q) begin
      chunk_q[chunk_index_q] <= interp_fact_rd_data;
    end
    if (interp_ctrl_valid && interp_ctrl_ready) begin
      layout_offset_q <= interp_ctrl_result.offset;
      layout_length_q <= interp_ctrl_result.length;
    end
  end

  // Factorizer read of block b of component j
  always_comb begin
    logic [ELEMENT_W-1:0] component;
    logic                 component_live;
    component      = factor_poly_rd_addr.component;
    component_live = component < ELEMENT_W'(ELEMENTS);
    if (!component_live) begin
      component = '0;
    end
    poly_place  = (SPAN_W + 1)'(layout_offset_q[component])
        + (SPAN_W + 1)'({factor_poly_rd_addr.block, LANE_IDX_W'(0)});
    poly_chunk = poly_place[SPAN_W:LANE_IDX_W];
    poly_low = (poly_chunk < (CHUNK_W + 2)'(CHUNKS)) ? chunk_q[poly_chunk[CHUNK_W-1:0]] : '0;
    poly_high   = (poly_chunk + 1'b1 < (CHUNK_W + 2)'(CHUNKS)) ?
        chunk_q[CHUNK_W'(poly_chunk + 1'b1)] : '0;
    poly_shifted = chunk_t'({poly_high, poly_low} >> {poly_place[LANE_IDX_W-1:0], 3'b000});
    for (int unsigned lane = 0; lane < CHUNK_LANES; lane++) begin
      poly_masked[lane] = (component_live && instantiated[component]
          && (SPAN_W + 1)'({factor_poly_rd_addr.block, LANE_IDX_W'(lane)})
          < (SPAN_W + 1)'(layout_length_q[component])) ? poly_shifted[lane] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (factor_poly_rd_en) begin
      poly_data_q <= poly_masked;
    end
  end

  assign poly_factor_rd_data = poly_data_q;

endmodule
