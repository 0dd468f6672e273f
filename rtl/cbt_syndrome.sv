// Syndrome unit. Every lane i runs Horner's rule S_i <- S_i * alpha^(fcr+i) + r
// on the word as it streams in, highest position first, so one symbol is taken
// per cycle and the virtual zeros of a shortened code cost nothing. Beside the
// lanes we count the word's erased symbols and keep the points of the first 32
// of them. The last symbol moves the finished syndromes and erasures into an
// output register, where they wait for the solver while the next word
// accumulates. Only a last symbol can stall, so entry_syn_ready depends on
// entry_syn_last, and on syn_kes_ready.
module cbt_syndrome
  import cbt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   entry_syn_valid,
    output logic                   entry_syn_ready,
    input  logic       [SYM_W-1:0] entry_syn_sym,
    input  logic                   entry_syn_erased,
    input  logic                   entry_syn_first,
    input  logic                   entry_syn_last,
    input  logic                   entry_syn_poison,
    input  word_ctx_t              entry_syn_ctx,
    output logic                   syn_kes_valid,
    input  logic                   syn_kes_ready,
    output syndromes_t             syn_kes_syndromes,
    output erasures_t              syn_kes_erasures,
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

  gf_t                     point_q;
  gf_t                     point_now;
  gf_t                     point_fold;
  erasures_t               erase_q;
  erasures_t               erase_base;
  erasures_t               erase_next;

  logic                    out_valid_q;
  syndromes_t              out_syndromes_q;
  erasures_t               out_erasures_q;
  word_ctx_t               out_ctx_q;

  // Multiply by alpha^-1: a right shift, folding in p(x) when bit 0 is set
  function automatic gf_t times_alpha_inv(input gf_t value, input gf_t fold);
    return {1'b0, value[SYM_W-1:1]} ^ (value[0] ? fold : '0);
  endfunction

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

  // Erasure points
  // The point of stream index s is alpha^(n-1-s), so it starts at alpha_top
  // and steps down by alpha^-1 in the word's own field.
  assign point_now  = entry_syn_first ? entry_syn_ctx.hdr.prof.alpha_top : point_q;
  assign point_fold = {1'b1, word_ctx_next.hdr.prof.user.poly[SYM_W-1:1]};
  assign erase_base = entry_syn_first ? '0 : erase_q;

  always_comb begin
    erase_next = erase_base;
    for (int unsigned slot = 0; slot < ERASE_POINTS; slot++) begin
      if (entry_syn_erased && (erase_base.count == ERASE_CNT_W'(slot))) begin
        erase_next.point[slot] = point_now;
      end
    end
    erase_next.count = erase_base.count + ERASE_CNT_W'(entry_syn_erased);
  end

  // Accumulators
  always_ff @(posedge clk) begin
    if (entry_fire) begin
      acc_q      <= acc_next;
      word_ctx_q <= word_ctx_next;
      point_q    <= times_alpha_inv(point_now, point_fold);
      erase_q    <= erase_next;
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
      out_erasures_q  <= erase_next;
      out_ctx_q       <= word_ctx_next;
    end
  end

  assign syn_kes_valid     = out_valid_q;
  assign syn_kes_syndromes = out_syndromes_q;
  assign syn_kes_erasures  = out_erasures_q;
  assign syn_kes_ctx       = out_ctx_q;

endmodule
