// Sequential reader of one combining slot. It reads pair words 0 to last_word
// in order with one read in flight, checks the parity of each word in the
// cycle after the RAM returns it, reads a failed word once more and passes a
// word that fails twice on poisoned. A word read cleanly, or poisoned, goes
// into a small FIFO and counts in done_words. The next read-out can start as
// soon as the last address of the current one is issued, so a stream of
// read-outs keeps the same pace across their boundaries.
module cbt_combine_read
  import cbt_pkg::*;
#(
    parameter  int unsigned WIDTH   = 130,
    parameter  int unsigned ADDR_W  = 10,
    parameter  int unsigned SLOT_W  = 2,
    parameter  int unsigned JOB_TAG_W   = 1,
    localparam int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    // Start of a read-out
    input  logic              start,
    input  logic [SLOT_W-1:0] start_slot,
    input  logic [ADDR_W-1:0] start_last_word,
    input  logic [ JOB_TAG_W-1:0] start_tag,
    output logic              start_ready,
    // Port request and grant
    output logic              read_request,
    output logic [SLOT_W-1:0] read_slot,
    output logic [ADDR_W-1:0] read_address,
    output logic [ JOB_TAG_W-1:0] read_tag,
    input  logic              read_grant,
    // Data of the slot's last read, one cycle after the grant
    output logic [SLOT_W-1:0] data_slot,
    input  logic [ WIDTH-1:0] read_data,
    input  logic              read_parity_error,
    // Words in order
    output logic              word_valid,
    input  logic              word_ready,
    output logic [ WIDTH-1:0] word_data,
    output logic              word_poison,
    // Progress
    output logic              active,
    output logic [  ADDR_W:0] done_words,
    output logic              parity_event
);

  typedef struct packed {
    logic [WIDTH-1:0] data;
    logic             poison;
  } read_word_t;

  // Where a read came from, carried down the stages
  typedef struct packed {
    logic              job;
    logic [JOB_TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
    logic [ADDR_W-1:0] address;
  } read_source_t;

  logic                     active_q;
  logic                     job_q;
  logic       [  JOB_TAG_W-1:0] tag_q;
  logic       [ SLOT_W-1:0] slot_q;
  logic       [ ADDR_W-1:0] last_word_q;
  logic       [   ADDR_W:0] next_q;
  logic       [   ADDR_W:0] done_q;

  logic                     flight_q;
  logic                     flight_retried_q;
  read_source_t             flight_source_q;
  logic                     check_q;
  logic                     check_retried_q;
  read_source_t             check_source_q;
  logic       [  WIDTH-1:0] check_data_q;
  logic                     check_error_q;
  logic                     retry_wait_q;
  read_source_t             retry_source_q;
  read_source_t             next_source;
  read_source_t             read_source;

  logic                     check_retry;
  logic                     check_push;
  logic                     want_retry;
  logic                     want_next;
  logic                     space_ok;
  logic                     issue;
  logic                     issue_retry;

  read_word_t               fifo_in;
  read_word_t               fifo_out;
  logic       [COUNT_W-1:0] fifo_count;
  // Space is reserved before each read, so the push always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check stage
  assign check_retry = check_q && check_error_q && !check_retried_q;
  assign check_push = check_q && !check_retry;

  // Requests, a retry ahead of the next word
  assign want_retry = check_retry || retry_wait_q;
  assign space_ok = (32'(fifo_count) + 32'(check_q)) < DEPTH;
  assign want_next = (next_q <= {1'b0, last_word_q}) && space_ok;
  assign read_request = active_q && !flight_q && (want_retry || want_next);
  assign next_source = '{job: job_q, tag: tag_q, slot: slot_q, address: next_q[ADDR_W-1:0]};
  assign read_source = retry_wait_q ? retry_source_q : (check_retry ? check_source_q : next_source);
  assign read_slot = read_source.slot;
  assign read_address = read_source.address;
  assign read_tag = read_source.tag;
  assign issue = read_request && read_grant;
  assign issue_retry = issue && want_retry;
  assign start_ready = !active_q || (next_q > {1'b0, last_word_q});
  assign data_slot = flight_source_q.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      job_q        <= 1'b0;
      next_q       <= '0;
      done_q       <= '0;
      flight_q     <= 1'b0;
      check_q      <= 1'b0;
      retry_wait_q <= 1'b0;
    end else begin
      flight_q <= issue;
      check_q  <= flight_q;
      if (check_retry && !issue) begin
        retry_wait_q <= 1'b1;
      end else if (issue_retry) begin
        retry_wait_q <= 1'b0;
      end

      // A read-out that starts behind the current one leaves that one's last
      // reads and retries to finish under their own job bit
      if (start) begin
        active_q <= 1'b1;
        job_q    <= !job_q;
        next_q   <= '0;
        done_q   <= '0;
      end else begin
        if (issue && !want_retry) begin
          next_q <= next_q + 1'b1;
        end
        if (check_push && (check_source_q.job == job_q)) begin
          done_q <= done_q + 1'b1;
          if (check_source_q.address == last_word_q) begin
            active_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tag_q       <= start_tag;
      slot_q      <= start_slot;
      last_word_q <= start_last_word;
    end
    if (issue) begin
      flight_source_q  <= read_source;
      flight_retried_q <= want_retry;
    end
    if (flight_q) begin
      check_source_q  <= flight_source_q;
      check_retried_q <= flight_retried_q;
      check_data_q    <= read_data;
      check_error_q   <= read_parity_error;
    end
    if (check_retry) begin
      retry_source_q <= check_source_q;
    end
  end

  // Word FIFO
  assign fifo_in = '{data: check_data_q, poison: check_error_q};

  cbt_fifo #(
      .WIDTH($bits(read_word_t)),
      .DEPTH(DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data (fifo_out),
      .count    (fifo_count),
      .clear    (1'b0)
  );

  assign word_data   = fifo_out.data;
  assign word_poison = fifo_out.poison;
  assign active      = active_q;
  assign done_words  = done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_event <= 1'b0;
    end else begin
      parity_event <= check_q && check_error_q;
    end
  end

endmodule
