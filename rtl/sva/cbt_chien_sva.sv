// Assertions for cbt_chien
module cbt_chien_sva
  import cbt_pkg::*;
#(
    parameter int unsigned SLOT_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    kes_chien_valid,
    input logic                    kes_chien_ready,
    input logic                    chien_correct_valid,
    input logic                    chien_correct_ready,
    input err_list_t               chien_correct_errors,
    input syndromes_t              chien_correct_syndromes,
    input word_ctx_t               chien_correct_ctx,
    input logic                    horner_last_valid,
    input logic       [SLOT_W-1:0] horner_last_slot,
    input logic                    inv_valid,
    input logic       [SLOT_W-1:0] inv_slot,
    input logic       [   T_W-1:0] served,
    input logic       [  NK_W-1:0] length,
    input logic                    serve_root
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Output handshake
  a_output_stable :
  assert property (chien_correct_valid && !chien_correct_ready |=> chien_correct_valid && $stable(
      chien_correct_errors
  ) && $stable(
      chien_correct_syndromes
  ) && $stable(
      chien_correct_ctx
  ));

  // One word at a time
  a_input_when_idle :
  assert property (kes_chien_valid && kes_chien_ready |-> !chien_correct_valid);

  // Error list
  a_count_within_t :
  assert property (chien_correct_valid && chien_correct_errors.accepted
      |-> chien_correct_errors.count <= chien_correct_ctx.hdr.prof.t);

  a_count_zero_when_rejected :
  assert property (chien_correct_valid && !chien_correct_errors.accepted
      |-> chien_correct_errors.count == '0);

  for (genvar i = 0; i < T_MAX; i++) begin : g_entry
    a_index_below_n :
    assert property (chien_correct_valid
        && chien_correct_errors.accepted && (T_W'(i) < chien_correct_errors.count)
        |-> chien_correct_errors.index[i] < chien_correct_ctx.hdr.prof.user.n);

    if (i + 1 < T_MAX) begin : g_order
      a_index_ascending :
      assert property (chien_correct_valid
          && chien_correct_errors.accepted && (T_W'(i + 1) < chien_correct_errors.count)
          |-> chien_correct_errors.index[i] < chien_correct_errors.index[i+1]);
    end
  end

  a_served_within_list :
  assert property (served <= T_W'(T_MAX));

  a_served_within_length :
  assert property (serve_root |-> NK_W'(served) < length);

  // The inverse of a root's denominator meets its Omega value
  a_inverse_aligned :
  assert property (inv_valid == horner_last_valid);

  a_inverse_slot :
  assert property (inv_valid |-> inv_slot == horner_last_slot);

endmodule

bind cbt_chien cbt_chien_sva #(
    .SLOT_W(SLOT_W)
) u_cbt_chien_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .kes_chien_valid        (kes_chien_valid),
    .kes_chien_ready        (kes_chien_ready),
    .chien_correct_valid    (chien_correct_valid),
    .chien_correct_ready    (chien_correct_ready),
    .chien_correct_errors   (chien_correct_errors),
    .chien_correct_syndromes(chien_correct_syndromes),
    .chien_correct_ctx      (chien_correct_ctx),
    .horner_last_valid      (horner_valid_q[HORNER_STAGES]),
    .horner_last_slot       (horner_slot_q[HORNER_STAGES]),
    .inv_valid              (inv_valid),
    .inv_slot               (inv_slot),
    .served                 (served_q),
    .length                 (length_q),
    .serve_root             (serve_root)
);
