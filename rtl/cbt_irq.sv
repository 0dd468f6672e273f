// Interrupt status and enable. A status bit set by an event in the same cycle
// as software clears it stays set. The irq flop is computed from the next
// status and enable, so it changes in the same cycle as the registers.
module cbt_irq
  import cbt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [IRQ_SOURCES-1:0] irq_events,
    input  logic                   status_clear_en,
    input  logic [IRQ_SOURCES-1:0] status_clear_mask,
    input  logic                   enable_write_en,
    input  logic [IRQ_SOURCES-1:0] enable_write_data,
    output logic [IRQ_SOURCES-1:0] irq_status,
    output logic [IRQ_SOURCES-1:0] irq_enable,
    output logic                   irq
);

  logic [IRQ_SOURCES-1:0] status_q;
  logic [IRQ_SOURCES-1:0] status_d;
  logic [IRQ_SOURCES-1:0] enable_q;
  logic [IRQ_SOURCES-1:0] enable_d;
  logic                   irq_q;
  logic                   status_en;

  always_comb begin
    status_d = status_q;
    if (status_clear_en) begin
      status_d = status_d & ~status_clear_mask;
    end
    status_d = status_d | irq_events;
    enable_d = enable_write_en ? enable_write_data : enable_q;
  end

  assign status_en = status_clear_en || (|irq_events);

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
