// Interrupt status, enable and the coalescing of RECORD. Every other source
// sets its status bit directly, while record responses are counted and RECORD
// is set only when the count reaches IRQ_COAL_COUNT or the oldest counted
// record has waited IRQ_COAL_TIME cycles. A status bit set in the same cycle as
// software clears it stays set, and the irq flop is computed from the next
// status and enable, so it changes in the same cycle as the registers.
module cbt_irq
  import cbt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [IRQ_SOURCES-1:0] irq_events,
    input  logic [           15:0] coal_count,
    input  logic [           23:0] coal_time,
    input  logic                   status_clear_en,
    input  logic [IRQ_SOURCES-1:0] status_clear_mask,
    input  logic                   enable_write_en,
    input  logic [IRQ_SOURCES-1:0] enable_write_data,
    output logic [IRQ_SOURCES-1:0] irq_status,
    output logic [IRQ_SOURCES-1:0] irq_enable,
    output logic                   irq
);

  localparam logic [15:0] PENDING_ONE = 16'd1;
  localparam logic [23:0] AGE_MAX = '1;

  // Record coalescing
  logic                   record_answered;
  logic [           15:0] record_threshold;
  logic [           15:0] record_pending_q;
  logic [           15:0] record_pending_base;
  logic [           15:0] record_pending_d;
  logic                   record_pending_en;
  logic [           23:0] record_age_q;
  logic [           23:0] record_age_d;
  logic                   record_age_en;
  logic                   record_count_reached;
  logic                   record_time_reached;
  logic                   record_fire;
  logic                   record_event_q;

  // Status and enable
  logic [IRQ_SOURCES-1:0] status_events;
  logic [IRQ_SOURCES-1:0] status_q;
  logic [IRQ_SOURCES-1:0] status_d;
  logic [IRQ_SOURCES-1:0] enable_q;
  logic [IRQ_SOURCES-1:0] enable_d;
  logic                   irq_q;
  logic                   status_en;

  // Count and age of the records since the last event
  assign record_answered = irq_events[IRQ_RECORD];
  assign record_threshold = (coal_count == '0) ? PENDING_ONE : coal_count;

  assign record_count_reached = (record_pending_q >= record_threshold);
  assign record_time_reached  = (record_pending_q != '0) && (coal_time != '0) &&
                                (record_age_q >= coal_time);
  assign record_fire = record_count_reached || record_time_reached;

  // A record answered in the cycle of an event opens the next count, and its
  // age starts from 0 like that of any oldest record
  assign record_pending_base = record_fire ? '0 : record_pending_q;
  assign record_pending_d = record_pending_base + {15'd0, record_answered};
  assign record_pending_en = record_fire || record_answered;

  always_comb begin
    if (record_pending_base == '0) begin
      record_age_d  = '0;
      record_age_en = (record_age_q != '0);
    end else begin
      record_age_d  = record_age_q + 1'b1;
      record_age_en = (record_age_q != AGE_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending_q <= '0;
      record_age_q     <= '0;
      record_event_q   <= 1'b0;
    end else begin
      if (record_pending_en) begin
        record_pending_q <= record_pending_d;
      end
      if (record_age_en) begin
        record_age_q <= record_age_d;
      end
      if (record_fire != record_event_q) begin
        record_event_q <= record_fire;
      end
    end
  end

  // Status and enable registers
  always_comb begin
    status_events             = irq_events;
    status_events[IRQ_RECORD] = record_event_q;
  end

  always_comb begin
    status_d = status_q;
    if (status_clear_en) begin
      status_d = status_d & ~status_clear_mask;
    end
    status_d = status_d | status_events;
    enable_d = enable_write_en ? enable_write_data : enable_q;
  end

  assign status_en = status_clear_en || (|status_events);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      if (status_en) begin
        status_q <= status_d;
      end
      if (enable_write_en) begin
        enable_q <= enable_d;
      end
      if (status_en || enable_write_en) begin
        irq_q <= |(status_d & enable_d);
      end
    end
  end

  assign irq_status = status_q;
  assign irq_enable = enable_q;
  assign irq        = irq_q;

endmodule
