// Checks for cbt_regs

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_regs_sva
  import cbt_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          psel,
    input logic                          penable,
    input logic        [ APB_ADDR_W-1:2] paddr_word,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          irq,
    input logic        [ APB_ADDR_W-1:2] access_word,
    input logic                          write_commit,
    input logic                          compile_regs_busy,
    input logic                          compile_regs_done,
    input logic        [ PROF_IDX_W-1:0] compile_regs_index,
    input logic        [IRQ_SOURCES-1:0] irq_status,
    input logic        [IRQ_SOURCES-1:0] irq_enable,
    input prof_state_e [   PROFILES-1:0] prof_state,
    input prof_snap_t  [   PROFILES-1:0] prof_table,
    input gen_poly_t   [   PROFILES-1:0] prof_gen
);

  // Outputs quiet in reset. The first sample may still hold the random start
  // state when rst_n was low from time zero, so we check from the second.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr && !irq);

  // pready rises on the first edge after reset and stays
  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> pready);

  // An error only answers an access
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  // The access phase decodes the address that its setup phase registered
  a_decode_matches_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready |-> access_word == paddr_word);

  // irq follows the enabled status bits
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // One compile at a time
  a_commit_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) write_commit |-> !compile_regs_busy);

  a_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) compile_regs_done |-> compile_regs_busy);

  a_commit_then_busy :
  assert property (@(posedge clk) disable iff (!rst_n) write_commit |=> compile_regs_busy);

  // A compiling profile keeps its old entry until the compile ends
  for (genvar p = 0; p < PROFILES; p++) begin : g_profile
    a_entry_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      prof_state[p] == PROF_COMPILING ##1 prof_state[p] == PROF_COMPILING |->
        $stable(
        prof_table[p]
    ) && $stable(
        prof_gen[p]
    ));

    // Staging writes, PEXT included, reach the table only through a compile
    a_entry_changes_on_load :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
        prof_table[p]
    ) |-> $past(
        compile_regs_done && compile_regs_index == PROF_IDX_W'(p)
    ));

    // A valid entry meets rule 8, and alpha^(N-1) is a field element
    a_valid_erase_max :
    assert property (@(posedge clk) disable iff (!rst_n)
      prof_state[p] == PROF_VALID |->
        (SYM_W'(prof_table[p].user.erase_max) + 8'd2) <= SYM_W'(prof_table[p].nk) &&
        prof_table[p].alpha_top != '0);

    // A valid entry meets rule 9
    a_valid_tp_eta :
    assert property (@(posedge clk) disable iff (!rst_n)
      prof_state[p] == PROF_VALID |->
        prof_table[p].user.tp_eta <= TP_ETA_W'(4) &&
        (9'(prof_table[p].user.tp_eta) +
         (prof_table[p].user.erase_en ? 9'(prof_table[p].user.erase_max) : 9'd0)) <=
        9'(prof_table[p].user.n));

    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      prof_state[p] == PROF_INVALID || prof_state[p] == PROF_VALID ||
      prof_state[p] == PROF_COMPILING);
  end

endmodule

bind cbt_regs cbt_regs_sva u_cbt_regs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .paddr_word        (paddr[APB_ADDR_W-1:2]),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .access_word       (addr_word[APB_ADDR_W-1:2]),
    .write_commit      (write_commit),
    .compile_regs_busy (compile_regs_busy),
    .compile_regs_done (compile_regs_done),
    .compile_regs_index(compile_regs_index),
    .irq_status        (irq_status),
    .irq_enable        (irq_enable),
    .prof_state        (prof_state),
    .prof_table        (prof_table),
    .prof_gen          (prof_gen)
);

/* verilator lint_on SYNCASYNCNET */
