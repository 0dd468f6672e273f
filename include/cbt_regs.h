/* Chubut-RS register map, field layouts and completion record layout */
#ifndef CBT_REGS_H
#define CBT_REGS_H

/* Register offsets from the APB base */
#define CBT_REG_ID                 0x000u
#define CBT_REG_CTRL               0x004u
#define CBT_REG_STATUS             0x008u
#define CBT_REG_SCREEN_THR         0x00Cu
#define CBT_REG_WATCHDOG           0x010u
#define CBT_REG_COMB_TIMEOUT       0x014u
#define CBT_REG_PROFILE_COMMIT     0x018u
#define CBT_REG_IRQ_STATUS         0x020u
#define CBT_REG_IRQ_ENABLE         0x024u
#define CBT_REG_IRQ_COAL_COUNT     0x028u
#define CBT_REG_IRQ_COAL_TIME      0x02Cu
#define CBT_REG_SLOT_BASE_LO       0x030u
#define CBT_REG_SLOT_BASE_HI       0x034u
#define CBT_REG_RING_BASE_LO       0x038u
#define CBT_REG_RING_BASE_HI       0x03Cu
#define CBT_REG_RING_LOG2          0x040u
#define CBT_REG_PROD_IDX           0x044u
#define CBT_REG_CONS_IDX           0x048u
#define CBT_REG_DMA_ERR_SEQ        0x04Cu
#define CBT_REG_EXT_BASE_LO        0x050u
#define CBT_REG_EXT_BASE_HI        0x054u
#define CBT_REG_STAT_CLEAR         0x07Cu

/* Statistics counters, 32 bits, wrapping */
#define CBT_REG_FRAMES_ACCEPTED    0x080u
#define CBT_REG_FRAMES_INVALID     0x084u
#define CBT_REG_FRAMES_SHORT       0x088u
#define CBT_REG_FRAMES_LONG        0x08Cu
#define CBT_REG_BEATS_DROPPED      0x090u
#define CBT_REG_COPIES_LATE        0x094u
#define CBT_REG_COPIES_DUPLICATE   0x098u
#define CBT_REG_COPIES_MISMATCH    0x09Cu
#define CBT_REG_SLOTS_EVICTED      0x0A0u
#define CBT_REG_SLOTS_TIMEOUT      0x0A4u
#define CBT_REG_WORDS_ENTERED      0x0A8u
#define CBT_REG_WORDS_OK           0x0ACu
#define CBT_REG_WORDS_FAILED       0x0B0u
#define CBT_REG_WORDS_ABORTED      0x0B4u
#define CBT_REG_WORDS_ESCALATED    0x0B8u
#define CBT_REG_WORDS_SCREENED     0x0BCu
#define CBT_REG_PARITY_ERRORS      0x0C0u
#define CBT_REG_WORDS_POISONED     0x0C4u
#define CBT_REG_FLUSH_WORDS        0x0C8u
#define CBT_REG_ENC_LENGTH_ERRORS  0x0CCu
#define CBT_REG_ENC_INVALID        0x0D0u
#define CBT_REG_ERASED_SYMBOLS     0x0D4u
#define CBT_REG_WORDS_ERASED       0x0D8u
#define CBT_REG_WORDS_ERASE_LIMIT  0x0DCu
#define CBT_REG_TP_TAKEN           0x0E0u
#define CBT_REG_TP_OK              0x0E4u
#define CBT_REG_TP_SCREENED        0x0E8u
#define CBT_REG_TP_FAILED          0x0ECu
#define CBT_REG_TP_TURNED_AWAY     0x0F0u
#define CBT_STAT_COUNT             29u

/* Profile p, 0 to 15 */
#define CBT_PROFILES               16u
#define CBT_REG_PCODE(p)           (0x400u + 0x20u * (unsigned)(p))
#define CBT_REG_PSOFT(p)           (0x404u + 0x20u * (unsigned)(p))
#define CBT_REG_PSTATE(p)          (0x408u + 0x20u * (unsigned)(p))
#define CBT_REG_PEXT(p)            (0x40Cu + 0x20u * (unsigned)(p))
#define CBT_REG_PERASE(p)          (0x410u + 0x20u * (unsigned)(p))
#define CBT_REG_PTP(p)             (0x414u + 0x20u * (unsigned)(p))

