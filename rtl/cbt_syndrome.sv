// Syndrome unit. Every lane i runs Horner's rule S_i <- S_i * alpha^(fcr+i) + r
// on the word as it streams in, highest position first, so one symbol is taken
// per cycle and the virtual zeros of a shortened code cost nothing. The last
// symbol moves the finished syndromes into an output register, where they wait
// for the solver while the next word accumulates. Only a last symbol can stall,
// so entry_syn_ready depends on entry_syn_last, and on syn_kes_ready.
module cbt_syndrome
  import cbt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   entry_syn_valid,
    output logic                   entry_syn_ready,
    input  logic       [SYM_W-1:0] entry_syn_sym,
    input  logic                   entry_syn_first,
    input  logic                   entry_syn_last,
    input  logic                   entry_syn_poison,
    input  word_ctx_t              entry_syn_ctx,
    output logic                   syn_kes_valid,
    input  logic                   syn_kes_ready,
    output syndromes_t             syn_kes_syndromes,
    output word_ctx_t              syn_kes_ctx
);

  logic                    entry_fire;
  logic                    out_free;
  logic                    out_load;

  word_ctx_t               word_ctx_q;
  word_ctx_t               word_ctx_next;
  logic       [  NK_W-1:0] word_nk;
  logic       [NK_MAX-1:0] lane_active;

  syndromes_t              acc_q;
  syndromes_t              acc_product;
  syndromes_t              acc_next;

  logic                    out_valid_q;
  syndromes_t              out_syndromes_q;
  word_ctx_t               out_ctx_q;

  // Handshakes
  assign out_free        = !out_valid_q || syn_kes_ready;
  assign entry_syn_ready = out_free || !entry_syn_last;
  assign entry_fire      = entry_syn_valid && entry_syn_ready;
  assign out_load        = entry_fire && entry_syn_last;

  // Context of the word being accumulated, poison sticky over the word
  always_comb begin
    word_ctx_next = entry_syn_first ? entry_syn_ctx : word_ctx_q;
    word_ctx_next.hdr.poisoned = word_ctx_next.hdr.poisoned | entry_syn_poison;
  end

  // Lanes at or above nk stay zero
  assign word_nk = word_ctx_next.hdr.prof.nk;

  always_comb begin
    for (int unsigned lane = 0; lane < NK_MAX; lane++) begin
      lane_active[lane] = (NK_W + 1)'(lane) < {1'b0, word_nk};
    end
  end

  // Horner step per lane. The first symbol restarts the lane, so the product
  // with the previous word's constants is never used.
  for (genvar lane = 0; lane < NK_MAX; lane++) begin : g_lane
    cbt_gf_mul u_horner_mul (
        .a_in       (acc_q[lane]),
        .b_in       (word_ctx_q.hdr.prof.roots[lane]),
        .red_in     (word_ctx_q.hdr.prof.red),
        .product_out(acc_product[lane])
    );

    assign acc_next[lane] = lane_active[lane] ?
        ((entry_syn_first ? '0 : acc_product[lane]) ^ entry_syn_sym) : '0;
  end

  // Accumulators
  always_ff @(posedge clk) begin
    if (entry_fire) begin
      acc_q      <= acc_next;
      word_ctx_q <= word_ctx_next;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_syndromes_q <= acc_next;
      out_ctx_q       <= word_ctx_next;
    end
  end

  assign syn_kes_valid     = out_valid_q;
  assign syn_kes_syndromes = out_syndromes_q;
  assign syn_kes_ctx       = out_ctx_q;

endmodule
