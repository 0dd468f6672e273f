// Checks for cbt_irq and the coalescing of RECORD

// Sampling rst_n in disable iff is intended, not a flop on the reset net
/* verilator lint_off SYNCASYNCNET */
module cbt_irq_sva
  import cbt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [IRQ_SOURCES-1:0] irq_events,
    input logic [           15:0] coal_count,
    input logic [           23:0] coal_time,
    input logic                   status_clear_en,
    input logic [IRQ_SOURCES-1:0] status_clear_mask,
    input logic [           15:0] record_pending_q,
    input logic [           23:0] record_age_q,
    input logic                   record_fire,
    input logic                   record_event_q,
    input logic [IRQ_SOURCES-1:0] irq_status
);

  logic [15:0] threshold;
  logic        answered;
  logic        count_rule;
  logic        time_rule;

  assign threshold  = (coal_count == '0) ? 16'd1 : coal_count;
  assign answered   = irq_events[IRQ_RECORD];
  assign count_rule = (record_pending_q != '0) && (record_pending_q >= threshold);
  assign time_rule  = (record_pending_q != '0) && (coal_time != '0) && (record_age_q >= coal_time);

  // Counter bounds. The count passes the threshold only in the cycle after
  // software lowered it, and it never wraps.
  a_pending_within_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_pending_q > threshold |-> threshold != $past(
      threshold
  ));

  a_pending_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    answered && !record_fire |-> record_pending_q != '1);

  a_pending_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    answered && !record_fire |=> record_pending_q == $past(
      record_pending_q
  ) + 16'd1);

  a_pending_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !record_fire && !answered |=> $stable(
      record_pending_q
  ));

  a_pending_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_fire |=> record_pending_q == 16'($past(
      answered
  )));

  // The oldest record ages by one a cycle from 0, and saturates
  a_age_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_pending_q == '0 || record_fire) && answered |=> record_age_q == '0);

  a_age_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_pending_q != '0 && !record_fire && record_age_q != '1 |=>
      record_age_q == $past(
      record_age_q
  ) + 24'd1);

  a_age_within_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_pending_q != '0 && coal_time != '0 && record_age_q > coal_time |->
      coal_time != $past(
      coal_time
  ));

  // Event rules, both in one cycle make one event
  a_fire_by_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_rule |-> record_fire);

  a_fire_by_time :
  assert property (@(posedge clk) disable iff (!rst_n) time_rule |-> record_fire);

  a_fire_only_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) record_fire |-> count_rule || time_rule);

  a_event_follows_fire :
  assert property (@(posedge clk) disable iff (!rst_n) record_event_q == $past(record_fire));

  a_event_sets_record :
  assert property (@(posedge clk) disable iff (!rst_n) record_event_q |=> irq_status[IRQ_RECORD]);

  // RECORD is set only by an event, never straight from a response
  a_record_only_by_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    !irq_status[IRQ_RECORD] ##1 irq_status[IRQ_RECORD] |-> $past(
      record_event_q
  ));

  // A clear of RECORD without an event in the same cycle takes effect
  a_clear_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    status_clear_en && status_clear_mask[IRQ_RECORD] && !record_event_q |=>
      !irq_status[IRQ_RECORD]);

  // Other sources are not coalesced
  for (genvar b = 0; b < IRQ_SOURCES; b++) begin : g_direct
    if (b != IRQ_RECORD) begin : g_source
      a_direct_event :
      assert property (@(posedge clk) disable iff (!rst_n) irq_events[b] |=> irq_status[b]);
    end
  end

  // Reachable cases
  c_fire_by_count_only :
  cover property (@(posedge clk) disable iff (!rst_n) count_rule && !time_rule && threshold > 1);

  c_fire_by_time_only :
  cover property (@(posedge clk) disable iff (!rst_n) time_rule && !count_rule);

  c_fire_by_both :
  cover property (@(posedge clk) disable iff (!rst_n) time_rule && count_rule && threshold > 1);

  c_fire_with_answer :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire && answered);

endmodule

bind cbt_irq cbt_irq_sva u_cbt_irq_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .irq_events       (irq_events),
    .coal_count       (coal_count),
    .coal_time        (coal_time),
    .status_clear_en  (status_clear_en),
    .status_clear_mask(status_clear_mask),
    .record_pending_q (record_pending_q),
    .record_age_q     (record_age_q),
    .record_fire      (record_fire),
    .record_event_q   (record_event_q),
    .irq_status       (irq_status)
);

/* verilator lint_on SYNCASYNCNET */
