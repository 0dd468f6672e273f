// Soft engine: one escalated word through the soft units. The front end and
// sort read the word from the retention store, the re-encoder runs once, and
// each list size then runs the assigner, the interpolation engine fed with the
// roots of v and the constraints in the spec's issue order, the factorizer and
// the selector. The release unit then checks the parity of every read of the
// release and sends the word, with its extrinsic values for a profile that asks
// for them. A word that ends without a candidate is first offered to the
// scheduler for the test-pattern fallback, and only a refused one streams its
// hard decisions. A parity error up to the end of that check restarts the word
// once by clearing the units for a cycle; an abort does the same and leaves
// the engine idle.
module cbt_soft_engine
  import cbt_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               sched_engine_start_valid,
    output logic                               sched_engine_start_ready,
    input  esc_req_t                           sched_engine_start_req,
    input  logic                               sched_engine_abort,
    output logic                               engine_sched_pass_start,
    output logic                               engine_ret_rd_en,
    output logic         [     RET_SLOT_W-1:0] engine_ret_rd_slot,
    output logic         [          POS_W-1:0] engine_ret_rd_addr,
    input  logic                               ret_engine_rd_valid,
    input  sym_llr_t                           ret_engine_rd_data,
    input  logic                               ret_engine_rd_parity_error,
    output logic                               engine_dma_valid,
    input  logic                               engine_dma_ready,
    output logic         [          SYM_W-1:0] engine_dma_byte,
    output logic                               engine_dma_last,
    output logic         [          SEQ_W-1:0] engine_dma_seq,
    output logic         [      ROB_IDX_W-1:0] engine_dma_rob_idx,
    output logic                               engine_ext_valid,
    input  logic                               engine_ext_ready,
    output ext_sym_t                           engine_ext_data,
    output logic                               engine_ext_last,
    output logic         [          SEQ_W-1:0] engine_ext_seq,
    output logic         [      ROB_IDX_W-1:0] engine_ext_rob_idx,
    output logic                               engine_sched_release_fire,
    output logic                               engine_sched_release_last,
    output logic                               engine_sched_done_valid,
    input  logic                               engine_sched_done_ready,
    output word_result_t                       engine_sched_done_result,
    output logic                               engine_sched_ask_valid,
    output word_result_t                       engine_sched_ask_result,
    output esc_req_t                           engine_sched_word_req,
    input  logic                               sched_engine_ask_done,
    input  logic                               sched_engine_ask_taken,
    output logic         [ENGINE_PARITY_W-1:0] parity_errors
);

  import cbt_soft_pkg::*;
  import cbt_interp_pkg::*;
  import cbt_soft_engine_pkg::*;

  typedef enum logic [4:0] {
    ENG_IDLE     = 5'd0,
    ENG_RESTART  = 5'd1,
    ENG_FE       = 5'd2,
    ENG_SORT     = 5'd3,
    ENG_REENC    = 5'd4,
    ENG_ASSIGN   = 5'd5,
    ENG_PLAN     = 5'd6,
    ENG_ROWS     = 5'd7,
    ENG_INTERP   = 5'd8,
    ENG_CHUNKS   = 5'd9,
    ENG_FACTOR   = 5'd10,
    ENG_REUSE    = 5'd11,
    ENG_SEL_WORD = 5'd12,
    ENG_RELEASE  = 5'd13,
    ENG_HARD     = 5'd14,
    ENG_DONE     = 5'd15,
    ENG_ASK      = 5'd16
  } engine_state_e;

  // Word state
  engine_state_e state_q;
  engine_state_e state_d;
  /* verilator lint_off UNUSEDSIGNAL */
  esc_req_t req_q;
  prof_snap_t prof;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POS_W-1:0] n;
  logic [POS_W-1:0] k;
  logic start_accept;
  logic word_busy;
  logic units_clear_q;
  logic cmd_sent_q;
  logic cmd2_sent_q;
  logic cmd_accept;
  logic cmd2_accept;
  logic sel_word_sent_q;
  logic retried_q;
  logic poisoned_q;
  logic release_poison_q;
  logic parity_event;
  engine_parity_t parity_sources;
  engine_parity_t parity_sources_q;
  logic [ENGINE_PARITY_W-1:0] parity_count;
  logic restart;
  logic poison;
  logic ask_needed;
  logic ask_refused;
  logic ask_taken;
  logic pass_start_event;
  logic pass_start_q;
  logic [LIST_W-1:0] list_q;

  // Front end and sort
  logic ctrl_fe_valid;
  logic ctrl_fe_ready;
  fe_cmd_t ctrl_fe_cmd;
  logic fe_ret_rd_en;
  logic [RET_SLOT_W-1:0] fe_ret_rd_slot;
  logic [POS_W-1:0] fe_ret_rd_addr;
  logic ret_fe_rd_valid;
  logic ret_fe_rd_parity_error;
  logic fe_sort_key_valid;
  sort_key_t fe_sort_key;
  logic fe_ctrl_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  fe_done_t fe_ctrl_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fe_parity_error;
  logic reader_rel_rd_en;
  logic [POS_W-1:0] reader_rel_rd_addr;
  rel_entry_t rel_reader_rd_data;
  logic rel_reader_rd_parity_error;
  read_owner_e rel_owner_q;
  read_owner_e rel_owner_d;

  logic ctrl_sort_valid;
  logic ctrl_sort_ready;
  sort_cmd_t ctrl_sort_cmd;
  logic sort_rel_rd_en;
  logic [POS_W-1:0] sort_rel_rd_addr;
  logic sort_ctrl_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  sort_done_t sort_ctrl_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic reader_list_rd_en;
  logic [POS_W-1:0] reader_list_rd_addr;
  list_entry_t list_reader_rd_data;
  logic list_reader_rd_parity_error;
  logic [1:0] sort_parity_errors;
  read_owner_e list_owner_q;
  read_owner_e list_owner_d;

  // Assigner and re-encoder
  logic ctrl_assign_valid;
  logic ctrl_assign_ready;
  assign_cmd_t ctrl_assign_cmd;
  logic assign_list_rd_en;
  logic [POS_W-1:0] assign_list_rd_addr;
  logic assign_rel_rd_en;
  logic [POS_W-1:0] assign_rel_rd_addr;
  logic assign_ctrl_valid;
  logic assign_ctrl_ready;
  assign_result_t assign_ctrl_result;
  logic assign_mult_valid;
  logic assign_mult_ready;
  mult_row_t assign_mult_row;
  logic [1:0] assign_parity_errors;
  assign_result_t assign_result_q;

  logic ctrl_reenc_valid;
  logic ctrl_reenc_ready;
  cbt_reencode_pkg::reenc_cmd_t ctrl_reenc_cmd;
  logic reenc_list_rd_en;
  logic [POS_W-1:0] reenc_list_rd_addr;
  logic reenc_rel_rd_en;
  logic [POS_W-1:0] reenc_rel_rd_addr;
  logic reenc_ctrl_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  cbt_reencode_pkg::reenc_done_t reenc_ctrl_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic reader_reenc_rd_en;
  logic [POS_W-1:0] reader_reenc_rd_addr;
  cbt_reencode_pkg::reenc_entry_t reenc_reader_rd_data;
  logic reenc_reader_rd_parity_error;
  logic [1:0] reenc_parity_errors;
  read_owner_e reenc_owner_q;

  // By-stream table
  logic table_reenc_rd_en;
  logic [POS_W-1:0] table_reenc_rd_addr;
  logic table_ctrl_done;
  cbt_factor_pkg::reenc_entry_t table_select_rd_data;
  logic table_parity_error;

  // Plan, rows and the feeder
  engine_plan_t plan;
  logic rows_reuse;
  logic rows_ctrl_done;
  logic [POS_W:0] rows_count;
  logic [CONS_W-1:0] rows_issued;
  logic feed_rows_rd_en;
  logic [POS_W-1:0] feed_rows_rd_addr;
  feed_row_t rows_feed_rd_data;
  logic rows_parity_error;
  logic feed_reenc_rd_en;
  logic [POS_W-1:0] feed_reenc_rd_addr;
  logic feed_interp_item_valid;
  logic feed_interp_item_ready;
  interp_item_t feed_interp_item;
  logic feed_ctrl_done;

  // Interpolation and the chunk buffer
  logic ctrl_interp_valid;
  logic ctrl_interp_ready;
  interp_cmd_t ctrl_interp_cmd;
  logic interp_ctrl_valid;
  logic interp_ctrl_ready;
  interp_result_t interp_ctrl_result;
  logic fact_interp_rd_en;
  logic [ELEMENT_W-1:0] fact_interp_rd_element;
  logic [CHUNK_W-1:0] fact_interp_rd_chunk;
  chunk_t interp_fact_rd_data;

  // Factorizer and selector
  logic ctrl_factor_valid;
  logic ctrl_factor_ready;
  cbt_factor_pkg::factor_cmd_t ctrl_factor_cmd;
  logic factor_poly_rd_en;
  cbt_factor_pkg::poly_addr_t factor_poly_rd_addr;
  cbt_factor_pkg::coeff_block_t poly_factor_rd_data;
  logic factor_select_valid;
  logic factor_select_ready;
  cbt_factor_pkg::factor_series_t factor_select_series;
  logic [cbt_factor_pkg::ROW_COUNT_W-1:0] factor_parity_errors;

  logic ctrl_select_word_valid;
  logic ctrl_select_word_ready;
  cbt_factor_pkg::select_word_t ctrl_select_word;
  logic ctrl_select_pass_valid;
  logic ctrl_select_pass_ready;
  cbt_factor_pkg::select_pass_t ctrl_select_pass;
  logic select_reenc_rd_en;
  logic [POS_W-1:0] select_reenc_rd_addr;
  logic select_llr_rd_en;
  logic [POS_W-1:0] select_llr_rd_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic select_ctrl_cand_valid;
  cbt_factor_pkg::select_cand_t select_ctrl_cand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic select_ctrl_pass_valid;
  logic select_ctrl_pass_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  cbt_factor_pkg::select_pass_result_t select_ctrl_pass_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic select_ctrl_word_valid;
  logic select_ctrl_word_ready;
  cbt_factor_pkg::select_word_result_t select_ctrl_word_result;
  cbt_factor_pkg::select_word_result_t word_result_q;
  logic [cbt_factor_pkg::SLOT_COUNT_W-1:0] select_parity_errors;
  logic pass_result_accept;

  // Release
  logic [cbt_factor_pkg::SLOTS-1:0] release_word_rd_en;
  logic [POS_W-1:0] release_word_rd_addr;
  logic [cbt_factor_pkg::SLOTS-1:0][SYM_W-1:0] word_release_rd_data;
  logic select_release_best_valid;
  logic [cbt_factor_pkg::SLOT_W-1:0] select_release_best_slot;
  logic [cbt_factor_pkg::SLOTS-1:0] select_release_member;
  logic [cbt_factor_pkg::SLOTS-1:0][cbt_factor_pkg::METRIC_W-1:0] select_release_metric;
  logic release_check;
  logic release_stream;
  logic release_check_done;
  logic release_stream_done;
  logic release_llr_rd_en;
  logic [POS_W-1:0] release_llr_rd_addr;
  logic release_dma_valid;
  logic release_dma_ready;
  logic [SYM_W-1:0] release_dma_byte;
  logic release_dma_last;
  logic release_ext_valid;
  logic release_fire;
  logic release_last;
  logic word_result_accept;

  // Retention port and the poisoned release
  read_owner_e ret_owner_q;
  read_owner_e ret_owner_d;
  logic fe_ret_read;
  logic select_ret_read;
  logic ret_select_parity;
  logic hard_read;
  logic hard_pending_q;
  logic hard_out_valid_q;
  logic [POS_W-1:0] hard_position_q;
  gf_t hard_byte_q;
  gf_t ret_hard_byte;

  assign prof = req_q.ctx.hdr.prof;
  assign n = prof.user.n;
  assign k = prof.user.k;

  // Control
  assign word_busy = state_q inside {ENG_RESTART, ENG_FE, ENG_SORT, ENG_REENC, ENG_ASSIGN,
                                     ENG_PLAN, ENG_ROWS, ENG_INTERP, ENG_CHUNKS, ENG_FACTOR,
                                     ENG_REUSE, ENG_SEL_WORD};
  assign sched_engine_start_ready = (state_q == ENG_IDLE) && !units_clear_q && !sched_engine_abort;
  assign start_accept = sched_engine_start_valid && sched_engine_start_ready;
  assign parity_sources = '{
          frontend: fe_parity_error,
          sort: sort_parity_errors,
          assigner: assign_parity_errors,
          reencoder: reenc_parity_errors,
          factorizer: factor_parity_errors,
          selector: select_parity_errors,
          selector_retention: ret_select_parity,
          table_read: table_parity_error,
          rows: rows_parity_error,
          reencoder_reader: reenc_owner_q != OWNER_NONE && reenc_reader_rd_parity_error
      };
  assign parity_event = !units_clear_q && (parity_sources != '0);
  assign restart = word_busy && parity_event && !retried_q && !sched_engine_abort;
  assign poison = word_busy && parity_event && retried_q && !sched_engine_abort;

  // Error count for the statistics. The sources are registered before the
  // adder to keep it off the paths from the RAMs, so the count is two cycles
  // after the restart sees the errors.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_sources_q <= '0;
    end else begin
      parity_sources_q <= units_clear_q ? '0 : parity_sources;
    end
  end

  always_comb begin
    parity_count = ENGINE_PARITY_W'(parity_sources_q.frontend)
        + ENGINE_PARITY_W'(parity_sources_q.sort)
        + ENGINE_PARITY_W'(parity_sources_q.assigner)
        + ENGINE_PARITY_W'(parity_sources_q.reencoder)
        + ENGINE_PARITY_W'(parity_sources_q.factorizer)
        + ENGINE_PARITY_W'(parity_sources_q.selector)
        + ENGINE_PARITY_W'(parity_sources_q.selector_retention)
        + ENGINE_PARITY_W'(parity_sources_q.table_read)
        + ENGINE_PARITY_W'(parity_sources_q.rows)
        + ENGINE_PARITY_W'(parity_sources_q.reencoder_reader);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_errors <= '0;
    end else begin
      parity_errors <= parity_count;
    end
  end

  assign pass_result_accept = select_ctrl_pass_valid && select_ctrl_pass_ready;
  assign word_result_accept = select_ctrl_word_valid && select_ctrl_word_ready;

  always_comb begin
    state_d = state_q;
    case (state_q)
      ENG_IDLE:     if (start_accept) state_d = ENG_FE;
      ENG_RESTART:  state_d = ENG_FE;
      ENG_FE:       if (fe_ctrl_valid) state_d = ENG_SORT;
      ENG_SORT:     if (sort_ctrl_valid) state_d = ENG_REENC;
      ENG_REENC:    if (reenc_ctrl_valid) state_d = ENG_ASSIGN;
      ENG_ASSIGN:   if (assign_ctrl_valid && cmd_sent_q) state_d = ENG_PLAN;
      ENG_PLAN:     state_d = ENG_ROWS;
      ENG_ROWS:     if (rows_ctrl_done) state_d = rows_reuse ? ENG_REUSE : ENG_INTERP;
      ENG_INTERP: begin
        if (cmd_sent_q && feed_ctrl_done && interp_ctrl_valid) state_d = ENG_CHUNKS;
      end
      ENG_CHUNKS:   if (interp_ctrl_ready) state_d = ENG_FACTOR;
      ENG_FACTOR, ENG_REUSE: begin
        if (pass_result_accept) begin
          state_d = select_ctrl_pass_result.release_word ? ENG_SEL_WORD : ENG_ASSIGN;
        end
      end
      ENG_SEL_WORD: if (word_result_accept) state_d = ask_needed ? ENG_ASK : ENG_RELEASE;
      ENG_ASK: begin
        if (ask_taken) state_d = ENG_IDLE;
        else if (ask_refused) state_d = ENG_RELEASE;
      end
      ENG_RELEASE:  if (release_stream_done) state_d = ENG_DONE;
      ENG_HARD: begin
        if (engine_dma_valid && engine_dma_ready && engine_dma_last) state_d = ENG_DONE;
      end
      ENG_DONE:     if (engine_sched_done_ready) state_d = ENG_IDLE;
      default:      state_d = ENG_IDLE;
    endcase
    if (restart) state_d = ENG_RESTART;
    if (poison) state_d = ENG_HARD;
    if (sched_engine_abort) state_d = ENG_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENG_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // The units are cleared in the cycle after an abort, a restart, a poison or
  // a hand-over.
  // They still run in that cycle, so their parity flags and retention reads
  // are masked there, as a unit held in reset would have given none.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      units_clear_q <= 1'b0;
    end else begin
      units_clear_q <= sched_engine_abort || restart || poison || ask_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (start_accept) begin
      req_q <= sched_engine_start_req;
    end
  end

  // One command per state, the second one only in the factor state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_sent_q  <= 1'b0;
      cmd2_sent_q <= 1'b0;
    end else if (state_d != state_q) begin
      cmd_sent_q  <= 1'b0;
      cmd2_sent_q <= 1'b0;
    end else begin
      if (cmd_accept) cmd_sent_q <= 1'b1;
      if (cmd2_accept) cmd2_sent_q <= 1'b1;
    end
  end

  always_comb begin
    cmd_accept = 1'b0;
    case (state_q)
      ENG_FE:     cmd_accept = ctrl_fe_valid && ctrl_fe_ready;
      ENG_SORT:   cmd_accept = ctrl_sort_valid && ctrl_sort_ready;
      ENG_REENC:  cmd_accept = ctrl_reenc_valid && ctrl_reenc_ready;
      ENG_ASSIGN: cmd_accept = ctrl_assign_valid && ctrl_assign_ready;
      ENG_INTERP: cmd_accept = ctrl_interp_valid && ctrl_interp_ready;
      ENG_FACTOR: cmd_accept = ctrl_factor_valid && ctrl_factor_ready;
      ENG_REUSE:  cmd_accept = ctrl_select_pass_valid && ctrl_select_pass_ready;
      default:    cmd_accept = 1'b0;
    endcase
  end
  assign cmd2_accept = (state_q == ENG_FACTOR) && ctrl_select_pass_valid && ctrl_select_pass_ready;

  // Word flags, list size and the pass start pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retried_q        <= 1'b0;
      poisoned_q       <= 1'b0;
      release_poison_q <= 1'b0;
      sel_word_sent_q  <= 1'b0;
      list_q           <= '0;
    end else begin
      if (start_accept) begin
        retried_q        <= 1'b0;
        poisoned_q       <= 1'b0;
        release_poison_q <= 1'b0;
      end
      if (restart) retried_q <= 1'b1;
      if (poison) poisoned_q <= 1'b1;
      // Bytes have gone out, so only a flip after the check lands here
      if (state_q == ENG_RELEASE && parity_event) release_poison_q <= 1'b1;
      if (start_accept || restart || poison || sched_engine_abort) begin
        sel_word_sent_q <= 1'b0;
      end else if (ctrl_select_word_valid && ctrl_select_word_ready) begin
        sel_word_sent_q <= 1'b1;
      end
      if (state_q == ENG_REENC) begin
        list_q <= LIST_W'(1);
      end else if (pass_result_accept) begin
        list_q <= list_q + 1'b1;
      end
    end
  end

  assign pass_start_event = start_accept || (state_q == ENG_RESTART)
      || (state_q == ENG_INTERP && cmd_accept && list_q != LIST_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start_q <= 1'b0;
    end else begin
      pass_start_q <= pass_start_event && !sched_engine_abort;
    end
  end

  assign engine_sched_pass_start = pass_start_q;

  // Front end
  assign ctrl_fe_valid           = (state_q == ENG_FE) && !cmd_sent_q;
  assign ctrl_fe_cmd.ret_slot    = req_q.ctx.ret_slot;
  assign ctrl_fe_cmd.n           = n;

  cbt_rel_frontend u_frontend (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_fe_valid             (ctrl_fe_valid),
      .ctrl_fe_ready             (ctrl_fe_ready),
      .ctrl_fe_cmd               (ctrl_fe_cmd),
      .fe_ret_rd_en              (fe_ret_rd_en),
      .fe_ret_rd_slot            (fe_ret_rd_slot),
      .fe_ret_rd_addr            (fe_ret_rd_addr),
      .ret_fe_rd_valid           (ret_fe_rd_valid),
      .ret_fe_rd_data            (ret_engine_rd_data),
      .ret_fe_rd_parity_error    (ret_fe_rd_parity_error),
      .fe_sort_key_valid         (fe_sort_key_valid),
      .fe_sort_key               (fe_sort_key),
      .fe_ctrl_valid             (fe_ctrl_valid),
      .fe_ctrl_ready             (state_q == ENG_FE),
      .fe_ctrl_done              (fe_ctrl_done),
      .reader_rel_rd_en          (reader_rel_rd_en),
      .reader_rel_rd_addr        (reader_rel_rd_addr),
      .rel_reader_rd_data        (rel_reader_rd_data),
      .rel_reader_rd_parity_error(rel_reader_rd_parity_error),
      .parity_error              (fe_parity_error),
      .clear                     (units_clear_q)
  );

  // Position RAM readers: sort (A), assigner (B), re-encoder (C)
  assign reader_rel_rd_en = sort_rel_rd_en || assign_rel_rd_en || reenc_rel_rd_en;
  always_comb begin
    rel_owner_d        = OWNER_NONE;
    reader_rel_rd_addr = reenc_rel_rd_addr;
    if (sort_rel_rd_en) begin
      rel_owner_d        = OWNER_A;
      reader_rel_rd_addr = sort_rel_rd_addr;
    end else if (assign_rel_rd_en) begin
      rel_owner_d        = OWNER_B;
      reader_rel_rd_addr = assign_rel_rd_addr;
    end else if (reenc_rel_rd_en) begin
      rel_owner_d = OWNER_C;
    end
  end

  // Sorted list readers: assigner (A), re-encoder (B)
  assign reader_list_rd_en   = assign_list_rd_en || reenc_list_rd_en;
  assign reader_list_rd_addr = assign_list_rd_en ? assign_list_rd_addr : reenc_list_rd_addr;
  always_comb begin
    list_owner_d = OWNER_NONE;
    if (assign_list_rd_en) begin
      list_owner_d = OWNER_A;
    end else if (reenc_list_rd_en) begin
      list_owner_d = OWNER_B;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_owner_q  <= OWNER_NONE;
      list_owner_q <= OWNER_NONE;
    end else if (units_clear_q) begin
      rel_owner_q  <= OWNER_NONE;
      list_owner_q <= OWNER_NONE;
    end else begin
      rel_owner_q  <= rel_owner_d;
      list_owner_q <= list_owner_d;
    end
  end

  // Sort
  assign ctrl_sort_valid = (state_q == ENG_SORT) && !cmd_sent_q;
  assign ctrl_sort_cmd.n = n;

  cbt_rel_sort u_sort (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fe_sort_key_valid          (fe_sort_key_valid),
      .fe_sort_key                (fe_sort_key),
      .ctrl_sort_valid            (ctrl_sort_valid),
      .ctrl_sort_ready            (ctrl_sort_ready),
      .ctrl_sort_cmd              (ctrl_sort_cmd),
      .sort_rel_rd_en             (sort_rel_rd_en),
      .sort_rel_rd_addr           (sort_rel_rd_addr),
      .rel_sort_rd_normalizer     (rel_reader_rd_data.normalizer),
      .rel_sort_rd_parity_error   (rel_reader_rd_parity_error && rel_owner_q == OWNER_A),
      .sort_ctrl_valid            (sort_ctrl_valid),
      .sort_ctrl_ready            (state_q == ENG_SORT),
      .sort_ctrl_done             (sort_ctrl_done),
      .reader_list_rd_en          (reader_list_rd_en),
      .reader_list_rd_addr        (reader_list_rd_addr),
      .list_reader_rd_data        (list_reader_rd_data),
      .list_reader_rd_parity_error(list_reader_rd_parity_error),
      .parity_errors              (sort_parity_errors),
      .clear                      (units_clear_q)
  );

  // Re-encoder
  assign ctrl_reenc_valid         = (state_q == ENG_REENC) && !cmd_sent_q;
  assign ctrl_reenc_cmd.red       = prof.red;
  assign ctrl_reenc_cmd.fcr       = prof.user.fcr;
  assign ctrl_reenc_cmd.n         = n;
  assign ctrl_reenc_cmd.k         = k;
  assign ctrl_reenc_cmd.syndromes = req_q.syndromes;

  cbt_reencode u_reencode (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctrl_reenc_valid            (ctrl_reenc_valid),
      .ctrl_reenc_ready            (ctrl_reenc_ready),
      .ctrl_reenc_cmd              (ctrl_reenc_cmd),
      .reenc_list_rd_en            (reenc_list_rd_en),
      .reenc_list_rd_addr          (reenc_list_rd_addr),
      .list_reenc_rd_position      (list_reader_rd_data.position),
      .list_reenc_rd_parity_error  (list_reader_rd_parity_error && list_owner_q == OWNER_B),
      .reenc_rel_rd_en             (reenc_rel_rd_en),
      .reenc_rel_rd_addr           (reenc_rel_rd_addr),
      .rel_reenc_rd_cand           (rel_reader_rd_data.cand),
      .rel_reenc_rd_parity_error   (rel_reader_rd_parity_error && rel_owner_q == OWNER_C),
      .reenc_ctrl_valid            (reenc_ctrl_valid),
      .reenc_ctrl_ready            (state_q == ENG_REENC),
      .reenc_ctrl_done             (reenc_ctrl_done),
      .reader_reenc_rd_en          (reader_reenc_rd_en),
      .reader_reenc_rd_addr        (reader_reenc_rd_addr),
      .reenc_reader_rd_data        (reenc_reader_rd_data),
      .reenc_reader_rd_parity_error(reenc_reader_rd_parity_error),
      .parity_errors               (reenc_parity_errors),
      .clear                       (units_clear_q)
  );

  // Result RAM readers: the by-stream table (A) and the feeder (B)
  assign reader_reenc_rd_en   = table_reenc_rd_en || feed_reenc_rd_en;
  assign reader_reenc_rd_addr = table_reenc_rd_en ? table_reenc_rd_addr : feed_reenc_rd_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reenc_owner_q <= OWNER_NONE;
    end else if (units_clear_q) begin
      reenc_owner_q <= OWNER_NONE;
    end else if (table_reenc_rd_en) begin
      reenc_owner_q <= OWNER_A;
    end else if (feed_reenc_rd_en) begin
      reenc_owner_q <= OWNER_B;
    end else begin
      reenc_owner_q <= OWNER_NONE;
    end
  end

  cbt_soft_table u_table (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctrl_table_word             (start_accept),
      .ctrl_table_start            (state_q == ENG_REENC && reenc_ctrl_valid),
      .ctrl_table_reenc            (state_q == ENG_REENC),
      .n                           (n),
      .k                           (k),
      .table_reenc_rd_en           (table_reenc_rd_en),
      .table_reenc_rd_addr         (table_reenc_rd_addr),
      .reenc_table_rd_data         (reenc_reader_rd_data),
      .table_ctrl_done             (table_ctrl_done),
      .select_table_rd_en          (select_reenc_rd_en),
      .select_table_rd_addr        (select_reenc_rd_addr),
      .table_select_rd_data        (table_select_rd_data),
      .table_select_rd_parity_error(table_parity_error),
      .clear                       (units_clear_q)
  );

  // Assigner
  assign ctrl_assign_valid         = (state_q == ENG_ASSIGN) && !cmd_sent_q;
  assign ctrl_assign_cmd.n         = n;
  assign ctrl_assign_cmd.k         = k;
  assign ctrl_assign_cmd.budget    = prof.user.budget;
  assign ctrl_assign_cmd.list_size = list_q;
  assign assign_ctrl_ready         = (state_q == ENG_ASSIGN) && cmd_sent_q;

  cbt_mult_assign u_assign (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_assign_valid          (ctrl_assign_valid),
      .ctrl_assign_ready          (ctrl_assign_ready),
      .ctrl_assign_cmd            (ctrl_assign_cmd),
      .assign_list_rd_en          (assign_list_rd_en),
      .assign_list_rd_addr        (assign_list_rd_addr),
      .list_assign_rd_data        (list_reader_rd_data),
      .list_assign_rd_parity_error(list_reader_rd_parity_error && list_owner_q == OWNER_A),
      .assign_rel_rd_en           (assign_rel_rd_en),
      .assign_rel_rd_addr         (assign_rel_rd_addr),
      .rel_assign_rd_penalty      (rel_reader_rd_data.penalty),
      .rel_assign_rd_parity_error (rel_reader_rd_parity_error && rel_owner_q == OWNER_B),
      .assign_ctrl_valid          (assign_ctrl_valid),
      .assign_ctrl_ready          (assign_ctrl_ready),
      .assign_ctrl_result         (assign_ctrl_result),
      .assign_mult_valid          (assign_mult_valid),
      .assign_mult_ready          (assign_mult_ready),
      .assign_mult_row            (assign_mult_row),
      .parity_errors              (assign_parity_errors),
      .clear                      (units_clear_q)
  );

  always_ff @(posedge clk) begin
    if (assign_ctrl_valid && assign_ctrl_ready) begin
      assign_result_q <= assign_ctrl_result;
    end
  end

  // Basis plan and rows
  cbt_soft_rows u_rows (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_rows_word           (state_q == ENG_REENC),
      .ctrl_rows_plan           (state_q == ENG_PLAN),
      .ctrl_rows_active         (state_q == ENG_ROWS),
      .ctrl_rows_pass_done      (pass_result_accept),
      .k                        (k),
      .list_size                (list_q),
      .assign_result            (assign_result_q),
      .assign_mult_valid        (assign_mult_valid),
      .assign_mult_ready        (assign_mult_ready),
      .assign_mult_row          (assign_mult_row),
      .rows_plan                (plan),
      .rows_reuse               (rows_reuse),
      .rows_ctrl_done           (rows_ctrl_done),
      .rows_count               (rows_count),
      .rows_issued              (rows_issued),
      .feed_rows_rd_en          (feed_rows_rd_en),
      .feed_rows_rd_addr        (feed_rows_rd_addr),
      .rows_feed_rd_data        (rows_feed_rd_data),
      .rows_feed_rd_parity_error(rows_parity_error),
      .clear                    (units_clear_q)
  );

  // Interpolation command and the item feeder
  assign ctrl_interp_valid = (state_q == ENG_INTERP) && !cmd_sent_q && table_ctrl_done;
  assign ctrl_interp_cmd.poly = prof.user.poly;
  assign ctrl_interp_cmd.k = k;
  assign ctrl_interp_cmd.m_r = assign_result_q.m_r;
  assign ctrl_interp_cmd.list_size = list_q;
  assign ctrl_interp_cmd.constraints = assign_result_q.constraints;
  assign ctrl_interp_cmd.instantiated = plan.instantiated;
  assign ctrl_interp_cmd.roots = plan.roots ? k : '0;
  assign ctrl_interp_cmd.issued = rows_issued;

  cbt_soft_feed u_feed (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_feed_start       (state_q == ENG_INTERP && cmd_accept),
      .ctrl_feed_active      (state_q == ENG_INTERP),
      .k                     (k),
      .m_r                   (assign_result_q.m_r),
      .plan                  (plan),
      .rows_count            (rows_count),
      .feed_rows_rd_en       (feed_rows_rd_en),
      .feed_rows_rd_addr     (feed_rows_rd_addr),
      .rows_feed_rd_data     (rows_feed_rd_data),
      .feed_reenc_rd_en      (feed_reenc_rd_en),
      .feed_reenc_rd_addr    (feed_reenc_rd_addr),
      .reenc_feed_rd_data    (reenc_reader_rd_data),
      .feed_interp_item_valid(feed_interp_item_valid),
      .feed_interp_item_ready(feed_interp_item_ready),
      .feed_interp_item      (feed_interp_item),
      .feed_ctrl_done        (feed_ctrl_done),
      .clear                 (units_clear_q)
  );

  cbt_interp u_interp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_interp_valid     (ctrl_interp_valid),
      .ctrl_interp_ready     (ctrl_interp_ready),
      .ctrl_interp_cmd       (ctrl_interp_cmd),
      .ctrl_interp_item_valid(feed_interp_item_valid),
      .ctrl_interp_item_ready(feed_interp_item_ready),
      .ctrl_interp_item      (feed_interp_item),
      .interp_ctrl_valid     (interp_ctrl_valid),
      .interp_ctrl_ready     (interp_ctrl_ready),
      .interp_ctrl_result    (interp_ctrl_result),
      .fact_interp_rd_en     (fact_interp_rd_en),
      .fact_interp_rd_element(fact_interp_rd_element),
      .fact_interp_rd_chunk  (fact_interp_rd_chunk),
      .interp_fact_rd_data   (interp_fact_rd_data),
      .clear                 (units_clear_q)
  );

  // Chosen element into the chunk buffer, read by the factorizer
  cbt_soft_chunks u_chunks (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_chunks_active    (state_q == ENG_CHUNKS),
      .instantiated          (plan.instantiated),
      .interp_ctrl_valid     (interp_ctrl_valid),
      .interp_ctrl_ready     (interp_ctrl_ready),
      .interp_ctrl_result    (interp_ctrl_result),
      .fact_interp_rd_en     (fact_interp_rd_en),
      .fact_interp_rd_element(fact_interp_rd_element),
      .fact_interp_rd_chunk  (fact_interp_rd_chunk),
      .interp_fact_rd_data   (interp_fact_rd_data),
      .factor_poly_rd_en     (factor_poly_rd_en),
      .factor_poly_rd_addr   (factor_poly_rd_addr),
      .poly_factor_rd_data   (poly_factor_rd_data),
      .clear                 (units_clear_q)
  );

  // Factorizer
  assign ctrl_factor_valid             = (state_q == ENG_FACTOR) && !cmd_sent_q;
  assign ctrl_factor_cmd.red           = prof.red;
  assign ctrl_factor_cmd.nk            = prof.nk;
  assign ctrl_factor_cmd.top_component = plan.top;

  cbt_factor u_factor (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_factor_valid   (ctrl_factor_valid),
      .ctrl_factor_ready   (ctrl_factor_ready),
      .ctrl_factor_cmd     (ctrl_factor_cmd),
      .factor_poly_rd_en   (factor_poly_rd_en),
      .factor_poly_rd_addr (factor_poly_rd_addr),
      .poly_factor_rd_data (poly_factor_rd_data),
      .factor_select_valid (factor_select_valid),
      .factor_select_ready (factor_select_ready),
      .factor_select_series(factor_select_series),
      .parity_errors       (factor_parity_errors),
      .clear               (units_clear_q)
  );

  // Selector
  assign ctrl_select_word_valid = word_busy && state_q != ENG_RESTART && !sel_word_sent_q;
  assign ctrl_select_word.code.red = prof.red;
  assign ctrl_select_word.code.n = n;
  assign ctrl_select_word.code.nk = prof.nk;
  assign ctrl_select_word.code.roots = prof.roots;
  assign ctrl_select_word.k = k;
  assign ctrl_select_word.max_list = prof.user.max_list;
  assign ctrl_select_word.stop_rule_b = prof.user.stop_rule;
  assign ctrl_select_word.erase_en = prof.user.erase_en;
  assign ctrl_select_word.erasures = req_q.erasures;
  assign ctrl_select_pass_valid = ((state_q == ENG_FACTOR) && !cmd2_sent_q)
      || ((state_q == ENG_REUSE) && !cmd_sent_q);
  assign ctrl_select_pass.list_size = list_q;
  assign ctrl_select_pass.reused = (state_q == ENG_REUSE);
  assign select_ctrl_pass_ready = (state_q == ENG_FACTOR && cmd_sent_q && cmd2_sent_q)
      || (state_q == ENG_REUSE && cmd_sent_q);
  assign select_ctrl_word_ready = (state_q == ENG_SEL_WORD) && release_check_done;

  cbt_select u_select (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_select_word_valid (ctrl_select_word_valid),
      .ctrl_select_word_ready (ctrl_select_word_ready),
      .ctrl_select_word       (ctrl_select_word),
      .ctrl_select_pass_valid (ctrl_select_pass_valid),
      .ctrl_select_pass_ready (ctrl_select_pass_ready),
      .ctrl_select_pass       (ctrl_select_pass),
      .factor_select_valid    (factor_select_valid),
      .factor_select_ready    (factor_select_ready),
      .factor_select_series   (factor_select_series),
      .select_reenc_rd_en     (select_reenc_rd_en),
      .select_reenc_rd_addr   (select_reenc_rd_addr),
      .reenc_select_rd_data   (table_select_rd_data),
      .select_llr_rd_en       (select_llr_rd_en),
      .select_llr_rd_addr     (select_llr_rd_addr),
      .llr_select_rd_data     (ret_engine_rd_data),
      .select_ctrl_cand_valid (select_ctrl_cand_valid),
      .select_ctrl_cand_ready (1'b1),
      .select_ctrl_cand       (select_ctrl_cand),
      .select_ctrl_pass_valid (select_ctrl_pass_valid),
      .select_ctrl_pass_ready (select_ctrl_pass_ready),
      .select_ctrl_pass_result(select_ctrl_pass_result),
      .select_ctrl_word_valid (select_ctrl_word_valid),
      .select_ctrl_word_ready (select_ctrl_word_ready),
      .select_ctrl_word_result(select_ctrl_word_result),
      .release_word_rd_en       (release_word_rd_en),
      .release_word_rd_addr     (release_word_rd_addr),
      .word_release_rd_data     (word_release_rd_data),
      .select_release_best_valid(select_release_best_valid),
      .select_release_best_slot (select_release_best_slot),
      .select_release_member    (select_release_member),
      .select_release_metric    (select_release_metric),
      .parity_errors          (select_parity_errors),
      .clear                  (units_clear_q)
  );

  always_ff @(posedge clk) begin
    if (word_result_accept) begin
      word_result_q <= select_ctrl_word_result;
    end
  end

  // Check from the pass result that releases the word, stream once the word
  // result is taken
  assign release_check = pass_result_accept && select_ctrl_pass_result.release_word
      && !restart && !poison && !sched_engine_abort;
  assign release_stream = ((state_q == ENG_SEL_WORD) && word_result_accept && !ask_needed ||
      ask_refused) && !restart && !poison && !sched_engine_abort;

  // Ask before a word without a candidate sends anything. A poisoned word
  // never gets here, as it streams from ENG_HARD.
  assign ask_needed = (select_ctrl_word_result.status == STATUS_FAILED) && !req_q.flags.poisoned;
  assign engine_sched_ask_valid = (state_q == ENG_ASK);
  assign ask_taken = (state_q == ENG_ASK) && sched_engine_ask_done && sched_engine_ask_taken &&
      !sched_engine_abort;
  assign ask_refused = (state_q == ENG_ASK) && sched_engine_ask_done && !sched_engine_ask_taken &&
      !sched_engine_abort;
  assign release_dma_ready = (state_q == ENG_RELEASE) && engine_dma_ready;

  cbt_soft_release u_release (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_release_check       (release_check),
      .ctrl_release_stream      (release_stream),
      .ctrl_release_ext_en      (prof.user.ext_en),
      .ctrl_release_beta        (prof.user.beta),
      .n                        (n),
      .k                        (k),
      .select_release_best_valid(select_release_best_valid),
      .select_release_best_slot (select_release_best_slot),
      .select_release_member    (select_release_member),
      .select_release_metric    (select_release_metric),
      .release_ctrl_check_done  (release_check_done),
      .release_ctrl_stream_done (release_stream_done),
      .release_word_rd_en       (release_word_rd_en),
      .release_word_rd_addr     (release_word_rd_addr),
      .word_release_rd_data     (word_release_rd_data),
      .release_llr_rd_en        (release_llr_rd_en),
      .release_llr_rd_addr      (release_llr_rd_addr),
      .llr_release_rd_data      (ret_engine_rd_data),
      .release_dma_valid        (release_dma_valid),
      .release_dma_ready        (release_dma_ready),
      .release_dma_byte         (release_dma_byte),
      .release_dma_last         (release_dma_last),
      .release_ext_valid        (release_ext_valid),
      .release_ext_ready        (engine_ext_ready && state_q == ENG_RELEASE),
      .release_ext_data         (engine_ext_data),
      .release_ext_last         (engine_ext_last),
      .release_sched_fire       (release_fire),
      .release_sched_last       (release_last),
      .clear                    (units_clear_q)
  );

  // Retention port: front end, selector, then the poisoned word's own reads
  assign fe_ret_read = fe_ret_rd_en && !units_clear_q;
  assign select_ret_read = (select_llr_rd_en || release_llr_rd_en) && !units_clear_q;
  assign hard_read = (state_q == ENG_HARD) && !hard_pending_q && !hard_out_valid_q;
  assign engine_ret_rd_en = fe_ret_read || select_ret_read || hard_read;
  assign engine_ret_rd_slot = fe_ret_read ? fe_ret_rd_slot : req_q.ctx.ret_slot;
  always_comb begin
    ret_owner_d        = OWNER_NONE;
    engine_ret_rd_addr = hard_position_q;
    if (fe_ret_read) begin
      ret_owner_d        = OWNER_A;
      engine_ret_rd_addr = fe_ret_rd_addr;
    end else if (select_ret_read) begin
      ret_owner_d        = OWNER_B;
      engine_ret_rd_addr = release_llr_rd_en ? release_llr_rd_addr : select_llr_rd_addr;
    end else if (hard_read) begin
      ret_owner_d = OWNER_C;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_owner_q <= OWNER_NONE;
    end else if (units_clear_q) begin
      ret_owner_q <= OWNER_NONE;
    end else begin
      ret_owner_q <= ret_owner_d;
    end
  end

  assign ret_fe_rd_valid = ret_engine_rd_valid && ret_owner_q == OWNER_A;
  assign ret_fe_rd_parity_error = ret_engine_rd_parity_error && ret_owner_q == OWNER_A;
  assign ret_select_parity = ret_engine_rd_valid && ret_engine_rd_parity_error
      && ret_owner_q == OWNER_B;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
      ret_hard_byte[bit_index] = ret_engine_rd_data[bit_index][LLR_W-1];
    end
  end

  // Poisoned word: the hard decisions' message bytes, one read each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_pending_q   <= 1'b0;
      hard_out_valid_q <= 1'b0;
    end else if (state_q != ENG_HARD) begin
      hard_pending_q   <= 1'b0;
      hard_out_valid_q <= 1'b0;
    end else begin
      hard_pending_q <= hard_read;
      if (hard_pending_q) begin
        hard_out_valid_q <= 1'b1;
      end else if (engine_dma_ready) begin
        hard_out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q != ENG_HARD) begin
      hard_position_q <= '0;
    end else if (hard_out_valid_q && engine_dma_ready) begin
      hard_position_q <= hard_position_q + 1'b1;
    end
    if (hard_pending_q) begin
      hard_byte_q <= ret_hard_byte;
    end
  end

  // Output bytes and the result
  always_comb begin
    if (state_q == ENG_HARD) begin
      engine_dma_valid = hard_out_valid_q;
      engine_dma_byte  = hard_byte_q;
      engine_dma_last  = hard_position_q == k - 1'b1;
    end else begin
      engine_dma_valid = (state_q == ENG_RELEASE) && release_dma_valid;
      engine_dma_byte  = release_dma_byte;
      engine_dma_last  = release_dma_last;
    end
  end

  assign engine_dma_seq     = req_q.ctx.seq;
  assign engine_dma_rob_idx = req_q.ctx.rob_idx;
  assign engine_ext_valid   = (state_q == ENG_RELEASE) && release_ext_valid;
  assign engine_ext_seq     = req_q.ctx.seq;
  assign engine_ext_rob_idx = req_q.ctx.rob_idx;

  // Release items for the scheduler's watchdog and flush
  always_comb begin
    if (state_q == ENG_HARD) begin
      engine_sched_release_fire = engine_dma_valid && engine_dma_ready;
      engine_sched_release_last = engine_dma_valid && engine_dma_ready && engine_dma_last;
    end else begin
      engine_sched_release_fire = (state_q == ENG_RELEASE) && release_fire;
      engine_sched_release_last = (state_q == ENG_RELEASE) && release_last;
    end
  end

  assign engine_sched_done_valid = (state_q == ENG_DONE);
  assign engine_sched_ask_result = engine_sched_done_result;

  // The word's request, with the retried flag once the word was restarted
  always_comb begin
    engine_sched_word_req = req_q;
    engine_sched_word_req.flags.retried = req_q.flags.retried || retried_q;
  end
  always_comb begin
    engine_sched_done_result = '0;
    engine_sched_done_result.rob_idx = req_q.ctx.rob_idx;
    engine_sched_done_result.ret_slot = req_q.ctx.ret_slot;
    engine_sched_done_result.path = PATH_SOFT;
    engine_sched_done_result.erasures = req_q.erasures;
    engine_sched_done_result.flags = req_q.flags;
    engine_sched_done_result.flags.retried = req_q.flags.retried || retried_q;
    engine_sched_done_result.flags.poisoned = req_q.flags.poisoned || poisoned_q || release_poison_q;
    if (poisoned_q || release_poison_q) begin
      engine_sched_done_result.status = STATUS_FAILED;
    end else begin
      engine_sched_done_result.status    = word_result_q.status;
      engine_sched_done_result.corrected = word_result_q.corrected;
      engine_sched_done_result.list_size = word_result_q.list_size;
      engine_sched_done_result.passes    = word_result_q.passes;
    end
  end

endmodule
