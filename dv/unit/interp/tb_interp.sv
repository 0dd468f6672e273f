// Testbench top for the interpolation engine, command and item fields in plain ports
module tb_interp
  import cbt_pkg::*;
  import cbt_interp_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // Command
    input  logic                              cmd_valid,
    output logic                              cmd_ready,
    input  logic [                 SYM_W-1:0] cmd_poly,
    input  logic [                 POS_W-1:0] cmd_k,
    input  logic [           ORDER_MAX_W-1:0] cmd_m_r,
    input  logic [                LIST_W-1:0] cmd_list_size,
    input  logic [          CONS_COUNT_W-1:0] cmd_constraints,
    input  logic [              ELEMENTS-1:0] cmd_instantiated,
    input  logic [                 POS_W-1:0] cmd_roots,
    input  logic [          CONS_COUNT_W-1:0] cmd_issued,
    // Items
    input  logic                              item_valid,
    output logic                              item_ready,
    input  logic [                       1:0] item_kind,
    input  logic [                 SYM_W-1:0] item_x,
    input  logic [                 SYM_W-1:0] item_y,
    input  logic [           ORDER_MAX_W-1:0] item_r,
    input  logic [             ELEMENT_W-1:0] item_s,
    // Result
    output logic                              result_valid,
    input  logic                              result_ready,
    output logic [$bits(interp_result_t)-1:0] result,
    // Polynomial read
    input  logic                              rd_en,
    input  logic [             ELEMENT_W-1:0] rd_element,
    input  logic [               CHUNK_W-1:0] rd_chunk,
    output logic [        $bits(chunk_t)-1:0] rd_data
);

  interp_cmd_t    cmd;
  interp_item_t   item;
  interp_result_t result_struct;
  chunk_t         rd_chunk_data;

  assign cmd = '{
          poly: cmd_poly,
          k: cmd_k,
          m_r: cmd_m_r,
          list_size: cmd_list_size,
          constraints: cmd_constraints,
          instantiated: cmd_instantiated,
          roots: cmd_roots,
          issued: cmd_issued
      };

  assign item = '{kind: item_kind_e'(item_kind), x: item_x, y: item_y, r: item_r, s: item_s};

  cbt_interp u_interp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_interp_valid     (cmd_valid),
      .ctrl_interp_ready     (cmd_ready),
      .ctrl_interp_cmd       (cmd),
      .ctrl_interp_item_valid(item_valid),
      .ctrl_interp_item_ready(item_ready),
      .ctrl_interp_item      (item),
      .interp_ctrl_valid     (result_valid),
      .interp_ctrl_ready     (result_ready),
      .interp_ctrl_result    (result_struct),
      .fact_interp_rd_en     (rd_en),
      .fact_interp_rd_element(rd_element),
      .fact_interp_rd_chunk  (rd_chunk),
      .interp_fact_rd_data   (rd_chunk_data),
      .clear                 (1'b0)
  );

  assign result  = result_struct;
  assign rd_data = rd_chunk_data;

endmodule
