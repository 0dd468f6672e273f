// Assertions for cbt_soft_chunks
module cbt_soft_chunks_sva
  import cbt_pkg::*;
  import cbt_interp_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ctrl_chunks_active,
    input logic                                         interp_ctrl_valid,
    input logic                                         interp_ctrl_ready,
    input logic                                         fact_interp_rd_en,
    input logic                         [  CHUNK_W-1:0] fact_interp_rd_chunk,
    input logic                                         factor_poly_rd_en,
    input logic                         [ELEMENT_W-1:0] factor_poly_component,
    input cbt_factor_pkg::coeff_block_t                 poly_factor_rd_data,
    input logic                                         clear
);

  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  // A clear takes effect at the end of its cycle, so the properties stand
  // down in the clear cycle and the one after it, which covers any attempt
  // that samples the clear cycle
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear || clear_q);

  // Clear
  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> !interp_ctrl_ready);

  // Chunks 0 to 7 in order, one per cycle, and the result only after the last
  a_first_chunk :
  assert property ($rose(fact_interp_rd_en) |-> fact_interp_rd_chunk == '0);

  a_chunk_order :
  assert property (fact_interp_rd_en && fact_interp_rd_chunk != '0 |-> $past(
      fact_interp_rd_en
  ) && fact_interp_rd_chunk == $past(
      fact_interp_rd_chunk
  ) + 1'b1);

  a_result_after_copy :
  assert property (interp_ctrl_ready |-> ctrl_chunks_active && interp_ctrl_valid
                   && !fact_interp_rd_en && !$past(
      fact_interp_rd_en
  ));

  // The factorizer reads only once the buffer is loaded
  a_factor_after_copy :
  assert property (factor_poly_rd_en |-> !ctrl_chunks_active);

  // A component outside the basis reads as zero
  a_outside_zero :
  assert property (factor_poly_rd_en && factor_poly_component >= ELEMENT_W'(ELEMENTS)
                   |=> poly_factor_rd_data == '0);

endmodule

bind cbt_soft_chunks cbt_soft_chunks_sva u_cbt_soft_chunks_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_chunks_active   (ctrl_chunks_active),
    .interp_ctrl_valid    (interp_ctrl_valid),
    .interp_ctrl_ready    (interp_ctrl_ready),
    .fact_interp_rd_en    (fact_interp_rd_en),
    .fact_interp_rd_chunk (fact_interp_rd_chunk),
    .factor_poly_rd_en    (factor_poly_rd_en),
    .factor_poly_component(factor_poly_rd_addr.component),
    .poly_factor_rd_data  (poly_factor_rd_data),
    .clear                (clear)
);
