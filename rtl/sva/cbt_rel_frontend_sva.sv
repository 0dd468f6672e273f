// Assertions for cbt_rel_frontend
module cbt_rel_frontend_sva
  import cbt_pkg::*;
  import cbt_soft_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctrl_fe_valid,
    input logic                   ctrl_fe_ready,
    input fe_cmd_t                ctrl_fe_cmd,
    input logic                   fe_ret_rd_en,
    input logic                   ret_fe_rd_valid,
    input logic                   fe_sort_key_valid,
    input sort_key_t              fe_sort_key,
    input logic                   fe_ctrl_valid,
    input logic                   fe_ctrl_ready,
    input fe_done_t               fe_ctrl_done,
    input logic                   reader_rel_rd_en,
    input logic                   valid_s11,
    input rel_entry_t             entry_s11,
    input logic       [POS_W-1:0] write_index_q,
    input logic       [POS_W-1:0] n_q,
    input logic                   clear
);

  // Keys given to the sort in the current word
  logic [POS_W:0] keys_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keys_q <= '0;
    end else if (clear) begin
      keys_q <= '0;
    end else if (fe_sort_key_valid) begin
      keys_q <= fe_sort_key.first ? (POS_W + 1)'(1) : keys_q + 1'b1;
    end
  end

  // A clear takes effect at the end of its cycle, so the properties stand
  // down in the clear cycle and the one after it, which covers any attempt
  // that samples the clear cycle
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear || clear_q);

  // A clear leaves the unit idle and quiet
  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> ctrl_fe_ready && !fe_ctrl_valid && !fe_ret_rd_en
                   && !fe_sort_key_valid && !valid_s11);

  // Handshakes
  a_cmd_stable :
  assert property (ctrl_fe_valid && !ctrl_fe_ready |=> ctrl_fe_valid && $stable(ctrl_fe_cmd));

  a_done_stable :
  assert property (fe_ctrl_valid && !fe_ctrl_ready |=> fe_ctrl_valid && $stable(fe_ctrl_done));

  // Retention reads are answered in the next cycle
  a_retention_answer :
  assert property (fe_ret_rd_en |=> ret_fe_rd_valid);

  a_retention_unasked :
  assert property (!fe_ret_rd_en |=> !ret_fe_rd_valid);

  // A reader never meets a front end write on the single port
  a_reader_not_during_write :
  assert property (reader_rel_rd_en |-> !valid_s11);

  // Every position gave one key in range
  a_key_range :
  assert property (fe_sort_key_valid |-> fe_sort_key.normalizer <= NORM_W'(NORM_MAX));

  a_keys_per_word :
  assert property (fe_ctrl_valid |-> keys_q == (POS_W + 1)'(n_q));

  // Written entries: rank 0 is the hard decision at the normalizer, and the
  // runners-up differ from it and come in penalty order
  a_write_in_word :
  assert property (valid_s11 |-> write_index_q < n_q);

  a_hard_penalty :
  assert property (valid_s11 |-> entry_s11.penalty[0] == PEN_W'(entry_s11.normalizer));

  a_penalty_order :
  assert property (valid_s11 |-> entry_s11.penalty[1] >= entry_s11.penalty[0]
      && entry_s11.penalty[2] >= entry_s11.penalty[1]
      && entry_s11.penalty[3] >= entry_s11.penalty[2]);

  a_runners_up_differ :
  assert property (valid_s11 |-> entry_s11.cand[1] != entry_s11.cand[0]
      && entry_s11.cand[2] != entry_s11.cand[0] && entry_s11.cand[3] != entry_s11.cand[0]
      && entry_s11.cand[1] != entry_s11.cand[2] && entry_s11.cand[2] != entry_s11.cand[3]
      && entry_s11.cand[1] != entry_s11.cand[3]);

endmodule

bind cbt_rel_frontend cbt_rel_frontend_sva u_cbt_rel_frontend_sva (.*);
