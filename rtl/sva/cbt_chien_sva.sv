// Assertions for cbt_chien
module cbt_chien_sva
  import cbt_pkg::*;
#(
    parameter  int unsigned SLOT_W = 5,
    parameter  int unsigned BANKS  = 2,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         kes_chien_valid,
    input logic                         kes_chien_ready,
    input logic       [      POS_W-1:0] kes_chien_n,
    input logic                         chien_correct_valid,
    input logic                         chien_correct_ready,
    input logic       [BANK_W-1:0] chien_correct_bank,
    input logic                         chien_correct_accepted,
    input logic       [       NK_W-1:0] chien_correct_count,
    input logic       [ERASE_CNT_W-1:0] chien_correct_erasures,
    input syndromes_t                   chien_correct_syndromes,
    input word_ctx_t                    chien_correct_ctx,
    input logic                         chien_correct_clear,
    input logic                         chien_correct_root_valid,
    input logic       [BANK_W-1:0] chien_correct_root_bank,
    input logic       [     SLOT_W-1:0] chien_correct_root_slot,
    input logic       [      POS_W-1:0] chien_correct_root_index,
    input logic                         chien_correct_value_valid,
    input logic       [BANK_W-1:0] chien_correct_value_bank,
    input logic       [     SLOT_W-1:0] chien_correct_value_slot,
    input logic                         correct_chien_release_valid,
    input logic       [BANK_W-1:0] correct_chien_release_bank,
    input logic       [ BANKS-1:0] bank_busy,
    input logic       [BANK_W-1:0] bank_next,
    input logic       [       NK_W-1:0] bank_pending,
    input logic                         locator_ok,
    input logic       [       NK_W-1:0] length,
    input logic                         horner_last_valid,
    input logic       [     SLOT_W-1:0] horner_last_slot,
    input logic                         inv_valid,
    input logic       [     SLOT_W-1:0] inv_slot,
    input logic       [       NK_W-1:0] served,
    input logic       [       NK_W-1:0] found,
    input logic       [       NK_W-1:0] found_next,
    input logic                         block_push,
    input logic                         scan_end,
    input logic                         serve_root,
    input logic                         scanning
);

  // Per bank: n of its word, the index of the last root written, to check
  // stream order, and the next value expected
  logic [BANKS-1:0] root_seen_q;
  logic [POS_W-1:0]      root_last_q [BANKS];
  logic [POS_W-1:0]      bank_n_q    [BANKS];
  logic [NK_W-1:0]       value_next_q[BANKS];
  logic [NK_W-1:0]       root_next_q [BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_seen_q  <= '0;
      root_last_q  <= '{default: '0};
      bank_n_q     <= '{default: '0};
      value_next_q <= '{default: '0};
      root_next_q  <= '{default: '0};
    end else begin
      if (chien_correct_root_valid) begin
        root_seen_q[chien_correct_root_bank] <= 1'b1;
        root_last_q[chien_correct_root_bank] <= chien_correct_root_index;
        root_next_q[chien_correct_root_bank] <= NK_W'(chien_correct_root_slot) + 1'b1;
      end
      if (chien_correct_value_valid) begin
        value_next_q[chien_correct_value_bank] <= value_next_q[chien_correct_value_bank] + 1'b1;
      end
      if (kes_chien_valid && kes_chien_ready) begin
        root_seen_q[bank_next]  <= 1'b0;
        bank_n_q[bank_next]     <= kes_chien_n;
        value_next_q[bank_next] <= '0;
        root_next_q[bank_next]  <= '0;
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

  // A bank is taken only when released with no root left in flight, and
  // released only while in use
  a_load_free_bank :
  assert property (kes_chien_valid && kes_chien_ready |-> !bank_busy[bank_next] && bank_pending == '0);

  a_release_busy :
  assert property (correct_chien_release_valid |-> bank_busy[correct_chien_release_bank]);

  a_clear_alone :
  assert property (chien_correct_clear |-> !chien_correct_root_valid);

  a_root_bank_busy :
  assert property (chien_correct_root_valid |-> bank_busy[chien_correct_root_bank]);

  // Roots: a rejected locator finds none, at most L and at most 32 of them,
  // every one below n and in stream order
  a_no_roots_when_rejected :
  assert property (block_push |-> locator_ok);

  a_served_within_max :
  assert property (serve_root |-> served < NK_W'(NK_MAX));

  a_found_within_length :
  assert property (scanning |-> found <= length);

  a_count_when_rejected :
  assert property (scan_end && !locator_ok |-> found_next == '0);

  a_accepted_count :
  assert property (scan_end && locator_ok && found_next == length |-> length <= NK_W'(NK_MAX));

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
      |-> chien_correct_root_index < bank_n_q[chien_correct_root_bank]);

  a_root_ascending :
  assert property (chien_correct_root_valid && root_seen_q[chien_correct_root_bank]
      |-> chien_correct_root_index > root_last_q[chien_correct_root_bank]);

  a_root_in_order :
  assert property (chien_correct_root_valid
      |-> NK_W'(chien_correct_root_slot) == root_next_q[chien_correct_root_bank]);

  a_value_in_order :
  assert property (chien_correct_value_valid
      |-> NK_W'(chien_correct_value_slot) == value_next_q[chien_correct_value_bank]);

  a_value_after_root :
  assert property (chien_correct_value_valid
      |-> NK_W'(chien_correct_value_slot) < root_next_q[chien_correct_value_bank]);

  // The inverse of a root's denominator meets its Omega value
  a_inverse_aligned :
  assert property (inv_valid == horner_last_valid);

  a_inverse_slot :
  assert property (inv_valid |-> inv_slot == horner_last_slot);

endmodule

bind cbt_chien cbt_chien_sva #(
    .SLOT_W(SLOT_W),
    .BANKS (BANKS + SHORT_BANKS)
) u_cbt_chien_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .kes_chien_valid            (kes_chien_valid),
    .kes_chien_ready            (kes_chien_ready),
    .kes_chien_n                (kes_chien_ctx.hdr.prof.user.n),
    .chien_correct_valid        (chien_correct_valid),
    .chien_correct_ready        (chien_correct_ready),
    .chien_correct_bank         (chien_correct_bank),
    .chien_correct_accepted     (chien_correct_accepted),
    .chien_correct_count        (chien_correct_count),
    .chien_correct_erasures     (chien_correct_erasures),
    .chien_correct_syndromes    (chien_correct_syndromes),
    .chien_correct_ctx          (chien_correct_ctx),
    .chien_correct_clear        (chien_correct_clear),
    .chien_correct_root_valid   (chien_correct_root_valid),
    .chien_correct_root_bank    (chien_correct_root_bank),
    .chien_correct_root_slot    (chien_correct_root_slot),
    .chien_correct_root_index   (chien_correct_root_index),
    .chien_correct_value_valid  (chien_correct_value_valid),
    .chien_correct_value_bank   (chien_correct_value_bank),
    .chien_correct_value_slot   (chien_correct_value_slot),
    .correct_chien_release_valid(correct_chien_release_valid),
    .correct_chien_release_bank (correct_chien_release_bank),
    .bank_busy                  (bank_busy_q),
    .bank_next                  (bank_next),
    .bank_pending               (pending_q[bank_next]),
    .locator_ok                 (locator_ok_q),
    .length                     (length_q),
    .horner_last_valid          (horner_valid_q[HORNER_STAGES]),
    .horner_last_slot           (horner_slot_q[HORNER_STAGES]),
    .inv_valid                  (inv_valid),
    .inv_slot                   (inv_slot),
    .served                     (served_q[block.bank]),
    .found                      (found_q),
    .found_next                 (found_d),
    .block_push                 (block_push),
    .scan_end                   (scan_end),
    .serve_root                 (serve_root),
    .scanning                   (state_q == ST_SCAN)
);
