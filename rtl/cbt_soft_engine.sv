// Soft engine: one escalated word through the soft units. The front end and
// sort read the word from the retention store, the re-encoder runs once, and
// each list size then runs the assigner, the interpolation engine fed with the
// roots of v and the constraints in the spec's issue order, the factorizer and
// the selector, which applies the stopping rule and releases the word. A
// parity error restarts the word once by clearing the units for a cycle; an
// abort does the same and leaves the engine idle.
module cbt_soft_engine
  import cbt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          sched_engine_start_valid,
    output logic                          sched_engine_start_ready,
    input  esc_req_t                      sched_engine_start_req,
    input  logic                          sched_engine_abort,
    output logic                          engine_sched_pass_start,
    output logic                          engine_ret_rd_en,
    output logic         [RET_SLOT_W-1:0] engine_ret_rd_slot,
    output logic         [     POS_W-1:0] engine_ret_rd_addr,
    input  logic                          ret_engine_rd_valid,
    input  sym_llr_t                      ret_engine_rd_data,
    input  logic                          ret_engine_rd_parity_error,
    output logic                          engine_dma_valid,
    input  logic                          engine_dma_ready,
    output logic         [     SYM_W-1:0] engine_dma_byte,
    output logic                          engine_dma_last,
    output logic         [     SEQ_W-1:0] engine_dma_seq,
    output logic         [ ROB_IDX_W-1:0] engine_dma_rob_idx,
    output logic                          engine_sched_done_valid,
    input  logic                          engine_sched_done_ready,
    output word_result_t                  engine_sched_done_result,
    output logic                          parity_error
);

  import cbt_soft_pkg::*;
  import cbt_interp_pkg::*;
  import cbt_soft_engine_pkg::*;

  localparam int unsigned COUNT_PART_W = 9;
  localparam int unsigned COUNT_SUM_W = 11;
  localparam int unsigned PLAN_W = 11;
  localparam int unsigned TABLE_W = $bits(cbt_factor_pkg::reenc_entry_t);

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
    ENG_DONE     = 5'd15
  } engine_state_e;

  typedef enum logic [2:0] {
    FEED_IDLE      = 3'd0,
    FEED_ROOT_READ = 3'd1,
    FEED_ROOT_EMIT = 3'd2,
    FEED_ROW_READ  = 3'd3,
    FEED_ROW_WAIT  = 3'd4,
    FEED_ROW_LOAD  = 3'd5,
    FEED_EMIT      = 3'd6,
    FEED_DONE      = 3'd7
  } feed_state_e;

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
  logic restart;
  logic poison;
  logic pass_start_event;
  logic pass_start_q;
  logic [LIST_W-1:0] list_q;

  // Front end, sort, assigner and re-encoder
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
  logic sort_parity_error;
  read_owner_e list_owner_q;
  read_owner_e list_owner_d;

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
  logic assign_parity_error;
  /* verilator lint_off UNUSEDSIGNAL */
  assign_result_t assign_result_q;
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic reenc_parity_error;
  read_owner_e reenc_owner_q;

  // By-stream copy of psi, the factors and R membership for the selector
  logic copy_active_q;
  logic [POS_W-1:0] copy_rank_q;
  logic copy_read;
  logic copy_write_q;
  logic copy_in_r_q;
  logic copy_done_q;
  logic table_write;
  logic [POS_W-1:0] table_address;
  cbt_factor_pkg::reenc_entry_t table_write_data;
  cbt_factor_pkg::reenc_entry_t table_read_data;
  logic table_parity_error;

  // Plan and rows of a pass
  engine_plan_t plan_q;
  engine_plan_t plan_d;
  logic reuse_q;
  logic prev_valid_q;
  logic [STEP_W-1:0] prev_steps_q;
  logic [COST_W-1:0] prev_cost_q;
  logic [LIST_MAX:0] prev_instantiated_q;
  logic row_accept;
  logic row_a_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  mult_row_t row_a_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic row_b_valid_q;
  feed_row_t row_b_q;
  logic [CANDIDATES-1:0][COUNT_PART_W-1:0] row_part;
  logic [CANDIDATES-1:0][COUNT_PART_W-1:0] row_b_part_q;
  logic [COUNT_SUM_W-1:0] row_b_total;
  logic rows_last_q;
  logic [POS_W:0] rows_count_q;
  logic [COUNT_SUM_W-1:0] issued_q;
  logic compact_write;
  feed_row_t compact_read_data;
  logic compact_read;
  logic [POS_W-1:0] compact_read_address;
  logic compact_parity_error;

  // Interpolation and the item feeder
  logic ctrl_interp_valid;
  logic ctrl_interp_ready;
  interp_cmd_t ctrl_interp_cmd;
  logic ctrl_interp_item_valid;
  logic ctrl_interp_item_ready;
  interp_item_t ctrl_interp_item;
  logic interp_ctrl_valid;
  logic interp_ctrl_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  interp_result_t interp_ctrl_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fact_interp_rd_en;
  logic [ELEMENT_W-1:0] fact_interp_rd_element;
  logic [CHUNK_W-1:0] fact_interp_rd_chunk;
  chunk_t interp_fact_rd_data;

  feed_state_e feed_q;
  logic [POS_W-1:0] feed_index_q;
  feed_row_t feed_row_q;
  gf_t feed_x_q;
  logic [CANDIDATES-1:0][SYM_W-1:0] feed_point_q;
  logic [CAND_W-1:0] feed_cand_q;
  logic [ELEMENT_W-1:0] feed_s_q;
  logic [MULT_W-1:0] feed_r_q;
  logic feed_in_r;
  logic [MULT_W-1:0] feed_m;
  logic [MULT_W-1:0] feed_excess;
  logic feed_item_live;
  logic feed_r_last;
  logic feed_s_last;
  logic feed_step;
  logic feed_row_end;
  logic [MULT_W-1:0] feed_next_low;
  logic feed_reenc_read;
  logic [POS_W-1:0] feed_reenc_address;

  // Chunk buffer of the chosen element and the factorizer's read
  chunk_t [CHUNKS-1:0] chunk_q;
  logic [CHUNK_W:0] chunk_count_q;
  logic chunk_read_q;
  logic [CHUNK_W-1:0] chunk_index_q;
  span_t [ELEMENTS-1:0] layout_offset_q;
  span_t [ELEMENTS-1:0] layout_length_q;
  logic ctrl_factor_valid;
  logic ctrl_factor_ready;
  cbt_factor_pkg::factor_cmd_t ctrl_factor_cmd;
  logic factor_poly_rd_en;
  cbt_factor_pkg::poly_addr_t factor_poly_rd_addr;
  cbt_factor_pkg::coeff_block_t poly_factor_rd_data_q;
  logic factor_select_valid;
  logic factor_select_ready;
  cbt_factor_pkg::factor_series_t factor_select_series;
  logic factor_parity_error;
  logic [SPAN_W:0] poly_place;
  logic [CHUNK_W+1:0] poly_chunk;
  chunk_t poly_low;
  chunk_t poly_high;
  chunk_t poly_shifted;
  cbt_factor_pkg::coeff_block_t poly_masked;

  // Selector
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
  logic select_dma_valid;
  logic select_dma_ready;
  cbt_factor_pkg::select_symbol_t select_dma_symbol;
  logic select_parity_error;
  logic pass_result_accept;
  logic release_message;
  logic release_end;

  // Retention port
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
  assign parity_event = !units_clear_q && (fe_parity_error || sort_parity_error || assign_parity_error
      || reenc_parity_error || factor_parity_error || select_parity_error || ret_select_parity
      || table_parity_error || compact_parity_error
      || (reenc_owner_q != OWNER_NONE && reenc_reader_rd_parity_error));
  assign restart = word_busy && parity_event && !retried_q && !sched_engine_abort;
  assign poison = word_busy && parity_event && retried_q && !sched_engine_abort;
  assign parity_error = parity_event;

  assign pass_result_accept = select_ctrl_pass_valid && select_ctrl_pass_ready;
  assign release_message = select_dma_symbol.position < k;
  assign release_end = select_dma_valid && select_dma_ready && select_dma_symbol.last;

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
      ENG_ROWS: begin
        if (rows_last_q && !row_a_valid_q && !row_b_valid_q) begin
          state_d = reuse_q ? ENG_REUSE : ENG_INTERP;
        end
      end
      ENG_INTERP: begin
        if (cmd_sent_q && feed_q == FEED_DONE && interp_ctrl_valid) state_d = ENG_CHUNKS;
      end
      ENG_CHUNKS:   if (interp_ctrl_ready) state_d = ENG_FACTOR;
      ENG_FACTOR, ENG_REUSE: begin
        if (pass_result_accept) begin
          state_d = select_ctrl_pass_result.release_word ? ENG_SEL_WORD : ENG_ASSIGN;
        end
      end
      ENG_SEL_WORD: if (select_ctrl_word_valid) state_d = ENG_RELEASE;
      ENG_RELEASE:  if (release_end) state_d = ENG_DONE;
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

  // The units are cleared in the cycle after an abort, a restart or a poison.
  // They still run in that cycle, so their parity flags and retention reads
  // are masked there, as a unit held in reset would have given none.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      units_clear_q <= 1'b0;
    end else begin
      units_clear_q <= sched_engine_abort || restart || poison;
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
      prev_valid_q     <= 1'b0;
    end else begin
      if (start_accept) begin
        retried_q        <= 1'b0;
        poisoned_q       <= 1'b0;
        release_poison_q <= 1'b0;
      end
      if (restart) retried_q <= 1'b1;
      if (poison) poisoned_q <= 1'b1;
      if (state_q == ENG_RELEASE && parity_event) release_poison_q <= 1'b1;
      if (start_accept || restart || poison || sched_engine_abort) begin
        sel_word_sent_q <= 1'b0;
      end else if (ctrl_select_word_valid && ctrl_select_word_ready) begin
        sel_word_sent_q <= 1'b1;
      end
      if (state_q == ENG_REENC) begin
        list_q       <= LIST_W'(1);
        prev_valid_q <= 1'b0;
      end else if (pass_result_accept) begin
        list_q       <= list_q + 1'b1;
        prev_valid_q <= 1'b1;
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
      .parity_error               (sort_parity_error),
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
      .parity_error                (reenc_parity_error),
      .clear                       (units_clear_q)
  );

  // Result RAM readers: the by-stream copy (A) and the feeder (B)
  assign reader_reenc_rd_en   = copy_read || feed_reenc_read;
  assign reader_reenc_rd_addr = copy_read ? copy_rank_q : feed_reenc_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reenc_owner_q <= OWNER_NONE;
    end else if (units_clear_q) begin
      reenc_owner_q <= OWNER_NONE;
    end else if (copy_read) begin
      reenc_owner_q <= OWNER_A;
    end else if (feed_reenc_read) begin
      reenc_owner_q <= OWNER_B;
    end else begin
      reenc_owner_q <= OWNER_NONE;
    end
  end

  // By-stream copy, one rank per cycle after the re-encoder is done
  assign copy_read = copy_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_write_q  <= 1'b0;
      copy_done_q   <= 1'b0;
    end else if (units_clear_q) begin
      copy_active_q <= 1'b0;
      copy_write_q  <= 1'b0;
      copy_done_q   <= 1'b0;
    end else begin
      copy_write_q <= copy_read;
      if (state_q == ENG_REENC && reenc_ctrl_valid) begin
        copy_active_q <= 1'b1;
        copy_done_q   <= 1'b0;
      end else if (copy_read && copy_rank_q == n - 1'b1) begin
        copy_active_q <= 1'b0;
      end
      if (copy_write_q && !copy_active_q) begin
        copy_done_q <= 1'b1;
      end
      if (start_accept) begin
        copy_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ENG_REENC) begin
      copy_rank_q <= '0;
    end else if (copy_read) begin
      copy_rank_q <= copy_rank_q + 1'b1;
    end
    if (copy_read) begin
      copy_in_r_q <= copy_rank_q < k;
    end
  end

  assign table_write = copy_write_q;
  assign table_address = table_write ? reenc_reader_rd_data.position : select_reenc_rd_addr;
  assign table_write_data.in_r = copy_in_r_q;
  assign table_write_data.psi = reenc_reader_rd_data.psi;
  assign table_write_data.factor = reenc_reader_rd_data.factor;

  cbt_ram_sp #(
      .WIDTH(TABLE_W),
      .DEPTH(N_MAX + 1)
  ) u_table_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (select_reenc_rd_en),
      .write_enable(table_write),
      .address     (table_address),
      .write_data  (table_write_data),
      .read_data   (table_read_data),
      .parity_error(table_parity_error),
      .clear       (units_clear_q)
  );

  // Assigner
  assign ctrl_assign_valid         = (state_q == ENG_ASSIGN) && !cmd_sent_q;
  assign ctrl_assign_cmd.n         = n;
  assign ctrl_assign_cmd.k         = k;
  assign ctrl_assign_cmd.budget    = prof.user.budget;
  assign ctrl_assign_cmd.list_size = list_q;
  assign assign_ctrl_ready         = (state_q == ENG_ASSIGN) && cmd_sent_q;
  assign assign_mult_ready         = (state_q == ENG_ROWS);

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
      .parity_error               (assign_parity_error),
      .clear                      (units_clear_q)
  );

  always_ff @(posedge clk) begin
    if (assign_ctrl_valid && assign_ctrl_ready) begin
      assign_result_q <= assign_ctrl_result;
    end
  end

  // Basis plan: element j is instantiated when j <= m_R and j + K >= min(L, m_R),
  // or when j > m_R and (k - 1)(j - m_R) <= K
  always_comb begin
    logic [PLAN_W-1:0] floor_level;
    logic [PLAN_W-1:0] step;
    logic [PLAN_W-1:0] above;
    floor_level = (PLAN_W'(assign_result_q.m_r) < PLAN_W'(list_q)) ?
        PLAN_W'(assign_result_q.m_r) : PLAN_W'(list_q);
    step = PLAN_W'(k) - 1'b1;
    plan_d = '0;
    for (int unsigned j = 0; j <= LIST_MAX; j++) begin
      above = '0;
      if (PLAN_W'(j) > PLAN_W'(assign_result_q.m_r)) begin
        case (PLAN_W'(j) - PLAN_W'(assign_result_q.m_r))
          PLAN_W'(1): above = step;
          PLAN_W'(2): above = step << 1;
          PLAN_W'(3): above = (step << 1) + step;
          default:    above = step << 2;
        endcase
      end
      if (PLAN_W'(j) <= PLAN_W'(list_q)) begin
        if (PLAN_W'(j) <= PLAN_W'(assign_result_q.m_r)) begin
          plan_d.instantiated[j] = PLAN_W'(j) + PLAN_W'(assign_result_q.constraints) >= floor_level;
        end else begin
          plan_d.instantiated[j] = above <= PLAN_W'(assign_result_q.constraints);
          if (above <= PLAN_W'(assign_result_q.constraints)) begin
            plan_d.roots = 1'b1;
          end
        end
        if (plan_d.instantiated[j]) begin
          plan_d.top = LIST_W'(j);
        end
      end
    end
  end

  // A pass equals the previous one when the greedy took as many steps and the
  // basis is the same: the greedy is one sequence that L only cuts short
  always_ff @(posedge clk) begin
    if (state_q == ENG_PLAN) begin
      plan_q <= plan_d;
      reuse_q <= prev_valid_q && assign_result_q.steps == prev_steps_q
          && assign_result_q.cost == prev_cost_q && plan_d.instantiated == prev_instantiated_q;
    end
    if (pass_result_accept) begin
      prev_steps_q        <= assign_result_q.steps;
      prev_cost_q         <= assign_result_q.cost;
      prev_instantiated_q <= plan_q.instantiated;
    end
  end

  // Rows: count the items of each row and keep the rows that have any
  assign row_accept = assign_mult_valid && assign_mult_ready;

  always_comb begin
    logic [MULT_W-1:0] m;
    logic [MULT_W-1:0] excess;
    logic [MULT_W-1:0] low;
    row_part = '0;
    m        = '0;
    excess   = '0;
    low      = '0;
    if (row_a_q.rank < k) begin
      m      = row_a_q.mult[0];
      excess = m - assign_result_q.m_r;
      for (int unsigned j = 0; j <= LIST_MAX; j++) begin
        low = (MULT_W'(j) > assign_result_q.m_r) ? MULT_W'(j) - assign_result_q.m_r : '0;
        if (plan_q.instantiated[j] && MULT_W'(j) < m && m > assign_result_q.m_r && excess > low) begin
          row_part[0] = row_part[0] + COUNT_PART_W'(excess - low);
        end
      end
    end else begin
      for (int unsigned c = 0; c < CANDIDATES; c++) begin
        m = row_a_q.mult[c];
        for (int unsigned s = 0; s <= LIST_MAX; s++) begin
          if (LIST_W'(s) <= plan_q.top && m > MULT_W'(s)) begin
            row_part[c] = row_part[c] + COUNT_PART_W'(m - MULT_W'(s));
          end
        end
      end
    end
  end

  assign row_b_total = COUNT_SUM_W'(row_b_part_q[0]) + COUNT_SUM_W'(row_b_part_q[1])
      + COUNT_SUM_W'(row_b_part_q[2]) + COUNT_SUM_W'(row_b_part_q[3]);
  assign compact_write = row_b_valid_q && row_b_total != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_a_valid_q <= 1'b0;
      row_b_valid_q <= 1'b0;
      rows_last_q   <= 1'b0;
    end else if (units_clear_q) begin
      row_a_valid_q <= 1'b0;
      row_b_valid_q <= 1'b0;
      rows_last_q   <= 1'b0;
    end else begin
      row_a_valid_q <= row_accept;
      row_b_valid_q <= row_a_valid_q;
      if (state_q == ENG_PLAN) begin
        rows_last_q <= 1'b0;
      end else if (row_accept && assign_mult_row.last) begin
        rows_last_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_accept) begin
      row_a_q <= assign_mult_row;
    end
    if (row_a_valid_q) begin
      row_b_q.rank <= row_a_q.rank;
      row_b_q.mult <= row_a_q.mult;
      row_b_part_q <= row_part;
    end
    if (state_q == ENG_PLAN) begin
      rows_count_q <= '0;
      issued_q     <= '0;
    end else if (compact_write) begin
      rows_count_q <= rows_count_q + 1'b1;
      issued_q     <= issued_q + row_b_total;
    end
  end

  cbt_ram_1r1w #(
      .WIDTH($bits(feed_row_t)),
      .DEPTH(N_MAX + 1)
  ) u_row_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (compact_write),
      .write_address(rows_count_q[POS_W-1:0]),
      .write_data   (row_b_q),
      .read_enable  (compact_read),
      .read_address (compact_read_address),
      .read_data    (compact_read_data),
      .parity_error (compact_parity_error),
      .clear        (units_clear_q)
  );

  // Interpolation command
  assign ctrl_interp_valid = (state_q == ENG_INTERP) && !cmd_sent_q && copy_done_q;
  assign ctrl_interp_cmd.poly = prof.user.poly;
  assign ctrl_interp_cmd.k = k;
  assign ctrl_interp_cmd.m_r = assign_result_q.m_r;
  assign ctrl_interp_cmd.list_size = list_q;
  assign ctrl_interp_cmd.constraints = assign_result_q.constraints;
  assign ctrl_interp_cmd.instantiated = plan_q.instantiated;
  assign ctrl_interp_cmd.roots = plan_q.roots ? k : '0;
  assign ctrl_interp_cmd.issued = CONS_COUNT_W'(issued_q);

  // Feeder: the roots of v by rank, then the rows with items
  assign compact_read = (feed_q == FEED_ROW_READ);
  assign compact_read_address = feed_index_q;
  assign feed_reenc_read = (feed_q == FEED_ROOT_READ) || (feed_q == FEED_ROW_WAIT);
  assign feed_reenc_address = (feed_q == FEED_ROOT_READ) ? feed_index_q : compact_read_data.rank;

  assign feed_in_r = feed_row_q.rank < k;
  assign feed_m = feed_in_r ? feed_row_q.mult[0] : feed_row_q.mult[feed_cand_q];
  assign feed_excess = feed_m - assign_result_q.m_r;

  always_comb begin
    if (feed_in_r) begin
      feed_item_live = feed_m > assign_result_q.m_r && feed_s_q <= ELEMENT_W'(LIST_MAX)
          && plan_q.instantiated[feed_s_q[ELEMENT_W-1:0]]
          && MULT_W'(feed_s_q) < feed_m && feed_r_q < feed_excess;
      feed_r_last = feed_r_q == feed_excess - 1'b1;
      feed_s_last = feed_s_q == plan_q.top;
      feed_row_end = (!feed_item_live || feed_r_last) && feed_s_last;
    end else begin
      feed_item_live = feed_m != '0;
      feed_r_last = feed_r_q == feed_m - MULT_W'(feed_s_q) - 1'b1;
      feed_s_last = feed_s_q == plan_q.top || MULT_W'(feed_s_q) == feed_m - 1'b1;
      feed_row_end   = (!feed_item_live || (feed_r_last && feed_s_last))
          && feed_cand_q == CAND_W'(CANDIDATES - 1);
    end
    feed_next_low = (MULT_W'(feed_s_q) + 1'b1 > assign_result_q.m_r) ?
        MULT_W'(feed_s_q) + 1'b1 - assign_result_q.m_r : '0;
  end

  assign feed_step = (feed_q == FEED_EMIT) && (!feed_item_live || ctrl_interp_item_ready);

  always_comb begin
    ctrl_interp_item_valid = 1'b0;
    ctrl_interp_item.kind  = ITEM_ROOT;
    ctrl_interp_item.x     = reenc_reader_rd_data.x;
    ctrl_interp_item.y     = '0;
    ctrl_interp_item.r     = '0;
    ctrl_interp_item.s     = '0;
    if (feed_q == FEED_ROOT_EMIT) begin
      ctrl_interp_item_valid = 1'b1;
    end else if (feed_q == FEED_EMIT) begin
      ctrl_interp_item_valid = feed_item_live;
      ctrl_interp_item.kind  = feed_in_r ? ITEM_COMPONENT : ITEM_POINT;
      ctrl_interp_item.x     = feed_x_q;
      ctrl_interp_item.y     = feed_in_r ? '0 : feed_point_q[feed_cand_q];
      ctrl_interp_item.r     = feed_r_q;
      ctrl_interp_item.s     = feed_s_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_q <= FEED_IDLE;
    end else if (units_clear_q) begin
      feed_q <= FEED_IDLE;
    end else begin
      case (feed_q)
        FEED_IDLE: begin
          if (state_q == ENG_INTERP && cmd_accept) begin
            if (plan_q.roots) begin
              feed_q <= FEED_ROOT_READ;
            end else begin
              feed_q <= (rows_count_q != '0) ? FEED_ROW_READ : FEED_DONE;
            end
          end
        end
        FEED_ROOT_READ: feed_q <= FEED_ROOT_EMIT;
        FEED_ROOT_EMIT: begin
          if (ctrl_interp_item_ready) begin
            if (feed_index_q == k - 1'b1) begin
              feed_q <= (rows_count_q != '0) ? FEED_ROW_READ : FEED_DONE;
            end else begin
              feed_q <= FEED_ROOT_READ;
            end
          end
        end
        FEED_ROW_READ: feed_q <= FEED_ROW_WAIT;
        FEED_ROW_WAIT: feed_q <= FEED_ROW_LOAD;
        FEED_ROW_LOAD: feed_q <= FEED_EMIT;
        FEED_EMIT: begin
          if (feed_step && feed_row_end) begin
            feed_q <= ((POS_W + 1)'(feed_index_q) + 1'b1 == rows_count_q) ? FEED_DONE : FEED_ROW_READ;
          end
        end
        FEED_DONE: begin
          if (state_q != ENG_INTERP) begin
            feed_q <= FEED_IDLE;
          end
        end
        default: feed_q <= FEED_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ENG_INTERP && cmd_accept) begin
      feed_index_q <= '0;
    end else if (feed_q == FEED_ROOT_EMIT && ctrl_interp_item_ready) begin
      feed_index_q <= (feed_index_q == k - 1'b1) ? '0 : feed_index_q + 1'b1;
    end else if (feed_step && feed_row_end) begin
      feed_index_q <= feed_index_q + 1'b1;
    end
    if (feed_q == FEED_ROW_WAIT) begin
      feed_row_q <= compact_read_data;
    end
    if (feed_q == FEED_ROW_LOAD) begin
      feed_x_q     <= reenc_reader_rd_data.x;
      feed_point_q <= reenc_reader_rd_data.point;
      feed_cand_q  <= '0;
      feed_s_q     <= '0;
      feed_r_q     <= '0;
    end else if (feed_step) begin
      if (feed_in_r) begin
        if (!feed_item_live || feed_r_last) begin
          feed_s_q <= feed_s_q + 1'b1;
          feed_r_q <= feed_next_low;
        end else begin
          feed_r_q <= feed_r_q + 1'b1;
        end
      end else begin
        if (!feed_item_live || (feed_r_last && feed_s_last)) begin
          feed_cand_q <= feed_cand_q + 1'b1;
          feed_s_q    <= '0;
          feed_r_q    <= '0;
        end else if (feed_r_last) begin
          feed_s_q <= feed_s_q + 1'b1;
          feed_r_q <= '0;
        end else begin
          feed_r_q <= feed_r_q + 1'b1;
        end
      end
    end
  end

  cbt_interp u_interp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_interp_valid     (ctrl_interp_valid),
      .ctrl_interp_ready     (ctrl_interp_ready),
      .ctrl_interp_cmd       (ctrl_interp_cmd),
      .ctrl_interp_item_valid(ctrl_interp_item_valid),
      .ctrl_interp_item_ready(ctrl_interp_item_ready),
      .ctrl_interp_item      (ctrl_interp_item),
      .interp_ctrl_valid     (interp_ctrl_valid),
      .interp_ctrl_ready     (interp_ctrl_ready),
      .interp_ctrl_result    (interp_ctrl_result),
      .fact_interp_rd_en     (fact_interp_rd_en),
      .fact_interp_rd_element(fact_interp_rd_element),
      .fact_interp_rd_chunk  (fact_interp_rd_chunk),
      .interp_fact_rd_data   (interp_fact_rd_data),
      .clear                 (units_clear_q)
  );

  // Chunks of the chosen element into the buffer, then the result is taken
  assign fact_interp_rd_en = (state_q == ENG_CHUNKS) && !chunk_count_q[CHUNK_W];
  assign fact_interp_rd_element = interp_ctrl_result.chosen;
  assign fact_interp_rd_chunk = chunk_count_q[CHUNK_W-1:0];
  assign interp_ctrl_ready = (state_q == ENG_CHUNKS) && chunk_count_q[CHUNK_W] && !chunk_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_count_q <= '0;
      chunk_read_q  <= 1'b0;
    end else if (units_clear_q) begin
      chunk_count_q <= '0;
      chunk_read_q  <= 1'b0;
    end else begin
      chunk_read_q <= fact_interp_rd_en;
      if (state_q != ENG_CHUNKS) begin
        chunk_count_q <= '0;
      end else if (fact_interp_rd_en) begin
        chunk_count_q <= chunk_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fact_interp_rd_en) begin
      chunk_index_q <= fact_interp_rd_chunk;
    end
    if (chunk_read_q) begin
      chunk_q[chunk_index_q] <= interp_fact_rd_data;
    end
    if (interp_ctrl_valid && interp_ctrl_ready) begin
      layout_offset_q <= interp_ctrl_result.offset;
      layout_length_q <= interp_ctrl_result.length;
    end
  end

  // Factorizer read of block b of component j: places offset_j + 32 b on,
  // taken from two buffered chunks and cut at the component's length
  always_comb begin
    logic [ELEMENT_W-1:0] component;
    logic                 component_live;
    component      = factor_poly_rd_addr.component;
    component_live = component < ELEMENT_W'(ELEMENTS);
    if (!component_live) begin
      component = '0;
    end
    poly_place  = (SPAN_W + 1)'(layout_offset_q[component])
        + (SPAN_W + 1)'({factor_poly_rd_addr.block, LANE_IDX_W'(0)});
    poly_chunk = poly_place[SPAN_W:LANE_IDX_W];
    poly_low = (poly_chunk < (CHUNK_W + 2)'(CHUNKS)) ? chunk_q[poly_chunk[CHUNK_W-1:0]] : '0;
    poly_high   = (poly_chunk + 1'b1 < (CHUNK_W + 2)'(CHUNKS)) ?
        chunk_q[CHUNK_W'(poly_chunk + 1'b1)] : '0;
    poly_shifted = chunk_t'({poly_high, poly_low} >> {poly_place[LANE_IDX_W-1:0], 3'b000});
    for (int unsigned lane = 0; lane < CHUNK_LANES; lane++) begin
      poly_masked[lane] = (component_live && plan_q.instantiated[component]
          && (SPAN_W + 1)'({factor_poly_rd_addr.block, LANE_IDX_W'(lane)})
          < (SPAN_W + 1)'(layout_length_q[component])) ? poly_shifted[lane] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (factor_poly_rd_en) begin
      poly_factor_rd_data_q <= poly_masked;
    end
  end

  assign ctrl_factor_valid             = (state_q == ENG_FACTOR) && !cmd_sent_q;
  assign ctrl_factor_cmd.red           = prof.red;
  assign ctrl_factor_cmd.nk            = prof.nk;
  assign ctrl_factor_cmd.top_component = plan_q.top;

  cbt_factor u_factor (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_factor_valid   (ctrl_factor_valid),
      .ctrl_factor_ready   (ctrl_factor_ready),
      .ctrl_factor_cmd     (ctrl_factor_cmd),
      .factor_poly_rd_en   (factor_poly_rd_en),
      .factor_poly_rd_addr (factor_poly_rd_addr),
      .poly_factor_rd_data (poly_factor_rd_data_q),
      .factor_select_valid (factor_select_valid),
      .factor_select_ready (factor_select_ready),
      .factor_select_series(factor_select_series),
      .parity_error        (factor_parity_error),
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
  assign ctrl_select_pass_valid           = ((state_q == ENG_FACTOR) && !cmd2_sent_q)
      || ((state_q == ENG_REUSE) && !cmd_sent_q);
  assign ctrl_select_pass.list_size = list_q;
  assign ctrl_select_pass.reused = (state_q == ENG_REUSE);
  assign select_ctrl_pass_ready           = (state_q == ENG_FACTOR && cmd_sent_q && cmd2_sent_q)
      || (state_q == ENG_REUSE && cmd_sent_q);
  assign select_ctrl_word_ready = (state_q == ENG_SEL_WORD);
  assign select_dma_ready = (state_q == ENG_RELEASE) && (!release_message || engine_dma_ready);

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
      .reenc_select_rd_data   (table_read_data),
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
      .select_dma_valid       (select_dma_valid),
      .select_dma_ready       (select_dma_ready),
      .select_dma_symbol      (select_dma_symbol),
      .parity_error           (select_parity_error),
      .clear                  (units_clear_q)
  );

  always_ff @(posedge clk) begin
    if (select_ctrl_word_valid && select_ctrl_word_ready) begin
      word_result_q <= select_ctrl_word_result;
    end
  end

  // Retention port: front end, selector, then the poisoned word's own reads
  assign fe_ret_read = fe_ret_rd_en && !units_clear_q;
  assign select_ret_read = select_llr_rd_en && !units_clear_q;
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
      engine_ret_rd_addr = select_llr_rd_addr;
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
  assign ret_select_parity      = ret_engine_rd_valid && ret_engine_rd_parity_error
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
      engine_dma_valid = (state_q == ENG_RELEASE) && select_dma_valid && release_message;
      engine_dma_byte  = select_dma_symbol.symbol;
      engine_dma_last  = select_dma_symbol.position == k - 1'b1;
    end
  end

  assign engine_dma_seq          = req_q.ctx.seq;
  assign engine_dma_rob_idx      = req_q.ctx.rob_idx;

  assign engine_sched_done_valid = (state_q == ENG_DONE);
  always_comb begin
    engine_sched_done_result = '0;
    engine_sched_done_result.rob_idx = req_q.ctx.rob_idx;
    engine_sched_done_result.ret_slot = req_q.ctx.ret_slot;
    engine_sched_done_result.path = PATH_SOFT;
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