/* Reset values */
#define CBT_RESET_ID               0x43520100u
#define CBT_RESET_SCREEN_THR       0x18u
#define CBT_RESET_WATCHDOG         0x4000u
#define CBT_RESET_COMB_TIMEOUT     0x10000u
#define CBT_RESET_IRQ_COAL_COUNT   1u
#define CBT_RESET_IRQ_COAL_TIME    0u
#define CBT_RESET_RING_LOG2        6u

/* CTRL */
#define CBT_CTRL_IN_EN             (1u << 0)
#define CBT_CTRL_ENC_EN            (1u << 1)
#define CBT_CTRL_FLUSH             (1u << 4)

/* STATUS */
#define CBT_STATUS_FLUSH_ACTIVE    (1u << 0)
#define CBT_STATUS_DMA_HALTED      (1u << 1)
#define CBT_STATUS_COMPILE_BUSY    (1u << 2)
#define CBT_STATUS_INPUT_IDLE      (1u << 3)

/* Single fields */
#define CBT_SCREEN_THR_MASK        0xFFu
#define CBT_WATCHDOG_MASK          0xFFFFFFu
#define CBT_COMB_TIMEOUT_MASK      0xFFFFFFu
#define CBT_IRQ_COAL_COUNT_MASK    0xFFFFu
#define CBT_IRQ_COAL_TIME_MASK     0xFFFFFFu
#define CBT_SLOT_BASE_LO_MASK      0xFFFFFF00u
#define CBT_RING_BASE_LO_MASK      0xFFFFFFF0u
#define CBT_EXT_BASE_LO_MASK       0xFFFFF000u
#define CBT_RING_LOG2_MASK         0x1Fu
#define CBT_RING_LOG2_MIN          6u
#define CBT_RING_LOG2_MAX          16u
#define CBT_STAT_CLEAR_ALL         (1u << 0)

/* PROFILE_COMMIT: write the index, read the last index and BUSY */
#define CBT_PROFILE_COMMIT_INDEX_MASK  0xFu
#define CBT_PROFILE_COMMIT_BUSY        (1u << 8)

/* IRQ_STATUS and IRQ_ENABLE */
#define CBT_IRQ_RECORD             (1u << 0)
#define CBT_IRQ_FAILED             (1u << 1)
#define CBT_IRQ_DROP               (1u << 2)
#define CBT_IRQ_PARITY             (1u << 3)
#define CBT_IRQ_DMA_ERROR          (1u << 4)
#define CBT_IRQ_COMPILE_DONE       (1u << 5)
#define CBT_IRQ_FLUSH_DONE         (1u << 6)
#define CBT_IRQ_ALL                0x7Fu

/* PCODE */
#define CBT_PCODE_POLY_SHIFT       0
#define CBT_PCODE_POLY_MASK        0xFFu
#define CBT_PCODE_FCR_SHIFT        8
#define CBT_PCODE_FCR_MASK         0xFFu
#define CBT_PCODE_N_SHIFT          16
#define CBT_PCODE_N_MASK           0xFFu
#define CBT_PCODE_K_SHIFT          24
#define CBT_PCODE_K_MASK           0xFFu
#define CBT_PCODE(poly, fcr, n, k) \
  ((((unsigned)(poly) & CBT_PCODE_POLY_MASK) << CBT_PCODE_POLY_SHIFT) | \
   (((unsigned)(fcr) & CBT_PCODE_FCR_MASK) << CBT_PCODE_FCR_SHIFT) | \
   (((unsigned)(n) & CBT_PCODE_N_MASK) << CBT_PCODE_N_SHIFT) | \
   (((unsigned)(k) & CBT_PCODE_K_MASK) << CBT_PCODE_K_SHIFT))

