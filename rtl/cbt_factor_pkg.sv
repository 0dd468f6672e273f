// Factorizer and selector widths and structs
/* verilator lint_off UNUSEDPARAM */
package cbt_factor_pkg;

  import cbt_pkg::*;

  // Interpolation polynomial, read by component and block of coefficients
  localparam int unsigned COMPONENTS = LIST_MAX + 1;
  localparam int unsigned COMPONENT_W = $clog2(COMPONENTS);
  localparam int unsigned ROW_COUNT_W = $clog2(COMPONENTS + 1);
  localparam int unsigned BLOCK_COEFFS = 32;
  localparam int unsigned BLOCK_COEFF_W = $clog2(BLOCK_COEFFS);
  localparam int unsigned POLY_BLOCKS = 8;
  localparam int unsigned POLY_BLOCK_W = $clog2(POLY_BLOCKS);
  localparam int unsigned DEGREE_W = POLY_BLOCK_W + BLOCK_COEFF_W;

  // Factorizer node memory. A node at depth l needs 1 + z (nk - l) columns of
  // its polynomial, where z is the z-degree, because a root of multiplicity r
  // strips at most r powers of u.
  localparam int unsigned WINDOW_MAX = 1 + LIST_MAX * NK_MAX;
  localparam int unsigned COLUMN_W = $clog2(WINDOW_MAX + 1);
  localparam int unsigned BANKS = 3;
  localparam int unsigned NODE_DEPTH = BANKS * WINDOW_MAX;
  localparam int unsigned NODE_ADDR_W = $clog2(NODE_DEPTH);
  localparam int unsigned LEVELS = NK_MAX + 1;
  localparam int unsigned LEVEL_W = $clog2(LEVELS + 1);
  localparam int unsigned STRIP_W = 3;

  // Root search, lanes evaluated per cycle
  localparam int unsigned ROOT_LANES = 16;
  localparam int unsigned ROOT_LANE_W = $clog2(ROOT_LANES);
  localparam int unsigned ROOT_BLOCK_W = SYM_W - ROOT_LANE_W;
  localparam int unsigned BOUND_W = SYM_W + 1;

  typedef logic [BLOCK_COEFFS-1:0][SYM_W-1:0] coeff_block_t;
  typedef logic [COMPONENTS-1:0][SYM_W-1:0] z_coeffs_t;
  typedef logic [NK_MAX-1:0][SYM_W-1:0] series_terms_t;

  typedef struct packed {
    logic [COMPONENT_W-1:0]  component;
    logic [POLY_BLOCK_W-1:0] block;
  } poly_addr_t;

  // top_component is the highest instantiated element, which bounds the z-degree
  typedef struct packed {
    gf_red_t           red;
    logic [NK_W-1:0]   nk;
    logic [LIST_W-1:0] top_component;
  } factor_cmd_t;

  // Series in the order found, then one end beat with the count
  typedef struct packed {
    logic              done;
    logic [LIST_W-1:0] count;
    logic              parity_error;
    series_terms_t     terms;
  } factor_series_t;

  // Rebuild and selection
  localparam int unsigned METRIC_W = 18;
  localparam int unsigned LOCATOR_TERMS = T_MAX + 1;
  localparam int unsigned SLOTS = LIST_MAX + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned WORD_RAM_DEPTH = SLOTS * (N_MAX + 1);
  localparam int unsigned WORD_ADDR_W = $clog2(WORD_RAM_DEPTH);
  localparam int unsigned BIT_SUM_W = 11;

  // Re-encoder entry by stream index. factor is F_s, the open factor for an
  // open position and the R factor for an R position.
  typedef struct packed {
    logic in_r;
    gf_t  psi;
    gf_t  factor;
  } reenc_entry_t;

  // Code of a word, roots[i] being alpha^(fcr + i)
  typedef struct packed {
    gf_red_t          red;
    logic [POS_W-1:0] n;
    logic [NK_W-1:0]  nk;
    syndromes_t       roots;
  } rebuild_code_t;

  // Per word, stop_rule_b selects rule B. erasures is the word's f, which
  // rule A takes off n when erase_en is set.
  typedef struct packed {
    rebuild_code_t     code;
    logic [POS_W-1:0]  k;
    logic [LIST_W-1:0] max_list;
    logic              stop_rule_b;
    logic              erase_en;
    logic [ERASE_CNT_W-1:0] erasures;
  } select_word_t;

  typedef struct packed {
    logic [LIST_W-1:0] list_size;
    logic              reused;
  } select_pass_t;

  // One beat per series, in the order found
  typedef struct packed {
    logic [LIST_W-1:0]   index;
    logic                kept;
    logic [METRIC_W-1:0] metric;
    logic [POS_W-1:0]    distance;
  } select_cand_t;

  // winner_distance is the distance that rule A reads, over the positions
  // that are not erased on a profile with erase_en
  typedef struct packed {
    logic [LIST_W-1:0]   list_size;
    logic                reused;
    logic [LIST_W-1:0]   series;
    logic [LIST_W-1:0]   kept;
    logic                winner_valid;
    logic [LIST_W-1:0]   winner;
    logic [METRIC_W-1:0] winner_metric;
    logic [POS_W-1:0]    winner_distance;
    logic                stop;
    logic                release_word;
    logic                parity_error;
  } select_pass_result_t;

  typedef struct packed {
    status_e           status;
    logic [LIST_W-1:0] list_size;
    logic [PASS_W-1:0] passes;
    logic [SYM_W-1:0]  corrected;
  } select_word_result_t;

  typedef struct packed {
    logic [POS_W-1:0] position;
    gf_t              symbol;
    logic             last;
  } select_symbol_t;

  // Rebuild command for one series, and its result
  typedef struct packed {
    series_terms_t     terms;
    logic [SLOT_W-1:0] slot;
  } rebuild_cmd_t;

  // informative counts the differences at positions whose LLR sums are not
  // all zero, and equals distance without erasures
  typedef struct packed {
    logic                kept;
    logic [METRIC_W-1:0] metric;
    logic [POS_W-1:0]    distance;
    logic [POS_W-1:0]    informative;
  } rebuild_result_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
