// Flush sequencer. A flush write holds the soft input and has ingest close
// its open frame, waits for the frame buffer to drain through the combining
// unit, has the combining unit release what it still holds, and then waits
// until every sequence number given out has been answered by an OKAY record
// on an output that is not halted. The reorder buffer and the escalation
// scheduler abort the words meanwhile, and the output DMA restarts at the
// start and at every later flush write.
module cbt_flush
  import cbt_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // Register block
    input  logic             ctrl_flush_start,
    output logic             flush_active,
    output logic             flush_done,
    // Datapath state
    input  logic             input_idle,
    input  logic             buffer_idle,
    input  logic             combine_idle,
    input  logic [SEQ_W-1:0] rob_next_seq,
    input  logic [SEQ_W-1:0] dma_prod_idx,
    input  logic             dma_halted,
    // Flush controls
    output logic             flush_hold,
    output logic             flush_drain,
    output logic             flush_abort,
    output logic             flush_mark,
    output logic             flush_restart
);

  typedef enum logic [2:0] {
    FLUSH_IDLE    = 3'd0,
    FLUSH_CLOSE   = 3'd1,
    FLUSH_BUFFER  = 3'd2,
    FLUSH_COMBINE = 3'd3,
    FLUSH_OUTPUT  = 3'd4
  } flush_state_e;

  flush_state_e state_q;
  flush_state_e state_d;
  logic         busy;
  logic         outputs_empty;
  logic         finish;

  assign busy = (state_q != FLUSH_IDLE);
  assign outputs_empty = (dma_prod_idx == rob_next_seq) && !dma_halted;
  assign finish = (state_q == FLUSH_OUTPUT) && input_idle && buffer_idle && combine_idle
      && outputs_empty;

  always_comb begin
    state_d = state_q;
    case (state_q)
      FLUSH_IDLE:    if (ctrl_flush_start) state_d = FLUSH_CLOSE;
      FLUSH_CLOSE:   if (input_idle) state_d = FLUSH_BUFFER;
      FLUSH_BUFFER:  if (buffer_idle) state_d = FLUSH_COMBINE;
      FLUSH_COMBINE: if (combine_idle) state_d = FLUSH_OUTPUT;
      FLUSH_OUTPUT:  if (finish) state_d = FLUSH_IDLE;
      default:       state_d = FLUSH_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FLUSH_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // The start pulse already counts as active, so the input stops in the
  // cycle after the CTRL write and STATUS reads 1 from then on
  assign flush_active = busy || ctrl_flush_start;
  assign flush_hold = flush_active;
  assign flush_abort = flush_active;
  assign flush_drain = (state_q == FLUSH_COMBINE);
  assign flush_done = finish;

  // Words not final at the start are marked once, and every flush write
  // restarts a halted output (the DMA ignores it otherwise)
  assign flush_mark = ctrl_flush_start && !busy;
  assign flush_restart = ctrl_flush_start;

endmodule
