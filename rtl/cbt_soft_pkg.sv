// Soft engine widths, structs and fixed tables
// Each unit of the engine takes only part of the package, so unused constants
// are expected in a build of fewer units.
/* verilator lint_off UNUSEDPARAM */
package cbt_soft_pkg;

  import cbt_pkg::*;

  // Candidates and fixed point
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned CAND_W = 2;
  localparam int unsigned MAG_W = 8;
  localparam int unsigned SOFTPLUS_W = 5;
  localparam int unsigned NORM_W = 8;
  localparam int unsigned NORM_MAX = 176;
  localparam int unsigned PAIR_W = MAG_W + 1;
  localparam int unsigned PEN_W = 15;
  localparam int unsigned PEN_SHIFT = 4;
  localparam int unsigned LOG_W = 8;
  localparam int unsigned LOG_STEP_W = 5;

  // Multiplicity assignment
  localparam int unsigned MULT_W = 6;
  localparam int unsigned MULT_MAX = 63;
  localparam int unsigned LEVEL_W = MULT_W + 1;
  localparam int unsigned COST_W = BUDGET_W;
  localparam int unsigned NEW_COST_W = COST_W + 1;
  localparam int unsigned CONS_W = 8;
  localparam int unsigned UNIFORM_W = 15;
  localparam int unsigned STEP_W = 11;
  localparam int unsigned POLY_COEFFS = 256;

  // Open entries of the greedy, four per open position
  localparam int unsigned LANES = CANDIDATES * NK_MAX;
  localparam int unsigned LANE_W = $clog2(LANES);

  // At most 11 levels are present on R at once, because levels m_R + 1 to
  // m_R + p cost at least p(p + 1)(p + 2)/6 constraints and K never passes 255
  localparam int unsigned R_LEVELS_MAX = 11;
  localparam int unsigned QUEUE_DEPTH = LANES + R_LEVELS_MAX;

  // Histogram and sorted list
  localparam int unsigned BINS = 256;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned COUNT_W = POS_W;

  typedef logic [PEN_W-1:0] penalty_t;

  // Front end result per position, addressed by stream index
  typedef struct packed {
    logic [CANDIDATES-1:0][SYM_W-1:0] cand;
    penalty_t [CANDIDATES-1:0]        penalty;
    logic [NORM_W-1:0]                normalizer;
  } rel_entry_t;

  typedef struct packed {
    logic [RET_SLOT_W-1:0] ret_slot;
    logic [POS_W-1:0]      n;
  } fe_cmd_t;

  typedef struct packed {logic parity_error;} fe_done_t;

  // Sort key of one position, in stream order
  typedef struct packed {
    logic              first;
    logic [NORM_W-1:0] normalizer;
  } sort_key_t;

  typedef struct packed {logic [POS_W-1:0] n;} sort_cmd_t;

  typedef struct packed {logic parity_error;} sort_done_t;

  // Sorted list entry, addressed by sort rank
  typedef struct packed {
    logic [POS_W-1:0]  position;
    logic [NORM_W-1:0] normalizer;
  } list_entry_t;

  typedef struct packed {
    logic [POS_W-1:0]    n;
    logic [POS_W-1:0]    k;
    logic [BUDGET_W-1:0] budget;
    logic [LIST_W-1:0]   list_size;
  } assign_cmd_t;

  typedef struct packed {
    logic [COST_W-1:0] pass_budget;
    logic [COST_W-1:0] cost;
    logic [MULT_W-1:0] m_r;
    logic [CONS_W-1:0] constraints;
    logic              stop_capacity;
    logic [STEP_W-1:0] steps;
    logic              parity_error;
  } assign_result_t;

  // One row of the multiplicity matrix, in sort rank order
  typedef struct packed {
    logic [POS_W-1:0]                  rank;
    logic [CANDIDATES-1:0][MULT_W-1:0] mult;
    logic                              last;
  } mult_row_t;

  // Greedy entry. The order field {key, open, index} is unique, so the
  // smallest one is the entry the spec's tie rules pick.
  typedef struct packed {
    logic [PEN_W-1:0]  key;
    logic              open;
    logic [LANE_W-1:0] index;
    logic [MULT_W-1:0] mult;
  } greedy_entry_t;

  localparam int unsigned ORDER_W = PEN_W + 1 + LANE_W;

  // T(a) = round(32 ln(1 + e^(-a/2)))
  function automatic logic [SOFTPLUS_W-1:0] softplus_f(input logic [MAG_W-1:0] magnitude);
    case (magnitude)
      8'd0:    return 5'd22;
      8'd1:    return 5'd15;
      8'd2:    return 5'd10;
      8'd3:    return 5'd6;
      8'd4:    return 5'd4;
      8'd5:    return 5'd3;
      8'd6:    return 5'd2;
      8'd7:    return 5'd1;
      8'd8:    return 5'd1;
      default: return 5'd0;
    endcase
  endfunction

  // G(m) = round(32 ln(m + 1))
  function automatic logic [LOG_W-1:0] log_f(input logic [MULT_W-1:0] mult);
    localparam logic [63:0][LOG_W-1:0] TABLE = {
      8'd133,
      8'd133,
      8'd132,
      8'd132,
      8'd131,
      8'd130,
      8'd130,
      8'd129,
      8'd129,
      8'd128,
      8'd128,
      8'd127,
      8'd126,
      8'd126,
      8'd125,
      8'd125,
      8'd124,
      8'd123,
      8'd123,
      8'd122,
      8'd121,
      8'd120,
      8'd120,
      8'd119,
      8'd118,
      8'd117,
      8'd116,
      8'd116,
      8'd115,
      8'd114,
      8'd113,
      8'd112,
      8'd111,
      8'd110,
      8'd109,
      8'd108,
      8'd107,
      8'd105,
      8'd104,
      8'd103,
      8'd102,
      8'd100,
      8'd99,
      8'd97,
      8'd96,
      8'd94,
      8'd92,
      8'd91,
      8'd89,
      8'd87,
      8'd84,
      8'd82,
      8'd80,
      8'd77,
      8'd74,
      8'd70,
      8'd67,
      8'd62,
      8'd57,
      8'd52,
      8'd44,
      8'd35,
      8'd22,
      8'd0
    };
    return TABLE[mult];
  endfunction

  // G(m + 1) - G(m); zero at m = 63, where the budget always refuses the step
  function automatic logic [LOG_STEP_W-1:0] log_step_f(input logic [MULT_W-1:0] mult);
    if (mult == MULT_W'(MULT_MAX)) begin
      return '0;
    end
    return LOG_STEP_W'(log_f(mult + 1'b1) - log_f(mult));
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
