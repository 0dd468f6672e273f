// Statistics counters. Each 32-bit counter is split into two 16-bit halves
// so that no carry chain is longer than 16 bits. The high half steps in the
// same cycle as the low half wraps, using a flag that remembers that the low
// half is all ones, so a read never sees a half-carried value. PARITY_ERRORS
// adds the number of errors of the cycle instead of one. The read index is
// the word address that the register block took in the APB setup phase, so
// the read multiplexer starts from flops.
module cbt_stats
  import cbt_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  stat_events_t        stat_events,
    input  logic                clear,
    input  logic         [ 4:0] read_index,
    output logic         [31:0] read_data
);

  localparam int unsigned HALF_W = 16;
  localparam logic [HALF_W-1:0] LOW_FULL = '1;
  localparam logic [HALF_W-1:0] LOW_NEAR_FULL = LOW_FULL - 1'b1;
  localparam int unsigned PARITY_COUNTER = 16;  // PARITY_ERRORS at 0x0C0

  // Events in register order, FRAMES_ACCEPTED at 0x080 first
  logic [STAT_EVENTS-1:0]       count_events;
  logic [STAT_EVENTS-1:0][31:0] counters;

  assign count_events = {
    stat_events.tp_turned_away,
    stat_events.tp_failed,
    stat_events.tp_screened,
    stat_events.tp_ok,
    stat_events.tp_taken,
    stat_events.word_erase_limit,
    stat_events.word_erased,
    stat_events.erased_symbol,
    stat_events.enc_invalid_profile,
    stat_events.enc_length_error,
    stat_events.flush_dropped_word,
    stat_events.word_poisoned,
    stat_events.parity_errors != '0,
    stat_events.word_screened,
    stat_events.word_escalated,
    stat_events.word_aborted,
    stat_events.word_failed,
    stat_events.word_ok,
    stat_events.word_entered,
    stat_events.slot_timeout,
    stat_events.slot_evicted,
    stat_events.copy_profile_mismatch,
    stat_events.copy_duplicate,
    stat_events.copy_late,
    stat_events.beat_dropped,
    stat_events.frame_long,
    stat_events.frame_short,
    stat_events.frame_invalid_profile,
    stat_events.frame_accepted
  };

  for (genvar c = 0; c < STAT_EVENTS; c++) begin : g_counter
    logic [HALF_W-1:0] low_q;
    logic [HALF_W-1:0] high_q;
    logic              low_en;
    logic              high_en;

    if (c == PARITY_COUNTER) begin : g_add
      // The step is added to the low bits alone, and carries on only when
      // the rest of the low half is all ones
      localparam int unsigned STEP_W = PARITY_COUNT_W;

      logic [STEP_W:0] low_sum;
      logic            low_wrap;

      assign low_sum  = {1'b0, low_q[STEP_W-1:0]} + stat_events.parity_errors;
      assign low_wrap = low_sum[STEP_W] && (low_q[HALF_W-1:STEP_W] == '1);
      assign low_en   = clear || count_events[c];
      assign high_en  = clear || (count_events[c] && low_wrap);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q <= '0;
        end else if (low_en) begin
          low_q <= clear ? '0 : {low_q[HALF_W-1:STEP_W] + low_sum[STEP_W], low_sum[STEP_W-1:0]};
        end
      end
    end else begin : g_step
      logic low_full_q;

      assign low_en  = clear || count_events[c];
      assign high_en = clear || (count_events[c] && low_full_q);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q      <= '0;
          low_full_q <= 1'b0;
        end else if (low_en) begin
          low_q      <= clear ? '0 : low_q + 1'b1;
          low_full_q <= !clear && (low_q == LOW_NEAR_FULL);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_q <= '0;
      end else if (high_en) begin
        high_q <= clear ? '0 : high_q + 1'b1;
      end
    end

    assign counters[c] = {high_q, low_q};
  end

  // Counter read
  assign read_data = (32'(read_index) < STAT_EVENTS) ? counters[read_index] : '0;

endmodule
