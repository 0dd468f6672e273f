// Test-pattern decoder widths and structs
package cbt_tp_pkg;
  import cbt_pkg::*;

  // Patterns and candidates
  localparam int unsigned TP_ETA_MAX     = 4;
  localparam int unsigned TP_PATTERNS    = 1 << TP_ETA_MAX;
  localparam int unsigned TP_PAT_W       = TP_ETA_MAX;
  localparam int unsigned TP_KEEP        = EXT_CANDS;
  localparam int unsigned TP_QUEUE_DEPTH = 4;

  // A decoded pattern differs from the hard word at its erasures, its
  // errors and the test positions, at most NK_MAX + TP_ETA_MAX positions
  localparam int unsigned TP_DIFF_MAX    = NK_MAX + TP_ETA_MAX;
  localparam int unsigned TP_DIFF_W      = $clog2(TP_DIFF_MAX + 1);

  // A word handed to the fallback: the escalation request (profile
  // snapshot, retention slot, hard syndromes, flags with retried, f), the
  // profile's TP_ETA, the route, and the engine's list size and passes on
  // the engine route
  typedef struct packed {
    esc_req_t          esc;
    logic [TP_ETA_W-1:0] eta;
    tp_route_e         route;
    logic [LIST_W-1:0] list_size;
    logic [PASS_W-1:0] passes;
  } tp_req_t;

  // One test position: stream index, the second choice's flipped bit as a
  // symbol, the point alpha^(n-1-index) and the hard decision
  typedef struct packed {
    logic [POS_W-1:0] index;
    gf_t              flip;
    gf_t              point;
    gf_t              hard;
  } tp_test_t;

  // What the load finds in a word
  typedef struct packed {
    logic [TP_ETA_W-1:0]              eta;
    tp_test_t [TP_ETA_MAX-1:0]        test;
    erasures_t                        erasures;
  } tp_word_t;

  // Syndrome change of each test position's flip, zero past n - k and past eta
  typedef syndromes_t [TP_ETA_MAX-1:0] tp_deltas_t;

  // One difference between a codeword and the hard word
  typedef struct packed {
    logic [POS_W-1:0] index;
    gf_t              diff;
  } tp_diff_t;

  // A codeword's symbols at the test positions, which tell decoded
  // patterns of one word apart
  typedef logic [TP_ETA_MAX-1:0][SYM_W-1:0] tp_sig_t;

  // One beat of a pattern's decode, roots in stream order. Every pattern
  // gives at least one beat, and a pattern without roots gives one beat with
  // root_valid low and first and last set. decoded is the same on every beat
  // of a pattern: locator accepted and distinct roots below n equal to L.
  typedef struct packed {
    logic                word_last;
    logic                first;
    logic                last;
    logic [TP_PAT_W-1:0] pattern;
    logic                decoded;
    logic                root_valid;
    logic [POS_W-1:0]    index;
    gf_t                 value;
  } tp_root_beat_t;

  // What the collector hands the release stage for one word: C in order,
  // winner first, with each codeword's metric, lowest pattern and number of
  // difference entries, and TP_FOUND
  typedef struct packed {
    logic [TP_FOUND_W-1:0]                  found;
    logic [EXT_CAND_W-1:0]                  kept;
    logic [TP_KEEP-1:0][EXT_METRIC_W-1:0]   metric;
    logic [TP_KEEP-1:0][TP_PAT_W-1:0]       pattern;
    logic [TP_KEEP-1:0][TP_DIFF_W-1:0]      length;
    logic                                   parity_error;
  } tp_select_t;

endpackage
