// By-stream table for the selector. Once the re-encoder is done, one walk
// over the sort ranks reads its result RAM and writes {in R, psi, F} of every
// position into a RAM addressed by stream index, which is what the rebuild
// reads. The walk takes n + 2 cycles and runs beside the first assignment.
module cbt_soft_table
  import cbt_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       ctrl_table_word,
    input  logic                                       ctrl_table_start,
    input  logic                                       ctrl_table_reenc,
    input  logic                           [POS_W-1:0] n,
    input  logic                           [POS_W-1:0] k,
    output logic                                       table_reenc_rd_en,
    output logic                           [POS_W-1:0] table_reenc_rd_addr,
    // Only the position, psi and the factor are copied
    /* verilator lint_off UNUSEDSIGNAL */
    input  cbt_reencode_pkg::reenc_entry_t             reenc_table_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       table_ctrl_done,
    input  logic                                       select_table_rd_en,
    input  logic                           [POS_W-1:0] select_table_rd_addr,
    output cbt_factor_pkg::reenc_entry_t               table_select_rd_data,
    output logic                                       table_select_rd_parity_error,
    input  logic                                       clear
);

  localparam int unsigned TABLE_W = $bits(cbt_factor_pkg::reenc_entry_t);

  logic copy_active_q;
  logic [POS_W-1:0] copy_rank_q;
  logic copy_read;
  logic copy_write_q;
  logic copy_in_r_q;
  logic copy_done_q;
  logic table_write;
  logic [POS_W-1:0] table_address;
  cbt_factor_pkg::reenc_entry_t table_write_data;

  assign copy_read = copy_active_q;
  assign table_reenc_rd_en = copy_read;
  assign table_reenc_rd_addr = copy_rank_q;
  assign table_ctrl_done = copy_done_q;

  // One rank per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_write_q  <= 1'b0;
      copy_done_q   <= 1'b0;
    end else if (clear) begin
      copy_active_q <= 1'b0;
      copy_write_q  <= 1'b0;
      copy_done_q   <= 1'b0;
    end else begin
      copy_write_q <= copy_read;
      if (ctrl_table_start) begin
        copy_active_q <= 1'b1;
        copy_done_q   <= 1'b0;
      end else if (copy_read && copy_rank_q == n - 1'b1) begin
        copy_active_q <= 1'b0;
      end
      if (copy_write_q && !copy_active_q) begin
        copy_done_q <= 1'b1;
      end
      if (ctrl_table_word) begin
        copy_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_table_reenc) begin
      copy_rank_q <= '0;
    end else if (copy_read) begin
      copy_rank_q <= copy_rank_q + 1'b1;
    end
    if (copy_read) begin
      copy_in_r_q <= copy_rank_q < k;
    end
  end

  // The copy's writes win over the selector's reads, which come much later
  assign table_write = copy_write_q;
  assign table_address = table_write ? reenc_table_rd_data.position : select_table_rd_addr;
  assign table_write_data.in_r = copy_in_r_q;
  assign table_write_data.psi = reenc_table_rd_data.psi;
  assign table_write_data.factor = reenc_table_rd_data.factor;

  cbt_ram_sp #(
      .WIDTH(TABLE_W),
      .DEPTH(N_MAX + 1)
  ) u_table_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (select_table_rd_en),
      .write_enable(table_write),
      .address     (table_address),
      .write_data  (table_write_data),
      .read_data   (table_select_rd_data),
      .parity_error(table_select_rd_parity_error),
      .clear       (clear)
  );

endmodule
