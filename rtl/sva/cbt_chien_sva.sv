// Assertions for cbt_chien
module cbt_chien_sva
  import cbt_pkg::*;
#(
    parameter int unsigned SLOT_W = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         kes_chien_valid,
    input logic                         kes_chien_ready,
    input logic                         chien_correct_valid,
    input logic                         chien_correct_ready,
    input logic                         chien_correct_bank,
    input logic                         chien_correct_accepted,
    input logic       [       NK_W-1:0] chien_correct_count,
    input logic       [ERASE_CNT_W-1:0] chien_correct_erasures,
    input syndromes_t                   chien_correct_syndromes,
    input word_ctx_t                    chien_correct_ctx,
    input logic                         chien_correct_root_valid,
    input logic       [     SLOT_W-1:0] chien_correct_root_slot,
    input logic       [      POS_W-1:0] chien_correct_root_index,
    input logic                         chien_correct_value_valid,
    input logic       [     SLOT_W-1:0] chien_correct_value_slot,
    input logic                         correct_chien_release_valid,
    input logic                         correct_chien_release_bank,
    input logic       [            1:0] bank_busy,
    input logic                         locator_ok,
    input logic       [       NK_W-1:0] length,
    input logic                         horner_last_valid,
    input logic       [     SLOT_W-1:0] horner_last_slot,
    input logic                         inv_valid,
    input logic       [     SLOT_W-1:0] inv_slot,
    input logic       [       NK_W-1:0] served,
    input logic       [       NK_W-1:0] found,
    input logic                         serve_root,
    input logic                         scanning
);

  // Index of the last root written, to check stream order
  logic             root_seen_q;
  logic [POS_W-1:0] root_last_q;
  logic [NK_W-1:0]  value_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_seen_q  <= 1'b0;
      root_last_q  <= '0;
      value_next_q <= '0;
    end else begin
      if (kes_chien_valid && kes_chien_ready) begin
        root_seen_q  <= 1'b0;
        value_next_q <= '0;
      end
      if (chien_correct_root_valid) begin
        root_seen_q <= 1'b1;
        root_last_q <= chien_correct_root_index;
      end
      if (chien_correct_value_valid) begin
        value_next_q <= value_next_q + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Header handshake
  a_header_stable :
  assert property (chien_correct_valid && !chien_correct_ready |=> chien_correct_valid && $stable(
      chien_correct_bank
  ) && $stable(
      chien_correct_accepted
  ) && $stable(
      chien_correct_count
  ) && $stable(
      chien_correct_erasures
  ) && $stable(
      chien_correct_syndromes
  ) && $stable(
      chien_correct_ctx
  ));

  // One word at a time, and a bank released only while in use
  a_load_after_header :
  assert property (kes_chien_valid && kes_chien_ready |-> !chien_correct_valid);

  a_release_busy :
  assert property (correct_chien_release_valid |-> bank_busy[correct_chien_release_bank]);

  // Roots: a rejected locator finds none, at most L and at most 32 of them,
  // every one below n and in stream order
  a_no_roots_when_rejected :
  assert property (serve_root |-> locator_ok);

  a_served_within_length :
  assert property (serve_root |-> served < length && served < NK_W'(NK_MAX));

  a_found_within_length :
  assert property (scanning |-> found <= length);

  a_count_when_rejected :
  assert property (chien_correct_valid && !locator_ok |-> chien_correct_count == '0);

  a_accepted_count :
  assert property (chien_correct_valid && chien_correct_accepted
      |-> chien_correct_count == length && length <= NK_W'(NK_MAX));

  // The decoding bound 2L - f <= n - k and the erasure limit
  a_accepted_within_bound :
  assert property (chien_correct_valid && chien_correct_accepted
      |-> ((NK_W + ERASE_CNT_W + 1)'(chien_correct_count) << 1)
      <= (NK_W + ERASE_CNT_W + 1)'(chien_correct_ctx.hdr.prof.nk)
      + (NK_W + ERASE_CNT_W + 1)'(chien_correct_erasures));

  a_accepted_within_erase_limit :
  assert property (chien_correct_valid && chien_correct_accepted
      && chien_correct_ctx.hdr.prof.user.erase_en
      |-> chien_correct_erasures <= ERASE_CNT_W'(chien_correct_ctx.hdr.prof.user.erase_max));

  a_root_below_n :
  assert property (chien_correct_root_valid
      |-> chien_correct_root_index < chien_correct_ctx.hdr.prof.user.n);

  a_root_ascending :
  assert property (chien_correct_root_valid && root_seen_q
      |-> chien_correct_root_index > root_last_q);

  a_value_in_order :
  assert property (chien_correct_value_valid |-> NK_W'(chien_correct_value_slot) == value_next_q);

  a_root_before_value :
  assert property (chien_correct_root_valid && chien_correct_value_valid
      |-> chien_correct_value_slot < chien_correct_root_slot);

  // The inverse of a root's denominator meets its Omega value
  a_inverse_aligned :
  assert property (inv_valid == horner_last_valid);

  a_inverse_slot :
  assert property (inv_valid |-> inv_slot == horner_last_slot);

endmodule

bind cbt_chien cbt_chien_sva #(
    .SLOT_W(SLOT_W)
) u_cbt_chien_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .kes_chien_valid            (kes_chien_valid),
    .kes_chien_ready            (kes_chien_ready),
    .chien_correct_valid        (chien_correct_valid),
    .chien_correct_ready        (chien_correct_ready),
    .chien_correct_bank         (chien_correct_bank),
    .chien_correct_accepted     (chien_correct_accepted),
    .chien_correct_count        (chien_correct_count),
    .chien_correct_erasures     (chien_correct_erasures),
    .chien_correct_syndromes    (chien_correct_syndromes),
    .chien_correct_ctx          (chien_correct_ctx),
    .chien_correct_root_valid   (chien_correct_root_valid),
    .chien_correct_root_slot    (chien_correct_root_slot),
    .chien_correct_root_index   (chien_correct_root_index),
    .chien_correct_value_valid  (chien_correct_value_valid),
    .chien_correct_value_slot   (chien_correct_value_slot),
    .correct_chien_release_valid(correct_chien_release_valid),
    .correct_chien_release_bank (correct_chien_release_bank),
    .bank_busy                  (bank_busy_q),
    .locator_ok                 (locator_ok_q),
    .length                     (length_q),
    .horner_last_valid          (horner_valid_q[HORNER_STAGES]),
    .horner_last_slot           (horner_slot_q[HORNER_STAGES]),
    .inv_valid                  (inv_valid),
    .inv_slot                   (inv_slot),
    .served                     (served_q),
    .found                      (found_q),
    .serve_root                 (serve_root),
    .scanning                   (state_q == ST_SCAN || state_q == ST_TAIL)
);