/* PSOFT */
#define CBT_PSOFT_DEPTH_SHIFT      0
#define CBT_PSOFT_DEPTH_MASK       0xFu
#define CBT_PSOFT_BUDGET_SHIFT     8
#define CBT_PSOFT_BUDGET_MASK      0x7FFu
#define CBT_PSOFT_MAX_LIST_SHIFT   20
#define CBT_PSOFT_MAX_LIST_MASK    0x7u
#define CBT_PSOFT_STOP_RULE_SHIFT  24
#define CBT_PSOFT_STOP_RULE_MASK   0x1u
#define CBT_PSOFT_OVERLOAD_SHIFT   25
#define CBT_PSOFT_OVERLOAD_MASK    0x1u
#define CBT_PSOFT(depth, budget, max_list, stop_rule, overload) \
  ((((unsigned)(depth) & CBT_PSOFT_DEPTH_MASK) << CBT_PSOFT_DEPTH_SHIFT) | \
   (((unsigned)(budget) & CBT_PSOFT_BUDGET_MASK) << CBT_PSOFT_BUDGET_SHIFT) | \
   (((unsigned)(max_list) & CBT_PSOFT_MAX_LIST_MASK) << CBT_PSOFT_MAX_LIST_SHIFT) | \
   (((unsigned)(stop_rule) & CBT_PSOFT_STOP_RULE_MASK) << CBT_PSOFT_STOP_RULE_SHIFT) | \
   (((unsigned)(overload) & CBT_PSOFT_OVERLOAD_MASK) << CBT_PSOFT_OVERLOAD_SHIFT))
#define CBT_STOP_RULE_A            0u
#define CBT_STOP_RULE_B            1u
#define CBT_OVERLOAD_STALL         0u
#define CBT_OVERLOAD_BYPASS        1u

/* PEXT */
#define CBT_PEXT_EXT_EN_SHIFT      0
#define CBT_PEXT_EXT_EN_MASK       0x1u
#define CBT_PEXT_BETA_SHIFT        8
#define CBT_PEXT_BETA_MASK         0x7Fu
#define CBT_PEXT(ext_en, beta) \
  ((((unsigned)(ext_en) & CBT_PEXT_EXT_EN_MASK) << CBT_PEXT_EXT_EN_SHIFT) | \
   (((unsigned)(beta) & CBT_PEXT_BETA_MASK) << CBT_PEXT_BETA_SHIFT))

/* PERASE */
#define CBT_PERASE_ERASE_EN_SHIFT  0
#define CBT_PERASE_ERASE_EN_MASK   0x1u
#define CBT_PERASE_ERASE_MAX_SHIFT 8
#define CBT_PERASE_ERASE_MAX_MASK  0x3Fu
#define CBT_PERASE(erase_en, erase_max) \
  ((((unsigned)(erase_en) & CBT_PERASE_ERASE_EN_MASK) << CBT_PERASE_ERASE_EN_SHIFT) | \
   (((unsigned)(erase_max) & CBT_PERASE_ERASE_MAX_MASK) << CBT_PERASE_ERASE_MAX_SHIFT))

/* PTP: 0 turns the test-pattern fallback off */
#define CBT_PTP_TP_ETA_SHIFT       0
#define CBT_PTP_TP_ETA_MASK        0x7u
#define CBT_PTP_TP_ETA_MAX         4u
#define CBT_PTP(tp_eta) \
  (((unsigned)(tp_eta) & CBT_PTP_TP_ETA_MASK) << CBT_PTP_TP_ETA_SHIFT)

/* PSTATE */
#define CBT_PSTATE_STATE_SHIFT     0
#define CBT_PSTATE_STATE_MASK      0x3u
#define CBT_PSTATE_REJECT_SHIFT    4
#define CBT_PSTATE_REJECT_MASK     0xFu
#define CBT_PSTATE_STATE(v)        (((unsigned)(v) >> CBT_PSTATE_STATE_SHIFT) & CBT_PSTATE_STATE_MASK)
#define CBT_PSTATE_REJECT(v)       (((unsigned)(v) >> CBT_PSTATE_REJECT_SHIFT) & CBT_PSTATE_REJECT_MASK)
#define CBT_PROF_STATE_INVALID     0u
#define CBT_PROF_STATE_VALID       1u
#define CBT_PROF_STATE_COMPILING   2u

