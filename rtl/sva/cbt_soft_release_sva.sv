// Assertions for cbt_soft_release
module cbt_soft_release_sva
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ctrl_release_check,
    input logic                                   ctrl_release_stream,
    input logic                                   ctrl_release_ext_en,
    input logic                [       POS_W-1:0] n,
    input logic                [       POS_W-1:0] k,
    input logic                                   select_release_best_valid,
    input logic                [      SLOT_W-1:0] select_release_best_slot,
    input logic                [       SLOTS-1:0] select_release_member,
    input logic                                   release_ctrl_check_done,
    input logic                                   release_ctrl_stream_done,
    input logic                [       SLOTS-1:0] release_word_rd_en,
    input logic                [       POS_W-1:0] release_word_rd_addr,
    input logic                                   release_llr_rd_en,
    input logic                                   release_dma_valid,
    input logic                                   release_dma_ready,
    input logic                [       SYM_W-1:0] release_dma_byte,
    input logic                                   release_dma_last,
    input logic                                   release_ext_valid,
    input logic                                   release_ext_ready,
    input ext_sym_t                               release_ext_data,
    input logic                                   release_ext_last,
    input logic                                   release_sched_fire,
    input logic                                   release_sched_last,
    input logic                                   checking_q,
    input logic                                   streaming_q,
    input logic                                   issue,
    input logic                                   fetch_valid_q,
    input logic                                   byte_push,
    input logic                                   byte_in_ready,
    input logic                                   position_push,
    input logic                                   position_in_ready,
    input logic                                   clear
);

  logic           clear_q;
  logic           ext_word;
  logic [SLOTS-1:0] expect_slots;
  logic [POS_W:0] reads_q;
  logic [POS_W:0] next_position_q;
  logic [POS_W:0] bytes_q;
  logic [POS_W:0] symbols_q;
  logic           dma_fire;
  logic           ext_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  // Reads a word of this mode must make at each position
  assign ext_word = ctrl_release_ext_en && select_release_best_valid;

  always_comb begin
    expect_slots = '0;
    if (ext_word) begin
      expect_slots = select_release_member;
    end else if (select_release_best_valid) begin
      expect_slots[select_release_best_slot] = 1'b1;
    end
  end

  assign dma_fire = release_dma_valid && release_dma_ready;
  assign ext_fire = release_ext_valid && release_ext_ready;

  // Reads, bytes and symbols since the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q         <= '0;
      next_position_q <= '0;
      bytes_q         <= '0;
      symbols_q       <= '0;
    end else if (clear || ctrl_release_check || ctrl_release_stream) begin
      reads_q         <= '0;
      next_position_q <= '0;
      bytes_q         <= '0;
      symbols_q       <= '0;
    end else begin
      reads_q         <= reads_q + (POS_W + 1)'(issue);
      next_position_q <= next_position_q + (POS_W + 1)'(issue);
      bytes_q         <= bytes_q + (POS_W + 1)'(dma_fire);
      symbols_q       <= symbols_q + (POS_W + 1)'(ext_fire);
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear || clear_q);

  // Reset and clear
  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |->
                   !release_dma_valid && !release_ext_valid && !checking_q && !streaming_q);

  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=>
                   !release_dma_valid && !release_ext_valid && !checking_q && !streaming_q);

  // Handshakes
  a_dma_stable :
  assert property (release_dma_valid && !release_dma_ready |=> release_dma_valid && $stable(
      release_dma_byte
  ) && $stable(
      release_dma_last
  ));

  a_ext_stable :
  assert property (release_ext_valid && !release_ext_ready |=> release_ext_valid && $stable(
      release_ext_data
  ) && $stable(
      release_ext_last
  ));

  a_command_idle :
  assert property (ctrl_release_check || ctrl_release_stream |->
                   !release_dma_valid && !release_ext_valid && !fetch_valid_q);

  // Every read of the release, in position order: all slots of the candidate
  // set and the LLR sums for an extrinsic word, the best slot for any other
  // word released OK, and the LLR sums alone for a FAILED word
  a_read_set :
  assert property (issue |-> release_word_rd_en == expect_slots
                   && release_llr_rd_en == (ext_word || !select_release_best_valid));

  a_read_order :
  assert property (issue |-> (POS_W + 1)'(release_word_rd_addr) == next_position_q);

  a_check_quiet :
  assert property (checking_q |-> !release_dma_valid && !release_ext_valid && !fetch_valid_q);

  a_check_complete :
  assert property (release_ctrl_check_done |-> reads_q == (POS_W + 1)'(ext_word ? n : k));

  a_check_bound :
  assert property (checking_q |-> reads_q <= (POS_W + 1)'(n));

  // No extrinsic value for a FAILED word or a profile without it
  a_ext_word_only :
  assert property (release_ext_valid |-> ext_word);

  a_message_bytes :
  assert property (dma_fire |-> release_dma_last == (bytes_q == (POS_W + 1)'(k - 1'b1)));

  a_ext_symbols :
  assert property (ext_fire |-> release_ext_last == (symbols_q == (POS_W + 1)'(n - 1'b1)));

  // Done only after the last byte and the last extrinsic symbol were taken
  a_stream_done :
  assert property (release_ctrl_stream_done |-> bytes_q + (POS_W + 1)'(dma_fire)
                   == (POS_W + 1)'(k) && symbols_q + (POS_W + 1)'(ext_fire)
                   == (ext_word ? (POS_W + 1)'(n) : '0));

  a_sched_last :
  assert property (release_sched_last |-> release_sched_fire);

  a_sched_fire :
  assert property (release_sched_fire == (dma_fire || ext_fire));

  a_release_room :
  assert property ((byte_push |-> byte_in_ready) and (position_push |-> position_in_ready));

endmodule

bind cbt_soft_release cbt_soft_release_sva u_cbt_soft_release_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctrl_release_check       (ctrl_release_check),
    .ctrl_release_stream      (ctrl_release_stream),
    .ctrl_release_ext_en      (ctrl_release_ext_en),
    .n                        (n),
    .k                        (k),
    .select_release_best_valid(select_release_best_valid),
    .select_release_best_slot (select_release_best_slot),
    .select_release_member    (select_release_member),
    .release_ctrl_check_done  (release_ctrl_check_done),
    .release_ctrl_stream_done (release_ctrl_stream_done),
    .release_word_rd_en       (release_word_rd_en),
    .release_word_rd_addr     (release_word_rd_addr),
    .release_llr_rd_en        (release_llr_rd_en),
    .release_dma_valid        (release_dma_valid),
    .release_dma_ready        (release_dma_ready),
    .release_dma_byte         (release_dma_byte),
    .release_dma_last         (release_dma_last),
    .release_ext_valid        (release_ext_valid),
    .release_ext_ready        (release_ext_ready),
    .release_ext_data         (release_ext_data),
    .release_ext_last         (release_ext_last),
    .release_sched_fire       (release_sched_fire),
    .release_sched_last       (release_sched_last),
    .checking_q               (checking_q),
    .streaming_q              (streaming_q),
    .issue                    (issue),
    .fetch_valid_q            (fetch_valid_q),
    .byte_push                (byte_push),
    .byte_in_ready            (byte_in_ready),
    .position_push            (position_push),
    .position_in_ready        (position_in_ready),
    .clear                    (clear)
);
