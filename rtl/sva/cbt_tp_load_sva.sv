// Checks for cbt_tp_load

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_tp_load_sva
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic                      sched_load_valid,
    input logic                      sched_load_ready,
    input tp_req_t                   sched_load_req,
    input logic                      load_ret_rd_en,
    input logic     [RET_SLOT_W-1:0] load_ret_rd_slot,
    input logic     [     POS_W-1:0] load_ret_rd_addr,
    input logic                      ret_load_rd_valid,
    input sym_llr_t                  ret_load_rd_data,
    input logic                      ret_load_rd_parity_error,
    input logic                      load_copy_wr_en,
    input logic     [     POS_W-1:0] load_copy_wr_addr,
    input sym_llr_t                  load_copy_wr_data,
    input logic                      load_patterns_valid,
    input logic                      load_patterns_ready,
    input tp_req_t                   load_patterns_req,
    input tp_word_t                  load_patterns_word,
    input logic                      load_patterns_parity_error
);

  // The offer comes n + 5 cycles after the take. The take, the answer to the
  // last read and three pipeline stages add to the n reads.
  localparam int unsigned OFFER_DELAY = 5;
  localparam int unsigned COUNT_W = POS_W + 2;

  logic                                  take;
  logic                                  offer_fire;
  logic                                  in_word_q;
  logic                                  clear_q;
  tp_req_t                               req_q;
  logic      [       POS_W:0]            word_n;
  logic      [       POS_W:0]            reads_q;
  logic      [       POS_W:0]            writes_q;
  logic      [   COUNT_W-1:0]            cycles_q;
  logic                                  answer_q;
  logic                                  parity_q;

  // Positions rebuilt from the copy writes, apart from the unit's pipeline
  logic      [     N_MAX-1:0]            shadow_erased_q;
  logic      [     N_MAX-1:0][REL_W-1:0] shadow_rel_q;
  logic      [     N_MAX-1:0][SYM_W-1:0] shadow_hard_q;
  logic      [     N_MAX-1:0][SYM_W-1:0] shadow_flip_q;
  gf_t       [     N_MAX-1:0]            alpha_power;
  gf_t                                   power;
  logic      [     POS_W-1:0]            write_exponent;
  erasures_t                             expect_erasures_q;

  logic                                  write_erased;
  logic      [     REL_W-1:0]            write_rel;
  logic      [     SYM_W-1:0]            write_hard;
  logic      [     SYM_W-1:0]            write_flip;

  logic      [TP_ETA_MAX-1:0]            test_used;
  logic      [TP_ETA_MAX-1:0][  POS_W:0] test_below;

  function automatic gf_t times_alpha(input gf_t value, input gf_t poly);
    return {value[SYM_W-2:0], 1'b0} ^ (value[SYM_W-1] ? poly : '0);
  endfunction

  function automatic logic [REL_W-1:0] magnitude_of(input llr_t sum);
    return (sum < 0) ? REL_W'(-int'(sum)) : REL_W'(sum);
  endfunction

  assign take       = sched_load_valid && sched_load_ready;
  assign offer_fire = load_patterns_valid && load_patterns_ready;
  assign word_n     = (POS_W + 1)'(req_q.esc.ctx.hdr.prof.user.n);

  // Powers of alpha in the word's field, for the points alpha^(n-1-s)
  always_comb begin
    power = gf_t'(1);
    for (int unsigned exponent = 0; exponent < N_MAX; exponent++) begin
      alpha_power[exponent] = power;
      power = times_alpha(power, req_q.esc.ctx.hdr.prof.user.poly);
    end
  end

  // Word in hand and its reads, answers and copy writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_word_q <= 1'b0;
      answer_q  <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      clear_q  <= clear;
      answer_q <= load_ret_rd_en && !clear;
      if (clear || offer_fire) begin
        in_word_q <= 1'b0;
      end else if (take) begin
        in_word_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      req_q    <= sched_load_req;
      reads_q  <= '0;
      writes_q <= '0;
      cycles_q <= '0;
      parity_q <= 1'b0;
    end else begin
      if (load_ret_rd_en) reads_q <= reads_q + 1'b1;
      if (load_copy_wr_en) writes_q <= writes_q + 1'b1;
      if (cycles_q != '1) cycles_q <= cycles_q + 1'b1;
      if (answer_q && ret_load_rd_valid && ret_load_rd_parity_error) parity_q <= 1'b1;
    end
  end

  // Rebuilt position: the smallest magnitude first, then the lowest bit
  // that has it
  always_comb begin
    write_rel  = REL_W'(128);
    write_hard = '0;
    write_flip = '0;
    for (int unsigned b = 0; b < BITS_PER_SYM; b++) begin
      write_hard[b] = load_copy_wr_data[b][LLR_W-1];
      if (magnitude_of(load_copy_wr_data[b]) < write_rel) begin
        write_rel = magnitude_of(load_copy_wr_data[b]);
      end
    end
    for (int b = BITS_PER_SYM - 1; b >= 0; b--) begin
      if (magnitude_of(load_copy_wr_data[b]) == write_rel) write_flip = SYM_W'(1) << b;
    end
    write_erased   = req_q.esc.ctx.hdr.prof.user.erase_en && (load_copy_wr_data == '0);
    write_exponent = POS_W'(word_n - 1'b1) - load_copy_wr_addr;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      expect_erasures_q <= '0;
    end else if (load_copy_wr_en) begin
      shadow_erased_q[load_copy_wr_addr] <= write_erased;
      shadow_rel_q[load_copy_wr_addr] <= write_rel;
      shadow_hard_q[load_copy_wr_addr] <= write_hard;
      shadow_flip_q[load_copy_wr_addr] <= write_flip;
      if (write_erased) begin
        expect_erasures_q.count <= expect_erasures_q.count + 1'b1;
        if (expect_erasures_q.count < ERASE_CNT_W'(ERASE_POINTS)) begin
          expect_erasures_q.point[expect_erasures_q.count[$clog2(ERASE_POINTS)-1:0]] <=
              alpha_power[write_exponent];
        end
      end
    end
  end

  // Positions of the word that are not erased and come before each test
  // position in (reliability, index) order
  always_comb begin
    for (int unsigned slot = 0; slot < TP_ETA_MAX; slot++) begin
      test_used[slot]  = (TP_ETA_W'(slot) < load_patterns_word.eta)
          && ((POS_W + 1)'(slot) < word_n - (POS_W + 1)'(expect_erasures_q.count));
      test_below[slot] = '0;
      if (load_patterns_valid && test_used[slot]) begin
        for (int unsigned index = 0; index < N_MAX; index++) begin
          if ((POS_W + 1)'(index) < word_n && !shadow_erased_q[index]
              && ({shadow_rel_q[index], POS_W'(index)}
                  < {shadow_rel_q[load_patterns_word.test[slot].index],
                     load_patterns_word.test[slot].index})) begin
            test_below[slot] = test_below[slot] + 1'b1;
          end
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  // A clear takes effect at the end of its cycle, so the properties stand
  // down in the clear cycle and the one after it
  default disable iff (!rst_n || clear || clear_q);

  // Known control
  a_control_known :
  assert property (disable iff (!rst_n) !$isunknown(
      {
        clear,
        sched_load_valid,
        sched_load_ready,
        load_ret_rd_en,
        ret_load_rd_valid,
        load_copy_wr_en,
        load_patterns_valid,
        load_patterns_ready
      }
  ));

  a_offer_known :
  assert property (load_patterns_valid |-> !$isunknown(
      {load_patterns_req, load_patterns_word, load_patterns_parity_error}
  ));

  // A clear drops the word
  a_clear_no_take :
  assert property (disable iff (!rst_n) clear |-> !sched_load_ready);

  a_clear_idle :
  assert property (disable iff (!rst_n) clear |=> !load_patterns_valid && !load_ret_rd_en
                   && !load_copy_wr_en);

  // Handshakes
  a_take_hold :
  assert property (sched_load_valid && !sched_load_ready |=> sched_load_valid && $stable(
      sched_load_req
  ));

  a_offer_hold :
  assert property (load_patterns_valid && !load_patterns_ready |=> load_patterns_valid && $stable(
      load_patterns_req
  ) && $stable(
      load_patterns_word
  ) && $stable(
      load_patterns_parity_error
  ));

  a_take_one_word :
  assert property (take |-> !in_word_q && !load_patterns_valid);

  a_offer_in_word :
  assert property (load_patterns_valid |-> in_word_q);

  // Reads of stream indices 0 to n - 1 of the word's slot, back to back
  a_read_in_word :
  assert property (load_ret_rd_en |-> in_word_q && reads_q < word_n);

  a_read_address :
  assert property (load_ret_rd_en |-> load_ret_rd_slot == req_q.esc.ctx.ret_slot
                   && (POS_W + 1)'(load_ret_rd_addr) == reads_q);

  a_read_back_to_back :
  assert property (in_word_q && reads_q != '0 && reads_q < word_n |-> load_ret_rd_en);

  a_retention_answer :
  assert property (load_ret_rd_en |=> ret_load_rd_valid);

  // One copy write per answer, in the next cycle, at the stream index
  a_copy_after_answer :
  assert property (answer_q && ret_load_rd_valid |=> load_copy_wr_en && load_copy_wr_data == $past(
      ret_load_rd_data
  ));

  a_copy_answered :
  assert property (load_copy_wr_en |-> $past(answer_q && ret_load_rd_valid));

  a_copy_address :
  assert property (load_copy_wr_en |-> in_word_q && writes_q < word_n
                   && (POS_W + 1)'(load_copy_wr_addr) == writes_q);

  // The offer comes a fixed time after the take, with every position in
  a_offer_delay :
  assert property ($rose(
      load_patterns_valid
  ) |-> cycles_q == COUNT_W'(word_n) + COUNT_W'(OFFER_DELAY - 1));

  a_offer_complete :
  assert property (load_patterns_valid |-> reads_q == word_n && writes_q == word_n);

  // Request, eta, parity and erasures
  a_offer_req :
  assert property (load_patterns_valid |-> load_patterns_req == req_q);

  a_offer_eta :
  assert property (load_patterns_valid |-> load_patterns_word.eta == req_q.eta);

  a_offer_parity :
  assert property (load_patterns_valid |-> load_patterns_parity_error == parity_q);

  a_offer_erasures :
  assert property (load_patterns_valid |-> load_patterns_word.erasures == expect_erasures_q);

  // Test positions are in the word, not erased and the eta least reliable in
  // (reliability, index) order, with their flip, point and hard decision. A
  // slot past eta is zero, and so is one past the positions that are not
  // erased, which a word within its profile's limits always has enough of.
  for (genvar slot = 0; slot < TP_ETA_MAX; slot++) begin : g_test
    a_test_zero_past_eta :
    assert property (load_patterns_valid && !test_used[slot] |-> load_patterns_word.test[slot] == '0);

    a_test_in_word :
    assert property (load_patterns_valid && test_used[slot]
                     |-> (POS_W + 1)'(load_patterns_word.test[slot].index) < word_n);

    a_test_not_erased :
    assert property (load_patterns_valid && test_used[slot]
                     |-> !shadow_erased_q[load_patterns_word.test[slot].index]);

    a_test_rank :
    assert property (load_patterns_valid && test_used[slot]
                     |-> test_below[slot] == (POS_W + 1)'(slot));

    a_test_position :
    assert property (load_patterns_valid && test_used[slot]
                     |-> load_patterns_word.test[slot].flip
                         == shadow_flip_q[load_patterns_word.test[slot].index]
                         && load_patterns_word.test[slot].hard
                         == shadow_hard_q[load_patterns_word.test[slot].index]
                         && load_patterns_word.test[slot].point
                         == alpha_power[POS_W'(word_n - 1'b1) - load_patterns_word.test[slot].index]);

    for (genvar later = slot + 1; later < TP_ETA_MAX; later++) begin : g_later
      a_test_distinct :
      assert property (load_patterns_valid && test_used[later]
                       |-> load_patterns_word.test[slot].index
                           != load_patterns_word.test[later].index);

      a_test_order :
      assert property (load_patterns_valid && test_used[later]
                       |-> {shadow_rel_q[load_patterns_word.test[slot].index],
                            load_patterns_word.test[slot].index}
                           < {shadow_rel_q[load_patterns_word.test[later].index],
                              load_patterns_word.test[later].index});
    end
  end

  // Covers
  c_offer_stalled :
  cover property (load_patterns_valid && !load_patterns_ready);

  c_parity_word :
  cover property (load_patterns_valid && load_patterns_parity_error);

  c_erasures_over_points :
  cover property (load_patterns_valid
                  && load_patterns_word.erasures.count > ERASE_CNT_W'(ERASE_POINTS));

  c_tie_of_tests :
  cover property (load_patterns_valid && test_used[1]
                  && shadow_rel_q[load_patterns_word.test[0].index]
                  == shadow_rel_q[load_patterns_word.test[1].index]);

  c_clear_in_word :
  cover property (disable iff (!rst_n) clear && in_word_q && !load_patterns_valid);

endmodule

bind cbt_tp_load cbt_tp_load_sva u_cbt_tp_load_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .clear                     (clear),
    .sched_load_valid          (sched_load_valid),
    .sched_load_ready          (sched_load_ready),
    .sched_load_req            (sched_load_req),
    .load_ret_rd_en            (load_ret_rd_en),
    .load_ret_rd_slot          (load_ret_rd_slot),
    .load_ret_rd_addr          (load_ret_rd_addr),
    .ret_load_rd_valid         (ret_load_rd_valid),
    .ret_load_rd_data          (ret_load_rd_data),
    .ret_load_rd_parity_error  (ret_load_rd_parity_error),
    .load_copy_wr_en           (load_copy_wr_en),
    .load_copy_wr_addr         (load_copy_wr_addr),
    .load_copy_wr_data         (load_copy_wr_data),
    .load_patterns_valid       (load_patterns_valid),
    .load_patterns_ready       (load_patterns_ready),
    .load_patterns_req         (load_patterns_req),
    .load_patterns_word        (load_patterns_word),
    .load_patterns_parity_error(load_patterns_parity_error)
);

/* verilator lint_on SYNCASYNCNET */