/* Compile reject reasons, checked in this order */
#define CBT_REJECT_NONE            0u
#define CBT_REJECT_N_RANGE         1u
#define CBT_REJECT_NK_ODD          2u
#define CBT_REJECT_NK_RANGE        3u
#define CBT_REJECT_K_ZERO          4u
#define CBT_REJECT_DEPTH           5u
#define CBT_REJECT_POLY            6u
#define CBT_REJECT_LIST            7u
#define CBT_REJECT_ERASE_MAX       8u
#define CBT_REJECT_TP_ETA          9u

/*
 * Completion record, 16 bytes in the ring, read as two little-endian 64-bit
 * words: word 0 holds record bits 63:0 and word 1 bits 127:64. Each field
 * names its word, its shift inside that word and its unshifted mask.
 */
#define CBT_RECORD_BYTES           16u
#define CBT_SLOT_BYTES             256u

/*
 * Extrinsic slot of sequence number s at EXT_BASE + 2048 (s mod N): byte
 * 8j + b is the signed extrinsic value of bit b of symbol j.
 */
#define CBT_EXT_SLOT_BYTES         2048u
#define CBT_EXT_BYTE(j, b)         (8u * (unsigned)(j) + (unsigned)(b))

#define CBT_REC_SEQ_WORD           0
#define CBT_REC_SEQ_SHIFT          0
#define CBT_REC_SEQ_MASK           0xFFFFFFFFull
#define CBT_REC_TAG_WORD           0
#define CBT_REC_TAG_SHIFT          32
#define CBT_REC_TAG_MASK           0xFFFFull
#define CBT_REC_CW_WORD            0
#define CBT_REC_CW_SHIFT           48
#define CBT_REC_CW_MASK            0x7ull
#define CBT_REC_PROFILE_WORD       0
#define CBT_REC_PROFILE_SHIFT      52
#define CBT_REC_PROFILE_MASK       0xFull
#define CBT_REC_STATUS_WORD        0
#define CBT_REC_STATUS_SHIFT       56
#define CBT_REC_STATUS_MASK        0x3ull
#define CBT_REC_PATH_WORD          0
#define CBT_REC_PATH_SHIFT         58
#define CBT_REC_PATH_MASK          0x3ull
#define CBT_REC_FLAGS_WORD         1
#define CBT_REC_FLAGS_SHIFT        0
#define CBT_REC_FLAGS_MASK         0xFFull
#define CBT_REC_CORRECTED_WORD     1
#define CBT_REC_CORRECTED_SHIFT    8
#define CBT_REC_CORRECTED_MASK     0xFFull
#define CBT_REC_LIST_WORD          1
#define CBT_REC_LIST_SHIFT         16
#define CBT_REC_LIST_MASK          0x7ull
#define CBT_REC_PASSES_WORD        1
#define CBT_REC_PASSES_SHIFT       20
#define CBT_REC_PASSES_MASK        0xFull
#define CBT_REC_K_WORD             1
#define CBT_REC_K_SHIFT            24
#define CBT_REC_K_MASK             0xFFull
#define CBT_REC_ERASED_WORD        1
#define CBT_REC_ERASED_SHIFT       32
#define CBT_REC_ERASED_MASK        0xFFull
#define CBT_REC_ERASE_LIMIT_WORD   1
#define CBT_REC_ERASE_LIMIT_SHIFT  40
#define CBT_REC_ERASE_LIMIT_MASK   0x1ull
#define CBT_REC_TP_ROUTE_WORD      1
#define CBT_REC_TP_ROUTE_SHIFT     41
#define CBT_REC_TP_ROUTE_MASK      0x3ull
#define CBT_REC_TP_FOUND_WORD      1
#define CBT_REC_TP_FOUND_SHIFT     43
#define CBT_REC_TP_FOUND_MASK      0x1Full

