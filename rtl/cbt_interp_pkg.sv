// Interpolation engine widths, layout and stream structs
// Builds of the other soft units see the package without reading it.
/* verilator lint_off UNUSEDPARAM */
package cbt_interp_pkg;

  import cbt_pkg::*;

  // Basis and polynomial memories
  localparam int unsigned ELEMENTS = LIST_MAX + 1;
  localparam int unsigned ELEMENT_W = $clog2(ELEMENTS);
  localparam int unsigned COEFFS = cbt_soft_pkg::POLY_COEFFS;
  localparam int unsigned COEFF_W = $clog2(COEFFS);
  localparam int unsigned SPAN_W = COEFF_W + 1;
  localparam int unsigned CHUNK_LANES = 32;
  localparam int unsigned LANE_IDX_W = $clog2(CHUNK_LANES);
  localparam int unsigned CHUNKS = COEFFS / CHUNK_LANES;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);

  // Plan arithmetic: b_j = k (j - m_R) reaches 4 x 254 before the capacity test
  localparam int unsigned BASE_W = POS_W + 3;
  localparam int unsigned WDEG_W = 11;
  localparam int unsigned ORDER_MAX_W = cbt_soft_pkg::MULT_W;
  localparam int unsigned CONS_COUNT_W = cbt_soft_pkg::CONS_W;

  // Exponent split of x^e as (x^32)^a x^b, with x^255 = 1
  localparam int unsigned FIELD_NONZERO = 255;
  localparam int unsigned EXP_HIGH = SYM_W - LANE_IDX_W;
  localparam int unsigned HIGH_POWERS = 2 ** EXP_HIGH;

  // Setup steps of the point powers
  localparam int unsigned SETUP_STEPS = 10;
  localparam int unsigned SETUP_W = $clog2(SETUP_STEPS);

  typedef logic [CHUNK_LANES-1:0][SYM_W-1:0] chunk_t;
  typedef logic signed [WDEG_W-1:0] wdeg_t;
  typedef logic [SPAN_W-1:0] span_t;

  typedef enum logic [1:0] {
    ITEM_ROOT      = 2'd0,
    ITEM_POINT     = 2'd1,
    ITEM_COMPONENT = 2'd2
  } item_kind_e;

  // One pass: plan, field and item counts
  typedef struct packed {
    gf_t                     poly;
    logic [POS_W-1:0]        k;
    logic [ORDER_MAX_W-1:0]  m_r;
    logic [LIST_W-1:0]       list_size;
    logic [CONS_COUNT_W-1:0] constraints;
    logic [ELEMENTS-1:0]     instantiated;
    logic [POS_W-1:0]        roots;
    logic [CONS_COUNT_W-1:0] issued;
  } interp_cmd_t;

  // Roots of v first, then the constraints in issue order. A point item is
  // D_{r,s} at (x, y), a component item is order r of component s at x.
  typedef struct packed {
    item_kind_e             kind;
    gf_t                    x;
    gf_t                    y;
    logic [ORDER_MAX_W-1:0] r;
    logic [ELEMENT_W-1:0]   s;
  } interp_item_t;

  typedef struct packed {
    logic [ELEMENT_W-1:0]    chosen;
    wdeg_t [ELEMENTS-1:0]    weighted_degree;
    span_t [ELEMENTS-1:0]    offset;
    span_t [ELEMENTS-1:0]    length;
    logic [CONS_COUNT_W-1:0] pivots;
  } interp_result_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
