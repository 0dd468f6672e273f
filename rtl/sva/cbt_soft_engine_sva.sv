// Assertions for cbt_soft_engine
module cbt_soft_engine_sva
  import cbt_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic         [ENGINE_PARITY_W-1:0] parity_errors,
    input logic                               parity_event,
    input logic                               sched_engine_start_valid,
    input logic                               sched_engine_start_ready,
    input logic                               sched_engine_abort,
    input logic                               engine_sched_pass_start,
    input logic                               engine_dma_valid,
    input logic                               engine_dma_ready,
    input logic         [                7:0] engine_dma_byte,
    input logic                               engine_dma_last,
    input logic                               engine_ext_valid,
    input logic                               engine_ext_ready,
    input ext_sym_t                           engine_ext_data,
    input logic                               engine_ext_last,
    input logic                               engine_sched_release_fire,
    input logic                               engine_sched_release_last,
    input logic         [          POS_W-1:0] n,
    input logic         [          POS_W-1:0] k,
    input logic                               ext_word,
    input logic                               engine_sched_done_valid,
    input logic                               engine_sched_done_ready,
    input word_result_t                       engine_sched_done_result,
    input logic                               word_busy,
    input logic         [      ERASE_CNT_W-1:0] request_erasures,
    input logic                               units_clear_q,
    input logic                               engine_sched_ask_valid,
    input word_result_t                       engine_sched_ask_result,
    input logic                               sched_engine_ask_done,
    input logic                               sched_engine_ask_taken,
    input logic                               request_poisoned,
    input logic                               poisoned
);

  import cbt_soft_engine_pkg::*;

  // A word is in flight from its start to its done, its hand-over or an abort
  logic in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (sched_engine_abort) begin
      in_flight_q <= 1'b0;
    end else if (sched_engine_start_valid && sched_engine_start_ready) begin
      in_flight_q <= 1'b1;
    end else if ((engine_sched_done_valid && engine_sched_done_ready) ||
                 (engine_sched_ask_valid && sched_engine_ask_done && sched_engine_ask_taken)) begin
      in_flight_q <= 1'b0;
    end
  end

  // Bytes, extrinsic symbols and release ends of the word in flight
  logic [POS_W:0] bytes_q;
  logic [POS_W:0] symbols_q;
  logic [1:0]     release_ends_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bytes_q        <= '0;
      symbols_q      <= '0;
      release_ends_q <= '0;
    end else if (sched_engine_abort || (sched_engine_start_valid && sched_engine_start_ready)) begin
      bytes_q        <= '0;
      symbols_q      <= '0;
      release_ends_q <= '0;
    end else begin
      bytes_q   <= bytes_q + (POS_W + 1)'(engine_dma_valid && engine_dma_ready);
      symbols_q <= symbols_q + (POS_W + 1)'(engine_ext_valid && engine_ext_ready);
      if (engine_sched_release_last && release_ends_q != 2'd3) begin
        release_ends_q <= release_ends_q + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset
  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |->
                   !engine_dma_valid && !engine_sched_done_valid && !engine_sched_pass_start
                   && !word_busy);

  // Handshakes hold until taken, unless the word is aborted
  a_dma_stable :
  assert property (engine_dma_valid && !engine_dma_ready && !sched_engine_abort |=>
                   engine_dma_valid && $stable(
      engine_dma_byte
  ) && $stable(
      engine_dma_last
  ));

  a_ext_stable :
  assert property (engine_ext_valid && !engine_ext_ready && !sched_engine_abort |=>
                   engine_ext_valid && $stable(
      engine_ext_data
  ) && $stable(
      engine_ext_last
  ));

  a_done_stable :
  assert property (engine_sched_done_valid && !engine_sched_done_ready && !sched_engine_abort |=>
                   engine_sched_done_valid && $stable(
      engine_sched_done_result
  ));

  // One done per start
  a_start_when_free :
  assert property (sched_engine_start_valid && sched_engine_start_ready |-> !in_flight_q);

  a_done_in_flight :
  assert property (engine_sched_done_valid |-> in_flight_q);

  a_dma_in_flight :
  assert property (engine_dma_valid |-> in_flight_q);

  a_ext_in_flight :
  assert property (engine_ext_valid |-> in_flight_q);

  // Extrinsic values only for a word of an extrinsic profile that the
  // selector released OK, and the done beat after every byte and symbol
  a_ext_word_only :
  assert property (engine_ext_valid |-> ext_word);

  a_done_after_release :
  assert property (engine_sched_done_valid |-> bytes_q == (POS_W + 1)'(k)
                   && symbols_q == (ext_word ? (POS_W + 1)'(n) : '0) && release_ends_q == 2'd1);

  a_release_fire :
  assert property (engine_sched_release_fire == (engine_dma_valid && engine_dma_ready
                   || engine_ext_valid && engine_ext_ready));

  a_release_last :
  assert property (engine_sched_release_last |-> engine_sched_release_fire);

  a_pass_in_flight :
  assert property (engine_sched_pass_start |-> in_flight_q);

  a_done_soft :
  assert property (engine_sched_done_valid |-> engine_sched_done_result.path == PATH_SOFT);

  // f goes back as the request gave it, and the soft path never reports the limit
  a_done_erasures :
  assert property (engine_sched_done_valid |->
                   (engine_sched_done_result.erasures == request_erasures) &&
                   !engine_sched_done_result.erase_limit);

  a_failed_clean :
  assert property (engine_sched_done_valid && engine_sched_done_result.status == STATUS_FAILED
                   |-> engine_sched_done_result.corrected == '0);

  // An abort leaves the engine idle within ENGINE_ABORT_CYCLES
  a_abort_idle :
  assert property (sched_engine_abort |=> !word_busy && !engine_dma_valid
                   && !engine_sched_done_valid && units_clear_q);

  a_abort_ready :
  assert property (sched_engine_abort ##1 !sched_engine_abort [* ENGINE_ABORT_CYCLES]
                   |-> sched_engine_start_ready);

  // The count follows the restart's parity event two cycles later, and the
  // cycle of a clear counts nothing
  a_parity_counted :
  assert property (parity_event |=> ##1 parity_errors != '0);

  a_parity_quiet :
  assert property (!parity_event |=> ##1 parity_errors == '0);

  // Ask: a word in flight without a candidate and without a poison asks
  // before any byte, holds the ask and its result until answered, and after a
  // hand-over sends no byte or done beat until its next start
  logic handed_over_q;
  logic word_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_over_q <= 1'b0;
      word_bytes_q  <= 1'b0;
    end else begin
      if (sched_engine_start_valid && sched_engine_start_ready) begin
        handed_over_q <= 1'b0;
      end else if (engine_sched_ask_valid && sched_engine_ask_done && sched_engine_ask_taken &&
                   !sched_engine_abort) begin
        handed_over_q <= 1'b1;
      end
      if (sched_engine_start_valid && sched_engine_start_ready) begin
        word_bytes_q <= 1'b0;
      end else if (engine_dma_valid && engine_dma_ready) begin
        word_bytes_q <= 1'b1;
      end
    end
  end

  a_ask_in_flight :
  assert property (engine_sched_ask_valid |-> in_flight_q && !word_bytes_q && !engine_dma_valid &&
                   !engine_ext_valid && !engine_sched_done_valid);

  a_ask_failed :
  assert property (engine_sched_ask_valid |->
                   (engine_sched_ask_result.status == STATUS_FAILED) &&
                   !engine_sched_ask_result.flags.poisoned && !request_poisoned && !poisoned);

  a_ask_hold :
  assert property (engine_sched_ask_valid && !sched_engine_ask_done && !sched_engine_abort |=>
                   engine_sched_ask_valid && $stable(engine_sched_ask_result));

  a_ask_answered :
  assert property (engine_sched_ask_valid && sched_engine_ask_done |=> !engine_sched_ask_valid);

  a_handed_over_quiet :
  assert property (handed_over_q |-> !engine_dma_valid && !engine_ext_valid &&
                   !engine_sched_done_valid && !engine_sched_ask_valid && !word_busy);

  a_handed_over_idle :
  assert property (engine_sched_ask_valid && sched_engine_ask_done && sched_engine_ask_taken &&
                   !sched_engine_abort |=> ##1 sched_engine_start_ready);

  // A failed word that streams its hard decisions asked first, unless poisoned
  logic asked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q <= 1'b0;
    end else if (sched_engine_start_valid && sched_engine_start_ready) begin
      asked_q <= 1'b0;
    end else if (engine_sched_ask_valid) begin
      asked_q <= 1'b1;
    end
  end

  a_failed_asked :
  assert property (engine_sched_done_valid &&
                   (engine_sched_done_result.status == STATUS_FAILED) &&
                   !engine_sched_done_result.flags.poisoned |-> asked_q);

endmodule

bind cbt_soft_engine cbt_soft_engine_sva u_cbt_soft_engine_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .parity_errors           (parity_errors),
    .parity_event            (parity_event),
    .sched_engine_start_valid(sched_engine_start_valid),
    .sched_engine_start_ready(sched_engine_start_ready),
    .sched_engine_abort      (sched_engine_abort),
    .engine_sched_pass_start (engine_sched_pass_start),
    .engine_dma_valid        (engine_dma_valid),
    .engine_dma_ready        (engine_dma_ready),
    .engine_dma_byte         (engine_dma_byte),
    .engine_dma_last         (engine_dma_last),
    .engine_ext_valid        (engine_ext_valid),
    .engine_ext_ready        (engine_ext_ready),
    .engine_ext_data         (engine_ext_data),
    .engine_ext_last         (engine_ext_last),
    .engine_sched_release_fire(engine_sched_release_fire),
    .engine_sched_release_last(engine_sched_release_last),
    .n                       (n),
    .k                       (k),
    .ext_word                (prof.user.ext_en && word_result_q.status == STATUS_OK
                              && !poisoned_q),
    .engine_sched_done_valid (engine_sched_done_valid),
    .engine_sched_done_ready (engine_sched_done_ready),
    .engine_sched_done_result(engine_sched_done_result),
    .word_busy               (word_busy),
    .request_erasures        (req_q.erasures),
    .units_clear_q           (units_clear_q),
    .engine_sched_ask_valid  (engine_sched_ask_valid),
    .engine_sched_ask_result (engine_sched_ask_result),
    .sched_engine_ask_done   (sched_engine_ask_done),
    .sched_engine_ask_taken  (sched_engine_ask_taken),
    .request_poisoned        (req_q.flags.poisoned),
    .poisoned                (poisoned_q || release_poison_q)
);
