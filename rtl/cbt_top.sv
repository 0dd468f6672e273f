// Chubut-RS top level. Frames enter through ingest and the deinterleaver,
// pass the combining unit and word entry, and are decoded by the hard path
// (syndromes, key equation, root search, correction stream). A word that the
// correction stream does not release as final goes to the escalation
// scheduler, which queues it and runs it on one of two soft engines, or hands
// it to the test-pattern fallback, all of which read its sums from the
// retention store. The reorder buffer and the output DMA write every word's
// data slot and completion record in entry order, and the encoder and the
// register block sit beside it.
module cbt_top
  import cbt_pkg::*;
  import cbt_tp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // soft input
    input  logic                    s_axis_soft_tvalid,
    output logic                    s_axis_soft_tready,
    input  logic [SOFT_TDATA_W-1:0] s_axis_soft_tdata,
    input  logic [SOFT_TUSER_W-1:0] s_axis_soft_tuser,
    input  logic                    s_axis_soft_tlast,

    // encoder
    input  logic                   s_axis_enc_tvalid,
    output logic                   s_axis_enc_tready,
    input  logic [      SYM_W-1:0] s_axis_enc_tdata,
    input  logic [ENC_TUSER_W-1:0] s_axis_enc_tuser,
    input  logic                   s_axis_enc_tlast,
    output logic                   m_axis_enc_tvalid,
    input  logic                   m_axis_enc_tready,
    output logic [      SYM_W-1:0] m_axis_enc_tdata,
    output logic                   m_axis_enc_tlast,

    // AXI4 manager, write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    output logic irq
);

  localparam int unsigned SOFT_ENGINES = 2;
  localparam int unsigned TP_PORT = 1 + SOFT_ENGINES;
  localparam int unsigned DMA_SOURCES = 2 + SOFT_ENGINES;
  localparam int unsigned RET_READERS = 2 + SOFT_ENGINES;
  localparam int unsigned SUBBANKS = 4;

  logic rst_sync_n;

  // register block outputs
  logic ctrl_in_en;
  logic ctrl_enc_en;
  logic [REL_W-1:0] regs_screen_thr;
  logic [AXI_ADDR_W-1:0] regs_slot_base;
  logic [AXI_ADDR_W-1:0] regs_ring_base;
  logic [AXI_ADDR_W-1:0] regs_ext_base;
  logic [4:0] regs_ring_log2;
  logic [SEQ_W-1:0] regs_cons_idx;
  prof_snap_t [PROFILES-1:0] prof_table;
  prof_state_e [PROFILES-1:0] prof_state;
  gen_poly_t [PROFILES-1:0] prof_gen;

  // status into the register block
  logic [SEQ_W-1:0] dma_prod_idx;
  logic dma_halted;
  logic [SEQ_W-1:0] dma_err_seq;
  logic input_idle;
  stat_events_t stat_events;
  logic [IRQ_SOURCES-1:0] irq_events;

  // encoder events
  logic enc_length_error;
  logic enc_invalid_profile;

  // ingest to frame buffer
  logic ingest_buffer_write_valid;
  logic ingest_buffer_write_bank;
  logic [BEAT_IDX_W-1:0] ingest_buffer_write_address;
  logic [SOFT_TDATA_W-1:0] ingest_buffer_write_data;
  logic ingest_buffer_close_valid;
  logic buffer_ingest_close_ready;
  frame_desc_t ingest_buffer_close_desc;
  logic ingest_buffer_close_bank;
  logic ingest_buffer_close_small;
  logic [$clog2(SUBBANKS)-1:0] ingest_buffer_close_subbank;
  logic [POS_W-1:0] ingest_buffer_close_row;
  logic [DEPTH_W-1:0] ingest_buffer_close_column;
  logic [1:0] buffer_ingest_bank_free;
  logic [1:0][SUBBANKS-1:0] buffer_ingest_subbank_free;
  logic ingest_frame_accepted;
  logic ingest_frame_invalid_profile;
  logic ingest_frame_short;
  logic ingest_frame_long;
  logic ingest_beat_dropped;
  logic ingest_drop_event;

  // frame buffer to combining unit
  logic buffer_combine_desc_valid;
  logic combine_buffer_desc_ready;
  frame_desc_t buffer_combine_desc;
  logic buffer_combine_valid;
  logic combine_buffer_ready;
  logic [SOFT_TDATA_W-1:0] buffer_combine_llr;
  logic buffer_combine_poison;
  logic buffer_combine_first;
  logic buffer_combine_last;
  logic buffer_combine_frame_last;
  logic [CW_IDX_W-1:0] buffer_combine_cw_index;
  logic buffer_combine_incomplete;
  logic buffer_parity_error;
  logic combine_copy_late;
  logic combine_copy_duplicate;
  logic combine_copy_profile_mismatch;
  logic combine_slot_evicted;
  logic combine_slot_timeout;
  logic combine_drop_event;
  logic [1:0] combine_parity_errors;

  // combining unit to word entry
  logic comb_entry_valid;
  logic comb_entry_ready;
  sym_llr_t comb_entry_llr;
  logic comb_entry_first;
  logic comb_entry_last;
  logic comb_entry_poison;
  word_hdr_t comb_entry_hdr;

  // word entry allocations
  logic rob_entry_alloc_ready;
  logic dma_entry_window_open;
  logic entry_alloc_ready;
  logic entry_rob_alloc_valid;
  logic [SEQ_W-1:0] rob_entry_seq;
  logic [ROB_IDX_W-1:0] rob_entry_idx;
  logic [TAG_W-1:0] entry_rob_tag;
  logic [CW_IDX_W-1:0] entry_rob_cw_index;
  logic [PROF_IDX_W-1:0] entry_rob_profile;
  logic [SYM_W-1:0] entry_rob_k;
  rec_flags_t entry_rob_flags;
  logic [2:0] entry_rob_copies;
  logic ret_entry_slot_valid;
  logic [RET_SLOT_W-1:0] ret_entry_slot;
  logic entry_ret_alloc;
  logic entry_ret_wr_en;
  logic [RET_SLOT_W-1:0] entry_ret_wr_slot;
  logic [POS_W-1:0] entry_ret_wr_addr;
  sym_llr_t entry_ret_wr_data;
  logic entry_hbuf_wr_en;
  logic entry_hbuf_wr_ring;
  logic [HARD_SLOT_W-1:0] entry_hbuf_wr_slot;
  logic [POS_W-1:0] entry_hbuf_wr_addr;
  hard_sym_t entry_hbuf_wr_data;
  logic entry_word_entered;
  logic entry_erased_symbol;
  logic entry_word_erased;
  logic entry_word_erase_limit;

  // hard path
  logic entry_syn_valid;
  logic entry_syn_ready;
  logic [SYM_W-1:0] entry_syn_sym;
  logic entry_syn_erased;
  logic entry_syn_first;
  logic entry_syn_last;
  logic entry_syn_poison;
  word_ctx_t entry_syn_ctx;
  logic syn_kes_valid;
  logic syn_kes_ready;
  syndromes_t syn_kes_syndromes;
  erasures_t syn_kes_erasures;
  word_ctx_t syn_kes_ctx;
  logic kes_chien_valid;
  logic kes_chien_ready;
  errata_t kes_chien_locator;
  errata_eval_t kes_chien_evaluator;
  logic [NK_W-1:0] kes_chien_length;
  logic [ERASE_CNT_W-1:0] kes_chien_erasures;
  syndromes_t kes_chien_syndromes;
  word_ctx_t kes_chien_ctx;
  logic chien_correct_valid;
  logic chien_correct_ready;
  logic [ROOT_BANK_W-1:0] chien_correct_bank;
  logic chien_correct_accepted;
  logic [NK_W-1:0] chien_correct_count;
  logic [ERASE_CNT_W-1:0] chien_correct_erasures;
  syndromes_t chien_correct_syndromes;
  word_ctx_t chien_correct_ctx;
  logic chien_correct_clear;
  logic chien_correct_root_valid;
  logic [ROOT_BANK_W-1:0] chien_correct_root_bank;
  logic [$clog2(NK_MAX)-1:0] chien_correct_root_slot;
  logic [POS_W-1:0] chien_correct_root_index;
  logic chien_correct_value_valid;
  logic [ROOT_BANK_W-1:0] chien_correct_value_bank;
  logic [$clog2(NK_MAX)-1:0] chien_correct_value_slot;
  gf_t chien_correct_value;
  logic correct_chien_release_valid;
  logic [ROOT_BANK_W-1:0] correct_chien_release_bank;

  // correction stream outputs
  logic correct_ret_rd_en;
  logic [RET_SLOT_W-1:0] correct_ret_rd_slot;
  logic [POS_W-1:0] correct_ret_rd_addr;
  logic correct_dma_valid;
  logic correct_dma_ready;
  logic [SYM_W-1:0] correct_dma_byte;
  logic correct_dma_last;
  logic [SEQ_W-1:0] correct_dma_seq;
  logic [ROB_IDX_W-1:0] correct_dma_rob_idx;
  logic correct_ext_valid;
  logic correct_ext_ready;
  ext_sym_t correct_ext_data;
  logic correct_ext_last;
  logic [SEQ_W-1:0] correct_ext_seq;
  logic [ROB_IDX_W-1:0] correct_ext_rob_idx;
  logic correct_rob_valid;
  word_result_t correct_rob_result;
  logic correct_esc_ready;
  logic correct_entry_credit_valid;
  logic [HARD_SLOT_W-1:0] correct_entry_credit_slot;
  logic correct_entry_ring_valid;
  logic [POS_W-1:0] correct_entry_ring_count;
  logic correct_parity_error;
  logic chien_parity_error;
  logic correct_word_screened;

  // retention readers (0 correction retry, 1 and 2 soft engines, 3 fallback)
  logic [RET_READERS-1:0] reader_ret_rd_en;
  logic [RET_READERS-1:0][RET_SLOT_W-1:0] reader_ret_rd_slot;
  logic [RET_READERS-1:0][POS_W-1:0] reader_ret_rd_addr;

  // flush
  logic ctrl_flush_start;
  logic flush_active;
  logic flush_done;
  logic flush_hold;
  logic flush_drain;
  logic flush_abort;
  logic flush_mark;
  logic flush_restart;
  logic buffer_idle;
  logic combine_idle;
  logic [SOFT_ENGINES-1:0] engine_dma_valid;
  logic [SOFT_ENGINES-1:0] engine_dma_ready;
  logic [SOFT_ENGINES-1:0] engine_ext_valid;
  logic [SOFT_ENGINES-1:0] engine_ext_ready;
  logic [SOFT_ENGINES-1:0] engine_release_fire;
  logic [SOFT_ENGINES-1:0] engine_release_last;

  // The combining store reads these, and this build has none.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [23:0] regs_comb_timeout;
  logic correct_word_escalated;
  logic sched_word_timeout;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [23:0] regs_watchdog;
  logic correct_esc_valid;
  esc_req_t correct_esc_req;
  logic [RET_READERS-1:0] ret_reader_rd_valid;
  sym_llr_t [RET_READERS-1:0] ret_reader_rd_data;
  logic [RET_READERS-1:0] ret_reader_rd_parity_error;
  logic [DMA_SOURCES-1:0] src_dma_ready;

  // escalation scheduler and soft engines
  logic [SOFT_ENGINES-1:0] sched_engine_start_valid;
  logic [SOFT_ENGINES-1:0] sched_engine_start_ready;
  esc_req_t [SOFT_ENGINES-1:0] sched_engine_start_req;
  logic [SOFT_ENGINES-1:0] sched_engine_abort;
  logic [SOFT_ENGINES-1:0] engine_sched_pass_start;
  logic [SOFT_ENGINES-1:0] engine_sched_done_valid;
  logic [SOFT_ENGINES-1:0] engine_sched_done_ready;
  word_result_t [SOFT_ENGINES-1:0] engine_sched_done_result;
  logic [SOFT_ENGINES-1:0][ENGINE_PARITY_W-1:0] engine_parity_errors;
  logic [SOFT_ENGINES-1:0] engine_sched_ask_valid;
  word_result_t [SOFT_ENGINES-1:0] engine_sched_ask_result;
  esc_req_t [SOFT_ENGINES-1:0] engine_sched_word_req;
  logic [SOFT_ENGINES-1:0] sched_engine_ask_done;
  logic [SOFT_ENGINES-1:0] sched_engine_ask_taken;
  logic soft_rob_valid;
  word_result_t soft_rob_result;
  logic sched_ret_free_valid;
  logic [RET_SLOT_W-1:0] sched_ret_free_slot;
  logic sched_word_escalated;
  logic sched_tp_taken;
  logic sched_tp_turned_away;

  // test-pattern fallback
  logic sched_tp_start_valid;
  logic tp_sched_start_ready;
  tp_req_t sched_tp_start_req;
  logic tp_sched_done_valid;
  logic tp_sched_done_ready;
  word_result_t tp_sched_done_result;
  logic tp_word_ok;
  logic tp_word_screened;
  logic tp_word_failed;
  logic [2:0] tp_parity_errors;

  // output DMA sources (0 correction stream, 1 and 2 soft engines, 3 fallback)
  logic [DMA_SOURCES-1:0] src_dma_valid;
  logic [DMA_SOURCES-1:0][SYM_W-1:0] src_dma_byte;
  logic [DMA_SOURCES-1:0] src_dma_last;
  logic [DMA_SOURCES-1:0][SEQ_W-1:0] src_dma_seq;
  logic [DMA_SOURCES-1:0][ROB_IDX_W-1:0] src_dma_rob_idx;
  logic [DMA_SOURCES-1:0] src_ext_valid;
  logic [DMA_SOURCES-1:0] src_ext_ready;
  ext_sym_t [DMA_SOURCES-1:0] src_ext_data;
  logic [DMA_SOURCES-1:0] src_ext_last;
  logic [DMA_SOURCES-1:0][SEQ_W-1:0] src_ext_seq;
  logic [DMA_SOURCES-1:0][ROB_IDX_W-1:0] src_ext_rob_idx;

  // reorder buffer and DMA
  logic [DMA_SOURCES-1:0] dma_rob_enq_valid;
  logic [DMA_SOURCES-1:0][ROB_IDX_W-1:0] dma_rob_enq_idx;
  logic [DMA_SOURCES-1:0] dma_rob_ext_enq_valid;
  logic [DMA_SOURCES-1:0][ROB_IDX_W-1:0] dma_rob_ext_enq_idx;
  logic dma_rob_resp_valid;
  logic [ROB_IDX_W-1:0] dma_rob_resp_idx;
  logic dma_rob_resp_bus_error;
  logic dma_rob_resp_poisoned;
  logic rob_dma_rec_valid;
  logic dma_rob_rec_ready;
  record_t rob_dma_rec;
  logic dma_rob_rec_done;
  logic dma_rob_rewind;
  logic rob_word_ok;
  logic rob_word_failed;
  logic rob_word_aborted;
  logic rob_word_poisoned;
  logic rob_irq_record;
  logic rob_irq_failed;
  logic dma_irq_error;
  logic dma_parity_error;

  // final results free their retention slot
  logic final_ret_free_valid;
  logic [RET_SLOT_W-1:0] final_ret_free_slot;

  // reset
  cbt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // registers, profiles, statistics, interrupts
  cbt_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .ctrl_in_en      (ctrl_in_en),
      .ctrl_enc_en     (ctrl_enc_en),
      .ctrl_flush_start(ctrl_flush_start),
      .flush_active    (flush_active),
      .screen_thr      (regs_screen_thr),
      .watchdog        (regs_watchdog),
      .comb_timeout    (regs_comb_timeout),
      .slot_base       (regs_slot_base),
      .ring_base       (regs_ring_base),
      .ext_base        (regs_ext_base),
      .ring_log2       (regs_ring_log2),
      .cons_idx        (regs_cons_idx),
      .prod_idx        (dma_prod_idx),
      .dma_halted      (dma_halted),
      .dma_err_seq     (dma_err_seq),
      .input_idle      (input_idle),
      .prof_table      (prof_table),
      .prof_state      (prof_state),
      .prof_gen        (prof_gen),
      .stat_events     (stat_events),
      .irq_events      (irq_events),
      .irq             (irq)
  );

  // encoder
  cbt_encoder u_encoder (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .enc_en             (ctrl_enc_en),
      .s_axis_enc_tvalid  (s_axis_enc_tvalid),
      .s_axis_enc_tready  (s_axis_enc_tready),
      .s_axis_enc_tdata   (s_axis_enc_tdata),
      .s_axis_enc_tuser   (s_axis_enc_tuser),
      .s_axis_enc_tlast   (s_axis_enc_tlast),
      .m_axis_enc_tvalid  (m_axis_enc_tvalid),
      .m_axis_enc_tready  (m_axis_enc_tready),
      .m_axis_enc_tdata   (m_axis_enc_tdata),
      .m_axis_enc_tlast   (m_axis_enc_tlast),
      .prof_table         (prof_table),
      .prof_state         (prof_state),
      .prof_gen           (prof_gen),
      .enc_length_error   (enc_length_error),
      .enc_invalid_profile(enc_invalid_profile)
  );

  // ingest and deinterleaver
  cbt_ingest #(
      .SUBBANKS(SUBBANKS)
  ) u_ingest (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .s_axis_soft_tvalid         (s_axis_soft_tvalid),
      .s_axis_soft_tready         (s_axis_soft_tready),
      .s_axis_soft_tdata          (s_axis_soft_tdata),
      .s_axis_soft_tuser          (s_axis_soft_tuser),
      .s_axis_soft_tlast          (s_axis_soft_tlast),
      .in_en                      (ctrl_in_en),
      .flush_hold                 (flush_hold),
      .prof_table                 (prof_table),
      .prof_state                 (prof_state),
      .ingest_buffer_write_valid  (ingest_buffer_write_valid),
      .ingest_buffer_write_bank   (ingest_buffer_write_bank),
      .ingest_buffer_write_address(ingest_buffer_write_address),
      .ingest_buffer_write_data   (ingest_buffer_write_data),
      .ingest_buffer_close_valid  (ingest_buffer_close_valid),
      .buffer_ingest_close_ready  (buffer_ingest_close_ready),
      .ingest_buffer_close_desc   (ingest_buffer_close_desc),
      .ingest_buffer_close_bank   (ingest_buffer_close_bank),
      .ingest_buffer_close_small  (ingest_buffer_close_small),
      .ingest_buffer_close_subbank (ingest_buffer_close_subbank),
      .ingest_buffer_close_row    (ingest_buffer_close_row),
      .ingest_buffer_close_column (ingest_buffer_close_column),
      .buffer_ingest_bank_free    (buffer_ingest_bank_free),
      .buffer_ingest_subbank_free (buffer_ingest_subbank_free),
      .input_idle                 (input_idle),
      .frame_accepted             (ingest_frame_accepted),
      .frame_invalid_profile      (ingest_frame_invalid_profile),
      .frame_short                (ingest_frame_short),
      .frame_long                 (ingest_frame_long),
      .beat_dropped               (ingest_beat_dropped),
      .drop_event                 (ingest_drop_event)
  );

  cbt_deinterleave #(
      .SUBBANKS(SUBBANKS)
  ) u_deinterleave (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .ingest_buffer_write_valid  (ingest_buffer_write_valid),
      .ingest_buffer_write_bank   (ingest_buffer_write_bank),
      .ingest_buffer_write_address(ingest_buffer_write_address),
      .ingest_buffer_write_data   (ingest_buffer_write_data),
      .ingest_buffer_close_valid  (ingest_buffer_close_valid),
      .buffer_ingest_close_ready  (buffer_ingest_close_ready),
      .ingest_buffer_close_desc   (ingest_buffer_close_desc),
      .ingest_buffer_close_bank   (ingest_buffer_close_bank),
      .ingest_buffer_close_small  (ingest_buffer_close_small),
      .ingest_buffer_close_subbank (ingest_buffer_close_subbank),
      .ingest_buffer_close_row    (ingest_buffer_close_row),
      .ingest_buffer_close_column (ingest_buffer_close_column),
      .buffer_ingest_bank_free    (buffer_ingest_bank_free),
      .buffer_ingest_subbank_free (buffer_ingest_subbank_free),
      .buffer_combine_desc_valid  (buffer_combine_desc_valid),
      .combine_buffer_desc_ready  (combine_buffer_desc_ready),
      .buffer_combine_desc        (buffer_combine_desc),
      .buffer_combine_valid       (buffer_combine_valid),
      .combine_buffer_ready       (combine_buffer_ready),
      .buffer_combine_llr         (buffer_combine_llr),
      .buffer_combine_poison      (buffer_combine_poison),
      .buffer_combine_first       (buffer_combine_first),
      .buffer_combine_last        (buffer_combine_last),
      .buffer_combine_frame_last  (buffer_combine_frame_last),
      .buffer_combine_cw_index    (buffer_combine_cw_index),
      .buffer_combine_incomplete  (buffer_combine_incomplete),
      .buffer_idle                (buffer_idle),
      .parity_error               (buffer_parity_error)
  );

  // combining unit
  cbt_combine u_combine (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .buffer_combine_desc_valid(buffer_combine_desc_valid),
      .combine_buffer_desc_ready(combine_buffer_desc_ready),
      .buffer_combine_desc      (buffer_combine_desc),
      .buffer_combine_valid     (buffer_combine_valid),
      .combine_buffer_ready     (combine_buffer_ready),
      .buffer_combine_llr       (buffer_combine_llr),
      .buffer_combine_poison    (buffer_combine_poison),
      .buffer_combine_first     (buffer_combine_first),
      .buffer_combine_last      (buffer_combine_last),
      .buffer_combine_frame_last(buffer_combine_frame_last),
      .buffer_combine_cw_index  (buffer_combine_cw_index),
      .buffer_combine_incomplete(buffer_combine_incomplete),
      .comb_entry_valid         (comb_entry_valid),
      .comb_entry_ready         (comb_entry_ready),
      .comb_entry_llr           (comb_entry_llr),
      .comb_entry_first         (comb_entry_first),
      .comb_entry_last          (comb_entry_last),
      .comb_entry_poison        (comb_entry_poison),
      .comb_entry_hdr           (comb_entry_hdr),
      .comb_timeout             (regs_comb_timeout),
      .flush_drain              (flush_drain),
      .combine_idle             (combine_idle),
      .copy_late                (combine_copy_late),
      .copy_duplicate           (combine_copy_duplicate),
      .copy_profile_mismatch    (combine_copy_profile_mismatch),
      .slot_evicted             (combine_slot_evicted),
      .slot_timeout             (combine_slot_timeout),
      .drop_event               (combine_drop_event),
      .parity_errors            (combine_parity_errors)
  );

  // word entry
  cbt_word_entry u_word_entry (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .comb_entry_valid          (comb_entry_valid),
      .comb_entry_ready          (comb_entry_ready),
      .comb_entry_llr            (comb_entry_llr),
      .comb_entry_first          (comb_entry_first),
      .comb_entry_last           (comb_entry_last),
      .comb_entry_poison         (comb_entry_poison),
      .comb_entry_hdr            (comb_entry_hdr),
      .rob_entry_alloc_ready     (entry_alloc_ready),
      .entry_rob_alloc_valid     (entry_rob_alloc_valid),
      .rob_entry_seq             (rob_entry_seq),
      .rob_entry_idx             (rob_entry_idx),
      .entry_rob_tag             (entry_rob_tag),
      .entry_rob_cw_index        (entry_rob_cw_index),
      .entry_rob_profile         (entry_rob_profile),
      .entry_rob_k               (entry_rob_k),
      .entry_rob_flags           (entry_rob_flags),
      .entry_rob_copies          (entry_rob_copies),
      .ret_entry_slot_valid      (ret_entry_slot_valid),
      .ret_entry_slot            (ret_entry_slot),
      .entry_ret_alloc           (entry_ret_alloc),
      .entry_ret_wr_en           (entry_ret_wr_en),
      .entry_ret_wr_slot         (entry_ret_wr_slot),
      .entry_ret_wr_addr         (entry_ret_wr_addr),
      .entry_ret_wr_data         (entry_ret_wr_data),
      .correct_entry_credit_valid(correct_entry_credit_valid),
      .correct_entry_credit_slot (correct_entry_credit_slot),
      .correct_entry_ring_valid  (correct_entry_ring_valid),
      .correct_entry_ring_count  (correct_entry_ring_count),
      .entry_hbuf_wr_en          (entry_hbuf_wr_en),
      .entry_hbuf_wr_ring        (entry_hbuf_wr_ring),
      .entry_hbuf_wr_slot        (entry_hbuf_wr_slot),
      .entry_hbuf_wr_addr        (entry_hbuf_wr_addr),
      .entry_hbuf_wr_data        (entry_hbuf_wr_data),
      .entry_syn_valid           (entry_syn_valid),
      .entry_syn_ready           (entry_syn_ready),
      .entry_syn_sym             (entry_syn_sym),
      .entry_syn_erased          (entry_syn_erased),
      .entry_syn_first           (entry_syn_first),
      .entry_syn_last            (entry_syn_last),
      .entry_syn_poison          (entry_syn_poison),
      .entry_syn_ctx             (entry_syn_ctx),
      .word_entered              (entry_word_entered),
      .erased_symbol             (entry_erased_symbol),
      .word_erased               (entry_word_erased),
      .word_erase_limit          (entry_word_erase_limit)
  );

  // retention store
  cbt_retention #(
      .NUM_RD(RET_READERS)
  ) u_retention (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ret_entry_slot_valid      (ret_entry_slot_valid),
      .ret_entry_slot            (ret_entry_slot),
      .entry_ret_alloc           (entry_ret_alloc),
      .final_ret_free_valid      (final_ret_free_valid),
      .final_ret_free_slot       (final_ret_free_slot),
      .soft_ret_free_valid       (sched_ret_free_valid),
      .soft_ret_free_slot        (sched_ret_free_slot),
      .entry_ret_wr_en           (entry_ret_wr_en),
      .entry_ret_wr_slot         (entry_ret_wr_slot),
      .entry_ret_wr_addr         (entry_ret_wr_addr),
      .entry_ret_wr_data         (entry_ret_wr_data),
      .reader_ret_rd_en          (reader_ret_rd_en),
      .reader_ret_rd_slot        (reader_ret_rd_slot),
      .reader_ret_rd_addr        (reader_ret_rd_addr),
      .ret_reader_rd_valid       (ret_reader_rd_valid),
      .ret_reader_rd_data        (ret_reader_rd_data),
      .ret_reader_rd_parity_error(ret_reader_rd_parity_error)
  );

  // syndromes and key equation
  cbt_syndrome u_syndrome (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .entry_syn_valid  (entry_syn_valid),
      .entry_syn_ready  (entry_syn_ready),
      .entry_syn_sym    (entry_syn_sym),
      .entry_syn_erased (entry_syn_erased),
      .entry_syn_first  (entry_syn_first),
      .entry_syn_last   (entry_syn_last),
      .entry_syn_poison (entry_syn_poison),
      .entry_syn_ctx    (entry_syn_ctx),
      .syn_kes_valid    (syn_kes_valid),
      .syn_kes_ready    (syn_kes_ready),
      .syn_kes_syndromes(syn_kes_syndromes),
      .syn_kes_erasures (syn_kes_erasures),
      .syn_kes_ctx      (syn_kes_ctx)
  );

  cbt_kes #(
      .TAKE_AT_HANDOVER(1'b1)
  ) u_kes (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .syn_kes_valid      (syn_kes_valid),
      .syn_kes_ready      (syn_kes_ready),
      .syn_kes_syndromes  (syn_kes_syndromes),
      .syn_kes_erasures   (syn_kes_erasures),
      .syn_kes_ctx        (syn_kes_ctx),
      .kes_chien_valid    (kes_chien_valid),
      .kes_chien_ready    (kes_chien_ready),
      .kes_chien_locator  (kes_chien_locator),
      .kes_chien_evaluator(kes_chien_evaluator),
      .kes_chien_length   (kes_chien_length),
      .kes_chien_erasures (kes_chien_erasures),
      .kes_chien_syndromes(kes_chien_syndromes),
      .kes_chien_ctx      (kes_chien_ctx)
  );

  // root search and correction
  cbt_chien #(
      .BANKS  (ROOT_BANKS),
      .HEADERS(CHIEN_HEADERS),
      .GUARD  (1'b1)
  ) u_chien (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .kes_chien_valid        (kes_chien_valid),
      .kes_chien_ready        (kes_chien_ready),
      .kes_chien_locator      (kes_chien_locator),
      .kes_chien_evaluator    (kes_chien_evaluator),
      .kes_chien_length       (kes_chien_length),
      .kes_chien_erasures     (kes_chien_erasures),
      .kes_chien_syndromes    (kes_chien_syndromes),
      .kes_chien_ctx          (kes_chien_ctx),
      .chien_correct_valid    (chien_correct_valid),
      .chien_correct_ready    (chien_correct_ready),
      .chien_correct_bank     (chien_correct_bank),
      .chien_correct_accepted (chien_correct_accepted),
      .chien_correct_count    (chien_correct_count),
      .chien_correct_erasures (chien_correct_erasures),
      .chien_correct_syndromes(chien_correct_syndromes),
      .chien_correct_ctx      (chien_correct_ctx),
      .chien_correct_clear    (chien_correct_clear),
      .chien_correct_root_valid(chien_correct_root_valid),
      .chien_correct_root_bank(chien_correct_root_bank),
      .chien_correct_root_slot(chien_correct_root_slot),
      .chien_correct_root_index(chien_correct_root_index),
      .chien_correct_value_valid(chien_correct_value_valid),
      .chien_correct_value_bank(chien_correct_value_bank),
      .chien_correct_value_slot(chien_correct_value_slot),
      .chien_correct_value    (chien_correct_value),
      .correct_chien_release_valid(correct_chien_release_valid),
      .correct_chien_release_bank(correct_chien_release_bank),
      .parity_error           (chien_parity_error)
  );

  cbt_correct u_correct (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .chien_correct_valid        (chien_correct_valid),
      .chien_correct_ready        (chien_correct_ready),
      .chien_correct_bank         (chien_correct_bank),
      .chien_correct_accepted     (chien_correct_accepted),
      .chien_correct_count        (chien_correct_count),
      .chien_correct_erasures     (chien_correct_erasures),
      .chien_correct_syndromes    (chien_correct_syndromes),
      .chien_correct_ctx          (chien_correct_ctx),
      .chien_correct_clear        (chien_correct_clear),
      .chien_correct_root_valid   (chien_correct_root_valid),
      .chien_correct_root_bank    (chien_correct_root_bank),
      .chien_correct_root_slot    (chien_correct_root_slot),
      .chien_correct_root_index   (chien_correct_root_index),
      .chien_correct_value_valid  (chien_correct_value_valid),
      .chien_correct_value_bank   (chien_correct_value_bank),
      .chien_correct_value_slot   (chien_correct_value_slot),
      .chien_correct_value        (chien_correct_value),
      .correct_chien_release_valid(correct_chien_release_valid),
      .correct_chien_release_bank (correct_chien_release_bank),
      .entry_hbuf_wr_en           (entry_hbuf_wr_en),
      .entry_hbuf_wr_ring         (entry_hbuf_wr_ring),
      .entry_hbuf_wr_slot         (entry_hbuf_wr_slot),
      .entry_hbuf_wr_addr         (entry_hbuf_wr_addr),
      .entry_hbuf_wr_data         (entry_hbuf_wr_data),
      .correct_ret_rd_en          (correct_ret_rd_en),
      .correct_ret_rd_slot        (correct_ret_rd_slot),
      .correct_ret_rd_addr        (correct_ret_rd_addr),
      .ret_correct_rd_valid       (ret_reader_rd_valid[0]),
      .ret_correct_rd_data        (ret_reader_rd_data[0]),
      .ret_correct_rd_parity_error(ret_reader_rd_parity_error[0]),
      .screen_thr                 (regs_screen_thr),
      .correct_dma_valid          (correct_dma_valid),
      .correct_dma_ready          (correct_dma_ready),
      .correct_dma_byte           (correct_dma_byte),
      .correct_dma_last           (correct_dma_last),
      .correct_dma_seq            (correct_dma_seq),
      .correct_dma_rob_idx        (correct_dma_rob_idx),
      .correct_ext_valid          (correct_ext_valid),
      .correct_ext_ready          (correct_ext_ready),
      .correct_ext_data           (correct_ext_data),
      .correct_ext_last           (correct_ext_last),
      .correct_ext_seq            (correct_ext_seq),
      .correct_ext_rob_idx        (correct_ext_rob_idx),
      .correct_rob_valid          (correct_rob_valid),
      .correct_rob_result         (correct_rob_result),
      .correct_esc_valid          (correct_esc_valid),
      .correct_esc_ready          (correct_esc_ready),
      .correct_esc_req            (correct_esc_req),
      .correct_entry_credit_valid (correct_entry_credit_valid),
      .correct_entry_credit_slot  (correct_entry_credit_slot),
      .correct_entry_ring_valid   (correct_entry_ring_valid),
      .correct_entry_ring_count   (correct_entry_ring_count),
      .parity_error               (correct_parity_error),
      .word_escalated             (correct_word_escalated),
      .word_screened              (correct_word_screened)
  );

  assign reader_ret_rd_en[0] = correct_ret_rd_en;
  assign reader_ret_rd_slot[0] = correct_ret_rd_slot;
  assign reader_ret_rd_addr[0] = correct_ret_rd_addr;

  assign final_ret_free_valid = correct_rob_valid;
  assign final_ret_free_slot = correct_rob_result.ret_slot;

  // escalation scheduler
  cbt_esc_sched #(
      .ENGINES(SOFT_ENGINES)
  ) u_esc_sched (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .watchdog                (regs_watchdog),
      .correct_esc_valid       (correct_esc_valid),
      .correct_esc_ready       (correct_esc_ready),
      .correct_esc_req         (correct_esc_req),
      .sched_engine_start_valid(sched_engine_start_valid),
      .sched_engine_start_ready(sched_engine_start_ready),
      .sched_engine_start_req  (sched_engine_start_req),
      .sched_engine_abort      (sched_engine_abort),
      .engine_sched_pass_start (engine_sched_pass_start),
      .engine_sched_dma_fire   (engine_release_fire),
      .engine_sched_dma_last   (engine_release_last),
      .engine_sched_done_valid (engine_sched_done_valid),
      .engine_sched_done_ready (engine_sched_done_ready),
      .engine_sched_done_result(engine_sched_done_result),
      .engine_sched_ask_valid  (engine_sched_ask_valid),
      .engine_sched_ask_result (engine_sched_ask_result),
      .engine_sched_word_req   (engine_sched_word_req),
      .sched_engine_ask_done   (sched_engine_ask_done),
      .sched_engine_ask_taken  (sched_engine_ask_taken),
      .sched_tp_start_valid    (sched_tp_start_valid),
      .tp_sched_start_ready    (tp_sched_start_ready),
      .sched_tp_start_req      (sched_tp_start_req),
      .tp_sched_done_valid     (tp_sched_done_valid),
      .tp_sched_done_ready     (tp_sched_done_ready),
      .tp_sched_done_result    (tp_sched_done_result),
      .soft_rob_valid          (soft_rob_valid),
      .soft_rob_result         (soft_rob_result),
      .sched_ret_free_valid    (sched_ret_free_valid),
      .sched_ret_free_slot     (sched_ret_free_slot),
      .flush_abort             (flush_abort),
      .word_escalated          (sched_word_escalated),
      .word_timeout            (sched_word_timeout),
      .tp_taken                (sched_tp_taken),
      .tp_turned_away          (sched_tp_turned_away)
  );

  // soft engines, on retention reader and output source 1 + engine
  for (genvar engine = 0; engine < SOFT_ENGINES; engine++) begin : g_engine
    cbt_soft_engine u_engine (
        .clk                       (clk),
        .rst_n                     (rst_sync_n),
        .sched_engine_start_valid  (sched_engine_start_valid[engine]),
        .sched_engine_start_ready  (sched_engine_start_ready[engine]),
        .sched_engine_start_req    (sched_engine_start_req[engine]),
        .sched_engine_abort        (sched_engine_abort[engine]),
        .engine_sched_pass_start   (engine_sched_pass_start[engine]),
        .engine_ret_rd_en          (reader_ret_rd_en[1+engine]),
        .engine_ret_rd_slot        (reader_ret_rd_slot[1+engine]),
        .engine_ret_rd_addr        (reader_ret_rd_addr[1+engine]),
        .ret_engine_rd_valid       (ret_reader_rd_valid[1+engine]),
        .ret_engine_rd_data        (ret_reader_rd_data[1+engine]),
        .ret_engine_rd_parity_error(ret_reader_rd_parity_error[1+engine]),
        .engine_dma_valid          (engine_dma_valid[engine]),
        .engine_dma_ready          (engine_dma_ready[engine]),
        .engine_dma_byte           (src_dma_byte[1+engine]),
        .engine_dma_last           (src_dma_last[1+engine]),
        .engine_dma_seq            (src_dma_seq[1+engine]),
        .engine_dma_rob_idx        (src_dma_rob_idx[1+engine]),
        .engine_ext_valid          (engine_ext_valid[engine]),
        .engine_ext_ready          (engine_ext_ready[engine]),
        .engine_ext_data           (src_ext_data[1+engine]),
        .engine_ext_last           (src_ext_last[1+engine]),
        .engine_ext_seq            (src_ext_seq[1+engine]),
        .engine_ext_rob_idx        (src_ext_rob_idx[1+engine]),
        .engine_sched_release_fire (engine_release_fire[engine]),
        .engine_sched_release_last (engine_release_last[engine]),
        .engine_sched_done_valid   (engine_sched_done_valid[engine]),
        .engine_sched_done_ready   (engine_sched_done_ready[engine]),
        .engine_sched_done_result  (engine_sched_done_result[engine]),
        .engine_sched_ask_valid    (engine_sched_ask_valid[engine]),
        .engine_sched_ask_result   (engine_sched_ask_result[engine]),
        .engine_sched_word_req     (engine_sched_word_req[engine]),
        .sched_engine_ask_done     (sched_engine_ask_done[engine]),
        .sched_engine_ask_taken    (sched_engine_ask_taken[engine]),
        .parity_errors             (engine_parity_errors[engine])
    );
  end

  // An aborted engine's byte or extrinsic symbol is never taken, so an abort
  // leaves no partial word in the output DMA
  assign src_dma_valid[SOFT_ENGINES:1] = engine_dma_valid & ~sched_engine_abort;
  assign engine_dma_ready = src_dma_ready[SOFT_ENGINES:1] & ~sched_engine_abort;
  assign src_ext_valid[SOFT_ENGINES:1] = engine_ext_valid & ~sched_engine_abort;
  assign engine_ext_ready = src_ext_ready[SOFT_ENGINES:1] & ~sched_engine_abort;

  // test-pattern fallback, on retention reader and output source 3
  cbt_tp u_tp (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .flush_abort           (flush_abort),
      .screen_thr            (regs_screen_thr),
      .sched_tp_start_valid  (sched_tp_start_valid),
      .tp_sched_start_ready  (tp_sched_start_ready),
      .sched_tp_start_req    (sched_tp_start_req),
      .tp_ret_rd_en          (reader_ret_rd_en[TP_PORT]),
      .tp_ret_rd_slot        (reader_ret_rd_slot[TP_PORT]),
      .tp_ret_rd_addr        (reader_ret_rd_addr[TP_PORT]),
      .ret_tp_rd_valid       (ret_reader_rd_valid[TP_PORT]),
      .ret_tp_rd_data        (ret_reader_rd_data[TP_PORT]),
      .ret_tp_rd_parity_error(ret_reader_rd_parity_error[TP_PORT]),
      .tp_dma_valid          (src_dma_valid[TP_PORT]),
      .tp_dma_ready          (src_dma_ready[TP_PORT]),
      .tp_dma_byte           (src_dma_byte[TP_PORT]),
      .tp_dma_last           (src_dma_last[TP_PORT]),
      .tp_dma_seq            (src_dma_seq[TP_PORT]),
      .tp_dma_rob_idx        (src_dma_rob_idx[TP_PORT]),
      .tp_ext_valid          (src_ext_valid[TP_PORT]),
      .tp_ext_ready          (src_ext_ready[TP_PORT]),
      .tp_ext_data           (src_ext_data[TP_PORT]),
      .tp_ext_last           (src_ext_last[TP_PORT]),
      .tp_ext_seq            (src_ext_seq[TP_PORT]),
      .tp_ext_rob_idx        (src_ext_rob_idx[TP_PORT]),
      .tp_sched_done_valid   (tp_sched_done_valid),
      .tp_sched_done_ready   (tp_sched_done_ready),
      .tp_sched_done_result  (tp_sched_done_result),
      .word_ok               (tp_word_ok),
      .word_screened         (tp_word_screened),
      .word_failed           (tp_word_failed),
      .parity_errors         (tp_parity_errors)
  );

  // output source 0, the correction stream
  assign src_dma_valid[0] = correct_dma_valid;
  assign correct_dma_ready = src_dma_ready[0];
  assign src_dma_byte[0] = correct_dma_byte;
  assign src_dma_last[0] = correct_dma_last;
  assign src_dma_seq[0] = correct_dma_seq;
  assign src_dma_rob_idx[0] = correct_dma_rob_idx;
  assign src_ext_valid[0] = correct_ext_valid;
  assign correct_ext_ready = src_ext_ready[0];
  assign src_ext_data[0] = correct_ext_data;
  assign src_ext_last[0] = correct_ext_last;
  assign src_ext_seq[0] = correct_ext_seq;
  assign src_ext_rob_idx[0] = correct_ext_rob_idx;

  // A word enters only inside the consumer window
  assign entry_alloc_ready = rob_entry_alloc_ready && dma_entry_window_open;

  // reorder buffer and output DMA
  cbt_rob #(
      .NUM_SRC(DMA_SOURCES)
  ) u_rob (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .rob_entry_alloc_ready (rob_entry_alloc_ready),
      .entry_rob_alloc_valid (entry_rob_alloc_valid),
      .rob_entry_seq         (rob_entry_seq),
      .rob_entry_idx         (rob_entry_idx),
      .entry_rob_tag         (entry_rob_tag),
      .entry_rob_cw_index    (entry_rob_cw_index),
      .entry_rob_profile     (entry_rob_profile),
      .entry_rob_k           (entry_rob_k),
      .entry_rob_flags       (entry_rob_flags),
      .entry_rob_copies      (entry_rob_copies),
      .entry_rob_ext_en      (comb_entry_hdr.prof.user.ext_en),
      .flush_mark            (flush_mark),
      .flush_active          (flush_abort),
      .hard_rob_valid        (correct_rob_valid),
      .hard_rob_result       (correct_rob_result),
      .soft_rob_valid        (soft_rob_valid),
      .soft_rob_result       (soft_rob_result),
      .word_ok               (rob_word_ok),
      .word_failed           (rob_word_failed),
      .word_aborted          (rob_word_aborted),
      .word_poisoned         (rob_word_poisoned),
      .irq_record            (rob_irq_record),
      .irq_failed            (rob_irq_failed),
      .dma_rob_enq_valid     (dma_rob_enq_valid),
      .dma_rob_enq_idx       (dma_rob_enq_idx),
      .dma_rob_ext_enq_valid (dma_rob_ext_enq_valid),
      .dma_rob_ext_enq_idx   (dma_rob_ext_enq_idx),
      .dma_rob_resp_valid    (dma_rob_resp_valid),
      .dma_rob_resp_idx      (dma_rob_resp_idx),
      .dma_rob_resp_bus_error(dma_rob_resp_bus_error),
      .dma_rob_resp_poisoned (dma_rob_resp_poisoned),
      .rob_dma_rec_valid     (rob_dma_rec_valid),
      .dma_rob_rec_ready     (dma_rob_rec_ready),
      .rob_dma_rec           (rob_dma_rec),
      .dma_rob_rec_done      (dma_rob_rec_done),
      .dma_rob_rewind        (dma_rob_rewind)
  );

  cbt_out_dma #(
      .NUM_SRC(DMA_SOURCES)
  ) u_out_dma (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .src_dma_valid         (src_dma_valid),
      .src_dma_ready         (src_dma_ready),
      .src_dma_byte          (src_dma_byte),
      .src_dma_last          (src_dma_last),
      .src_dma_seq           (src_dma_seq),
      .src_dma_rob_idx       (src_dma_rob_idx),
      .src_ext_valid         (src_ext_valid),
      .src_ext_ready         (src_ext_ready),
      .src_ext_data          (src_ext_data),
      .src_ext_last          (src_ext_last),
      .src_ext_seq           (src_ext_seq),
      .src_ext_rob_idx       (src_ext_rob_idx),
      .slot_base             (regs_slot_base),
      .ring_base             (regs_ring_base),
      .ext_base              (regs_ext_base),
      .ring_log2             (regs_ring_log2),
      .cons_idx              (regs_cons_idx),
      .prod_idx              (dma_prod_idx),
      .dma_halted            (dma_halted),
      .dma_err_seq           (dma_err_seq),
      .irq_dma_error         (dma_irq_error),
      .parity_error          (dma_parity_error),
      .flush_restart         (flush_restart),
      .entry_seq             (rob_entry_seq),
      .entry_alloc           (entry_rob_alloc_valid),
      .entry_window_open     (dma_entry_window_open),
      .dma_rob_enq_valid     (dma_rob_enq_valid),
      .dma_rob_enq_idx       (dma_rob_enq_idx),
      .dma_rob_ext_enq_valid (dma_rob_ext_enq_valid),
      .dma_rob_ext_enq_idx   (dma_rob_ext_enq_idx),
      .dma_rob_resp_valid    (dma_rob_resp_valid),
      .dma_rob_resp_idx      (dma_rob_resp_idx),
      .dma_rob_resp_bus_error(dma_rob_resp_bus_error),
      .dma_rob_resp_poisoned (dma_rob_resp_poisoned),
      .rob_dma_rec_valid     (rob_dma_rec_valid),
      .dma_rob_rec_ready     (dma_rob_rec_ready),
      .rob_dma_rec           (rob_dma_rec),
      .dma_rob_rec_done      (dma_rob_rec_done),
      .dma_rob_rewind        (dma_rob_rewind),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready)
  );

  // flush sequencer
  cbt_flush u_flush (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ctrl_flush_start(ctrl_flush_start),
      .flush_active    (flush_active),
      .flush_done      (flush_done),
      .input_idle      (input_idle),
      .buffer_idle     (buffer_idle),
      .combine_idle    (combine_idle),
      .rob_next_seq    (rob_entry_seq),
      .dma_prod_idx    (dma_prod_idx),
      .dma_halted      (dma_halted),
      .flush_hold      (flush_hold),
      .flush_drain     (flush_drain),
      .flush_abort     (flush_abort),
      .flush_mark      (flush_mark),
      .flush_restart   (flush_restart)
  );

  // statistics events
  always_comb begin
    stat_events = '0;
    stat_events.frame_accepted = ingest_frame_accepted;
    stat_events.frame_invalid_profile = ingest_frame_invalid_profile;
    stat_events.frame_short = ingest_frame_short;
    stat_events.frame_long = ingest_frame_long;
    stat_events.beat_dropped = ingest_beat_dropped;
    stat_events.copy_late = combine_copy_late;
    stat_events.copy_duplicate = combine_copy_duplicate;
    stat_events.copy_profile_mismatch = combine_copy_profile_mismatch;
    stat_events.slot_evicted = combine_slot_evicted;
    stat_events.slot_timeout = combine_slot_timeout;
    stat_events.word_entered = entry_word_entered;
    stat_events.word_ok = rob_word_ok;
    stat_events.word_failed = rob_word_failed;
    stat_events.word_aborted = rob_word_aborted;
    stat_events.flush_dropped_word = rob_word_aborted;
    stat_events.word_escalated = sched_word_escalated;
    stat_events.word_screened = correct_word_screened;
    stat_events.tp_taken = sched_tp_taken;
    stat_events.tp_ok = tp_word_ok;
    stat_events.tp_screened = tp_word_screened;
    stat_events.tp_failed = tp_word_failed;
    stat_events.tp_turned_away = sched_tp_turned_away;
    // The sum stays below 64: 21 for each engine, at most 7 on the fallback's
    // port, 2 for the combining store and one each for the rest
    stat_events.parity_errors = PARITY_COUNT_W'(buffer_parity_error)
        + PARITY_COUNT_W'(combine_parity_errors) + PARITY_COUNT_W'(correct_parity_error)
        + PARITY_COUNT_W'(chien_parity_error)
        + PARITY_COUNT_W'(dma_parity_error) + PARITY_COUNT_W'(tp_parity_errors);
    for (int engine = 0; engine < SOFT_ENGINES; engine++) begin
      stat_events.parity_errors = stat_events.parity_errors
          + PARITY_COUNT_W'(engine_parity_errors[engine]);
    end
    stat_events.word_poisoned = rob_word_poisoned;
    stat_events.enc_length_error = enc_length_error;
    stat_events.enc_invalid_profile = enc_invalid_profile;
    stat_events.erased_symbol = entry_erased_symbol;
    stat_events.word_erased = entry_word_erased;
    stat_events.word_erase_limit = entry_word_erase_limit;
  end

  // interrupt events
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_RECORD] = rob_irq_record;
    irq_events[IRQ_FAILED] = rob_irq_failed;
    irq_events[IRQ_DROP] = ingest_drop_event || combine_drop_event || enc_invalid_profile;
    irq_events[IRQ_PARITY] = (stat_events.parity_errors != '0);
    irq_events[IRQ_DMA_ERROR] = dma_irq_error;
    irq_events[IRQ_FLUSH_DONE] = flush_done;
  end

endmodule
