// Chubut-RS shared widths, structs and enums
package cbt_pkg;

  // Field and code limits
  localparam int unsigned SYM_W        = 8;
  localparam int unsigned N_MAX        = 255;
  localparam int unsigned NK_MAX       = 32;
  localparam int unsigned T_MAX        = 16;
  localparam int unsigned DEPTH_MAX    = 8;
  localparam int unsigned RED_CONSTS   = 7;
  localparam int unsigned POS_W        = 8;
  localparam int unsigned NK_W         = 6;
  localparam int unsigned T_W          = 5;
  localparam int unsigned DEPTH_W      = 4;
  localparam int unsigned CW_IDX_W     = 3;

  // Soft input and combined LLRs
  localparam int unsigned BITS_PER_SYM = 8;
  localparam int unsigned LLR_IN_W     = 6;
  localparam int unsigned LLR_W        = 8;
  localparam int unsigned REL_W        = 8;
  localparam int unsigned SOFT_TDATA_W = BITS_PER_SYM * LLR_IN_W;
  localparam int unsigned SOFT_TUSER_W = 25;
  localparam int unsigned ENC_TUSER_W  = 4;
  localparam int unsigned RET_SYM_W    = BITS_PER_SYM * LLR_W;

  // Frames and tags
  localparam int unsigned TAG_W        = 16;
  localparam int unsigned COPY_W       = 2;
  localparam int unsigned FRAME_SYMS   = 2048;
  localparam int unsigned BEAT_IDX_W   = 11;
  localparam int unsigned BEAT_CNT_W   = 12;

  // Profiles
  localparam int unsigned PROFILES     = 16;
  localparam int unsigned PROF_IDX_W   = 4;
  localparam int unsigned BUDGET_W     = 11;
  localparam int unsigned LIST_W       = 3;
  localparam int unsigned LIST_MAX     = 4;
  localparam int unsigned PASS_W       = 4;

  // Word tracking
  localparam int unsigned SEQ_W        = 32;
  localparam int unsigned ROB_DEPTH    = 64;
  localparam int unsigned ROB_IDX_W    = 6;
  localparam int unsigned RET_SLOTS    = 22;
  localparam int unsigned RET_SLOT_W   = 5;
  localparam int unsigned HARD_SLOTS   = 8;
  localparam int unsigned HARD_SLOT_W  = 3;
  localparam int unsigned ROOT_BANKS   = 8;
  localparam int unsigned ROOT_SHORT_BANKS = 16;
  localparam int unsigned ROOT_BANK_W  = 5;
  localparam int unsigned CHIEN_HEADERS = 16;
  // Words of n <= HARD_RING_N go into a ring of the hard word buffer in
  // place of a hard slot
  localparam int unsigned HARD_RING_N  = 8;
  localparam int unsigned HARD_RING    = 128;
  localparam int unsigned HARD_RING_W  = 7;
  localparam int unsigned HARD_BUF_W   = SYM_W + REL_W + 1;

  // Buses
  localparam int unsigned AXI_ADDR_W   = 64;
  localparam int unsigned AXI_DATA_W   = 128;
  localparam int unsigned AXI_STRB_W   = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W     = 4;
  localparam int unsigned APB_ADDR_W   = 12;
  localparam int unsigned APB_DATA_W   = 32;
  localparam int unsigned SLOT_BYTES   = 256;
  localparam int unsigned RECORD_BYTES = 16;
  localparam int unsigned RING_LOG2_MIN = 6;
  localparam int unsigned RING_LOG2_MAX = 16;

  // Extrinsic output: one signed byte per bit, two symbols per beat, chunks
  // of at most eight beats, and up to five candidate words per word
  localparam int unsigned BETA_W          = 7;
  localparam int unsigned EXT_BYTE_W      = 8;
  localparam int unsigned EXT_SYM_W       = BITS_PER_SYM * EXT_BYTE_W;
  localparam int unsigned EXT_SLOT_BYTES  = 2048;
  localparam int unsigned EXT_SLOT_SHIFT  = 11;
  localparam int unsigned EXT_BASE_SHIFT  = 12;
  localparam int unsigned EXT_CHUNK_BEATS = 8;
  localparam int unsigned EXT_CHUNK_SYMS  = 16;
  localparam int unsigned EXT_CANDS       = 5;
  localparam int unsigned EXT_CAND_W      = 3;
  localparam int unsigned EXT_METRIC_W    = 18;

  // Erasures: a count of up to n per word, the limit is at most n - k - 2,
  // and the solver takes the points of the first NK_MAX erased symbols
  localparam int unsigned ERASE_CNT_W     = 8;
  localparam int unsigned ERASE_MAX_W     = 6;
  localparam int unsigned ERASE_POINTS    = NK_MAX;

  // Test-pattern fallback: up to four test positions, so up to 16 distinct
  // codewords per word
  localparam int unsigned TP_ETA_W        = 3;
  localparam int unsigned TP_FOUND_W      = 5;

  // Soft input tuser fields
  localparam int unsigned TUSER_TAG_LSB     = 0;
  localparam int unsigned TUSER_COPY_LSB    = 16;
  localparam int unsigned TUSER_LAST_COPY   = 18;
  localparam int unsigned TUSER_PROFILE_LSB = 19;
  localparam int unsigned TUSER_SOF         = 23;
  localparam int unsigned TUSER_ERASE       = 24;

  typedef logic [SYM_W-1:0] gf_t;
  typedef logic [RED_CONSTS-1:0][SYM_W-1:0] gf_red_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [BITS_PER_SYM-1:0][LLR_W-1:0] sym_llr_t;
  typedef logic [BITS_PER_SYM-1:0][EXT_BYTE_W-1:0] ext_sym_t;

  typedef enum logic [1:0] {
    STATUS_OK      = 2'd0,
    STATUS_FAILED  = 2'd1,
    STATUS_ABORTED = 2'd2
  } status_e;

  typedef enum logic [1:0] {
    PATH_HARD   = 2'd0,
    PATH_SOFT   = 2'd1,
    PATH_BYPASS = 2'd2,
    PATH_NONE   = 2'd3
  } path_e;

  typedef enum logic [3:0] {
    REJECT_NONE       = 4'd0,
    REJECT_N_RANGE    = 4'd1,
    REJECT_NK_ODD     = 4'd2,
    REJECT_NK_RANGE   = 4'd3,
    REJECT_K_ZERO     = 4'd4,
    REJECT_DEPTH      = 4'd5,
    REJECT_POLY       = 4'd6,
    REJECT_LIST       = 4'd7,
    REJECT_ERASE_MAX  = 4'd8,
    REJECT_TP_ETA     = 4'd9
  } reject_e;

  typedef enum logic [1:0] {
    PROF_INVALID   = 2'd0,
    PROF_VALID     = 2'd1,
    PROF_COMPILING = 2'd2
  } prof_state_e;

  typedef enum logic [1:0] {
    ESC_LOCATOR = 2'd0,
    ESC_RECHECK = 2'd1,
    ESC_SCREEN  = 2'd2
  } esc_reason_e;

  typedef enum logic [1:0] {
    TP_ROUTE_NONE   = 2'd0,
    TP_ROUTE_BYPASS = 2'd1,
    TP_ROUTE_LIST0  = 2'd2,
    TP_ROUTE_ENGINE = 2'd3
  } tp_route_e;

  // Profile fields as software writes them
  typedef struct packed {
    logic [TP_ETA_W-1:0] tp_eta;
    logic [SYM_W-1:0]    poly;
    logic [SYM_W-1:0]    fcr;
    logic [POS_W-1:0]    n;
    logic [POS_W-1:0]    k;
    logic [DEPTH_W-1:0]  depth;
    logic [BUDGET_W-1:0] budget;
    logic [LIST_W-1:0]   max_list;
    logic                stop_rule;
    logic                overload;
    logic                ext_en;
    logic [BETA_W-1:0]   beta;
    logic                erase_en;
    logic [ERASE_MAX_W-1:0] erase_max;
  } prof_user_t;

  // Compiled profile, snapshotted per frame
  typedef struct packed {
    prof_user_t                    user;
    logic [PROF_IDX_W-1:0]         index;
    gf_red_t                       red;
    gf_t                           alpha_fcr;
    gf_t                           alpha_1mfcr;
    gf_t                           alpha_top;
    logic [NK_W-1:0]               nk;
    logic [T_W-1:0]                t;
    logic [NK_MAX-1:0][SYM_W-1:0]  roots;
  } prof_snap_t;

  typedef logic [NK_MAX-1:0][SYM_W-1:0] gen_poly_t;

  typedef struct packed {
    logic combined;
    logic bus_error;
    logic length_error;
    logic timeout;
    logic poisoned;
    logic retried;
    logic screened;
  } rec_flags_t;

  typedef struct packed {
    prof_snap_t             prof;
    logic [TAG_W-1:0]       tag;
    logic [COPY_W-1:0]      copy;
    logic                   last_copy;
    logic [BEAT_CNT_W-1:0]  beats;
    logic                   length_error;
  } frame_desc_t;

  // Header of a word leaving the combining unit
  typedef struct packed {
    prof_snap_t             prof;
    logic [TAG_W-1:0]       tag;
    logic [CW_IDX_W-1:0]    cw_index;
    logic [COPY_W-1:0]      copies;
    logic                   length_error;
    logic                   incomplete;
    logic                   poisoned;
  } word_hdr_t;

  // Header of a word after entry
  typedef struct packed {
    word_hdr_t               hdr;
    logic [SEQ_W-1:0]        seq;
    logic [ROB_IDX_W-1:0]    rob_idx;
    logic [RET_SLOT_W-1:0]   ret_slot;
    logic [HARD_SLOT_W-1:0]  hard_slot;
  } word_ctx_t;

  typedef struct packed {
    logic             erased;
    logic [SYM_W-1:0] hard;
    logic [REL_W-1:0] rel;
  } hard_sym_t;

  // Erased symbols of a word: the count f over all n positions, and the
  // points alpha^(n-1-s) of the first ERASE_POINTS of them in stream order
  typedef struct packed {
    logic [ERASE_CNT_W-1:0]                count;
    logic [ERASE_POINTS-1:0][SYM_W-1:0]    point;
  } erasures_t;

  typedef logic [NK_MAX-1:0][SYM_W-1:0] syndromes_t;
  typedef logic [T_MAX:0][SYM_W-1:0]    locator_t;
  typedef logic [T_MAX-1:0][SYM_W-1:0]  evaluator_t;

  // Errata locator Psi = Lambda Gamma and its evaluator S Psi mod x^(n-k)
  typedef logic [NK_MAX:0][SYM_W-1:0]   errata_t;
  typedef logic [NK_MAX-1:0][SYM_W-1:0] errata_eval_t;

  // Final or escalating outcome of a word. The test-pattern fields lead, so
  // the fields below keep their bit positions.
  typedef struct packed {
    tp_route_e             tp_route;
    logic [TP_FOUND_W-1:0] tp_found;
    logic [ROB_IDX_W-1:0]  rob_idx;
    logic [RET_SLOT_W-1:0] ret_slot;
    status_e               status;
    path_e                 path;
    rec_flags_t            flags;
    logic [SYM_W-1:0]      corrected;
    logic [LIST_W-1:0]     list_size;
    logic [PASS_W-1:0]     passes;
    logic [ERASE_CNT_W-1:0] erasures;
    logic                  erase_limit;
  } word_result_t;

  typedef struct packed {
    word_ctx_t    ctx;
    syndromes_t   syndromes;
    esc_reason_e  reason;
    rec_flags_t   flags;
    logic [SYM_W-1:0] corrected;
    logic [ERASE_CNT_W-1:0] erasures;
  } esc_req_t;

  // Completion record, one 128-bit beat
  typedef struct packed {
    logic [15:0]           reserved4;
    logic [TP_FOUND_W-1:0] tp_found;
    tp_route_e             tp_route;
    logic                  erase_limit;
    logic [ERASE_CNT_W-1:0] erasures;
    logic [SYM_W-1:0]      k;
    logic [PASS_W-1:0]     passes;
    logic                  reserved1;
    logic [LIST_W-1:0]     list_size;
    logic [SYM_W-1:0]      corrected;
    logic                  ext_valid;
    rec_flags_t            flags;
    logic                  reserved_copies;
    logic [2:0]            copies;
    path_e                 path;
    status_e               status;
    logic [PROF_IDX_W-1:0] profile;
    logic                  reserved_cw;
    logic [CW_IDX_W-1:0]   cw_index;
    logic [TAG_W-1:0]      tag;
    logic [SEQ_W-1:0]      seq;
  } record_t;

  // Interrupt status bits
  localparam int unsigned IRQ_RECORD       = 0;
  localparam int unsigned IRQ_FAILED       = 1;
  localparam int unsigned IRQ_DROP         = 2;
  localparam int unsigned IRQ_PARITY       = 3;
  localparam int unsigned IRQ_DMA_ERROR    = 4;
  localparam int unsigned IRQ_COMPILE_DONE = 5;
  localparam int unsigned IRQ_FLUSH_DONE   = 6;
  localparam int unsigned IRQ_SOURCES      = 7;

  // Parity errors that one cycle can report. The units of a soft engine can
  // report up to 21 together (five node RAMs, five word RAM slots, two
  // memories each in the sort, assigner and re-encoder, and four single
  // reads). The top adds both engines, the test-pattern decoder (at most
  // three in one cycle, seven by its port width), the two slot readers of the
  // combining store, the frame buffer, the correction stage and the output
  // DMA, at most 54 by the port widths.
  localparam int unsigned ENGINE_PARITY_W = 5;
  localparam int unsigned PARITY_COUNT_W  = 6;

  // One-cycle event pulses counted by the statistics block, and the number of
  // parity errors in the cycle
  typedef struct packed {
    logic tp_taken;
    logic tp_ok;
    logic tp_screened;
    logic tp_failed;
    logic tp_turned_away;
    logic frame_accepted;
    logic frame_invalid_profile;
    logic frame_short;
    logic frame_long;
    logic beat_dropped;
    logic copy_late;
    logic copy_duplicate;
    logic copy_profile_mismatch;
    logic slot_evicted;
    logic slot_timeout;
    logic word_entered;
    logic word_ok;
    logic word_failed;
    logic word_aborted;
    logic word_escalated;
    logic word_screened;
    logic [PARITY_COUNT_W-1:0] parity_errors;
    logic word_poisoned;
    logic flush_dropped_word;
    logic enc_length_error;
    logic enc_invalid_profile;
    logic erased_symbol;
    logic word_erased;
    logic word_erase_limit;
  } stat_events_t;

  localparam int unsigned STAT_EVENTS = $bits(stat_events_t) - PARITY_COUNT_W + 1;

endpackage
