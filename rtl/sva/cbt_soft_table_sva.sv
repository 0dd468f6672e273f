// Assertions for cbt_soft_table
module cbt_soft_table_sva
  import cbt_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ctrl_table_start,
    input logic [POS_W-1:0] n,
    input logic             table_reenc_rd_en,
    input logic [POS_W-1:0] table_reenc_rd_addr,
    input logic             table_write,
    input logic             table_ctrl_done,
    input logic             select_table_rd_en,
    input logic             clear
);

  // Writes of the current walk
  logic [POS_W:0] writes_q;
  logic           clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
      clear_q  <= 1'b0;
    end else begin
      clear_q <= clear;
      if (clear || ctrl_table_start) begin
        writes_q <= '0;
      end else if (table_write) begin
        writes_q <= writes_q + 1'b1;
      end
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
  assert property (disable iff (!rst_n) clear |=> !table_reenc_rd_en && !table_write
                   && !table_ctrl_done);

  // The walk reads ranks 0 to n - 1 and writes every position once
  a_walk_in_range :
  assert property (table_reenc_rd_en |-> table_reenc_rd_addr < n);

  a_walk_complete :
  assert property ($rose(table_ctrl_done) |-> writes_q == (POS_W + 1)'(n));

  // A write wins over a read, so the selector reads only after the walk
  a_select_after_walk :
  assert property (select_table_rd_en |-> table_ctrl_done && !table_write);

endmodule

bind cbt_soft_table cbt_soft_table_sva u_cbt_soft_table_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_table_start   (ctrl_table_start),
    .n                  (n),
    .table_reenc_rd_en  (table_reenc_rd_en),
    .table_reenc_rd_addr(table_reenc_rd_addr),
    .table_write        (table_write),
    .table_ctrl_done    (table_ctrl_done),
    .select_table_rd_en (select_table_rd_en),
    .clear              (clear)
);