/* Field of a record word, w being the word the field names */
#define CBT_REC_FIELD(w, shift, mask) (((unsigned long long)(w) >> (shift)) & (mask))
#define CBT_REC_SEQ(w0)            CBT_REC_FIELD(w0, CBT_REC_SEQ_SHIFT, CBT_REC_SEQ_MASK)
#define CBT_REC_TAG(w0)            CBT_REC_FIELD(w0, CBT_REC_TAG_SHIFT, CBT_REC_TAG_MASK)
#define CBT_REC_CW(w0)             CBT_REC_FIELD(w0, CBT_REC_CW_SHIFT, CBT_REC_CW_MASK)
#define CBT_REC_PROFILE(w0)        CBT_REC_FIELD(w0, CBT_REC_PROFILE_SHIFT, CBT_REC_PROFILE_MASK)
#define CBT_REC_STATUS(w0)         CBT_REC_FIELD(w0, CBT_REC_STATUS_SHIFT, CBT_REC_STATUS_MASK)
#define CBT_REC_PATH(w0)           CBT_REC_FIELD(w0, CBT_REC_PATH_SHIFT, CBT_REC_PATH_MASK)
#define CBT_REC_FLAGS(w1)          CBT_REC_FIELD(w1, CBT_REC_FLAGS_SHIFT, CBT_REC_FLAGS_MASK)
#define CBT_REC_CORRECTED(w1)      CBT_REC_FIELD(w1, CBT_REC_CORRECTED_SHIFT, CBT_REC_CORRECTED_MASK)
#define CBT_REC_LIST(w1)           CBT_REC_FIELD(w1, CBT_REC_LIST_SHIFT, CBT_REC_LIST_MASK)
#define CBT_REC_PASSES(w1)         CBT_REC_FIELD(w1, CBT_REC_PASSES_SHIFT, CBT_REC_PASSES_MASK)
#define CBT_REC_K(w1)              CBT_REC_FIELD(w1, CBT_REC_K_SHIFT, CBT_REC_K_MASK)
#define CBT_REC_ERASED(w1)         CBT_REC_FIELD(w1, CBT_REC_ERASED_SHIFT, CBT_REC_ERASED_MASK)
#define CBT_REC_ERASE_LIMIT(w1)    CBT_REC_FIELD(w1, CBT_REC_ERASE_LIMIT_SHIFT, CBT_REC_ERASE_LIMIT_MASK)
#define CBT_REC_TP_ROUTE(w1)       CBT_REC_FIELD(w1, CBT_REC_TP_ROUTE_SHIFT, CBT_REC_TP_ROUTE_MASK)
#define CBT_REC_TP_FOUND(w1)       CBT_REC_FIELD(w1, CBT_REC_TP_FOUND_SHIFT, CBT_REC_TP_FOUND_MASK)

/* STATUS field of a record */
#define CBT_STATUS_OK              0u
#define CBT_STATUS_FAILED          1u
#define CBT_STATUS_ABORTED         2u

/* PATH field of a record */
#define CBT_PATH_HARD              0u
#define CBT_PATH_SOFT              1u
#define CBT_PATH_BYPASS            2u
#define CBT_PATH_NONE              3u

/* TP_ROUTE field of a record */
#define CBT_TP_ROUTE_NONE          0u
#define CBT_TP_ROUTE_BYPASS        1u
#define CBT_TP_ROUTE_LIST0         2u
#define CBT_TP_ROUTE_ENGINE        3u

/* Bits of the FLAGS field */
#define CBT_FLAG_SCREENED          (1u << 0)
#define CBT_FLAG_RETRIED           (1u << 1)
#define CBT_FLAG_POISONED          (1u << 2)
#define CBT_FLAG_TIMEOUT           (1u << 3)
#define CBT_FLAG_LENGTH_ERROR      (1u << 4)
#define CBT_FLAG_BUS_ERROR         (1u << 5)
#define CBT_FLAG_COMBINED          (1u << 6)
#define CBT_FLAG_EXT_VALID         (1u << 7)

#endif /* CBT_REGS_H */
