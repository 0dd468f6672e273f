// APB register block with the 16-profile table. The setup phase registers
// the word address, the write flag and the error decode, so the access phase
// starts from flops and each access takes two cycles with no wait state. The
// read data is multiplexed from the registered address during the access
// phase. Commits go to the profile compiler, whose result is written to the
// compiled table in one cycle, and the counters and interrupts live in their
// own modules below.
module cbt_regs
  import cbt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic         [ APB_ADDR_W-1:0] paddr,
    input  logic         [ APB_DATA_W-1:0] pwdata,
    input  logic         [            3:0] pstrb,
    input  logic         [            2:0] pprot,
    output logic                           pready,
    output logic         [ APB_DATA_W-1:0] prdata,
    output logic                           pslverr,
    output logic                           ctrl_in_en,
    output logic                           ctrl_enc_en,
    output logic                           ctrl_flush_start,
    input  logic                           flush_active,
    output logic         [            7:0] screen_thr,
    output logic         [           23:0] watchdog,
    output logic         [           23:0] comb_timeout,
    output logic         [ AXI_ADDR_W-1:0] slot_base,
    output logic         [ AXI_ADDR_W-1:0] ring_base,
    output logic         [ AXI_ADDR_W-1:0] ext_base,
    output logic         [            4:0] ring_log2,
    output logic         [      SEQ_W-1:0] cons_idx,
    input  logic         [      SEQ_W-1:0] prod_idx,
    input  logic                           dma_halted,
    input  logic         [      SEQ_W-1:0] dma_err_seq,
    input  logic                           input_idle,
    output prof_snap_t   [   PROFILES-1:0] prof_table,
    output prof_state_e  [   PROFILES-1:0] prof_state,
    output gen_poly_t    [   PROFILES-1:0] prof_gen,
    input  stat_events_t                   stat_events,
    input  logic         [IRQ_SOURCES-1:0] irq_events,
    output logic                           irq
);

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCREEN_THR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_WATCHDOG = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMB_TIMEOUT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROFILE_COMMIT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_COAL_COUNT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_COAL_TIME = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT_BASE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_LOG2 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROD_IDX = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONS_IDX = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_DMA_ERR_SEQ = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EXT_BASE_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_EXT_BASE_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_CLEAR = 12'h07C;

  // Profile window 0x400 + 0x20 p
  localparam logic [2:0] PROFILE_WINDOW = 3'b010;
  localparam logic [4:0] STATS_WINDOW = 5'b00001;
  localparam logic [2:0] PROFILE_PCODE = 3'd0;
  localparam logic [2:0] PROFILE_PSOFT = 3'd1;
  localparam logic [2:0] PROFILE_PSTATE = 3'd2;
  localparam logic [2:0] PROFILE_PEXT = 3'd3;
  localparam logic [2:0] PROFILE_PERASE = 3'd4;
  localparam logic [2:0] PROFILE_PTP = 3'd5;
  localparam int unsigned STAT_INDEX_W = 5;

  // Reset values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4352_0100;
  localparam logic [7:0] SCREEN_THR_RESET = 8'h18;
  localparam logic [23:0] WATCHDOG_RESET = 24'h00_4000;
  localparam logic [23:0] COMB_TIMEOUT_RESET = 24'h01_0000;
  localparam logic [15:0] IRQ_COAL_COUNT_RESET = 16'd1;
  localparam logic [23:0] IRQ_COAL_TIME_RESET = 24'd0;
  localparam logic [4:0] RING_LOG2_RESET = 5'(RING_LOG2_MIN);
  localparam logic [4:0] RING_LOG2_LOW = 5'(RING_LOG2_MIN);
  localparam logic [4:0] RING_LOG2_HIGH = 5'(RING_LOG2_MAX);
  localparam logic [3:0] STROBE_ALL = 4'hF;

  // CTRL and STATUS bits
  localparam int unsigned CTRL_IN_EN = 0;
  localparam int unsigned CTRL_ENC_EN = 1;
  localparam int unsigned CTRL_FLUSH = 4;
  localparam int unsigned STAT_CLEAR_BIT = 0;

  // Access decoded in the setup phase
  typedef struct packed {
    logic [APB_ADDR_W-1:2] word;
    logic                  write;
    logic                  error;
    logic                  commit;
    logic                  stat_clear;
  } apb_decode_t;

  // APB phases
  logic                           pready_q;
  logic                           apb_setup;
  logic                           apb_access;
  logic                           apb_write;
  logic                           apb_commit_busy;
  apb_decode_t                    setup_decode;
  apb_decode_t                    apb_decode_q;

  // Address decode
  logic        [  APB_ADDR_W-1:0] setup_word;
  logic                           setup_hit;
  logic        [  APB_ADDR_W-1:0] addr_word;
  logic                           addr_in_profiles;
  logic        [  PROF_IDX_W-1:0] addr_profile;
  logic        [             2:0] addr_profile_reg;
  logic                           addr_in_stats;
  logic        [STAT_INDEX_W-1:0] addr_stat;
  logic        [  APB_DATA_W-1:0] read_data;
  logic                           write_error;

  // Control registers
  logic                           ctrl_in_en_q;
  logic                           ctrl_enc_en_q;
  logic                           flush_start_q;
  logic        [             7:0] screen_thr_q;
  logic        [            23:0] watchdog_q;
  logic        [            23:0] comb_timeout_q;
  logic        [  PROF_IDX_W-1:0] commit_index_q;
  logic        [            31:8] slot_base_lo_q;
  logic        [            31:0] slot_base_hi_q;
  logic        [            31:4] ring_base_lo_q;
  logic        [            31:0] ring_base_hi_q;
  logic        [           31:12] ext_base_lo_q;
  logic        [            31:0] ext_base_hi_q;
  logic        [             4:0] ring_log2_q;
  logic        [            15:0] irq_coal_count_q;
  logic        [            23:0] irq_coal_time_q;
  logic        [       SEQ_W-1:0] cons_idx_q;

  // Write strobes
  logic                           write_ctrl;
  logic                           write_commit;
  logic                           write_irq_status;
  logic                           write_irq_enable;
  logic                           write_stat_clear;
  logic        [    PROFILES-1:0] write_pcode;
  logic        [    PROFILES-1:0] write_psoft;
  logic        [    PROFILES-1:0] write_pext;
  logic        [    PROFILES-1:0] write_perase;
  logic        [    PROFILES-1:0] write_ptp;

  // Profiles
  prof_user_t  [    PROFILES-1:0] staging_q;
  prof_state_e [    PROFILES-1:0] prof_state_q;
  reject_e     [    PROFILES-1:0] reject_q;
  prof_snap_t  [    PROFILES-1:0] prof_table_q;
  gen_poly_t   [    PROFILES-1:0] prof_gen_q;
  logic                           compile_regs_busy;
  logic                           compile_regs_done;
  logic        [  PROF_IDX_W-1:0] compile_regs_index;
  reject_e                        compile_regs_reject;
  prof_snap_t                     compile_regs_entry;
  gen_poly_t                      compile_regs_gen;
  logic        [  PROF_IDX_W-1:0] regs_compile_index;

  // Counters and interrupts
  logic        [  APB_DATA_W-1:0] stat_read_data;
  logic        [ IRQ_SOURCES-1:0] irq_all_events;
  logic        [ IRQ_SOURCES-1:0] irq_status;
  logic        [ IRQ_SOURCES-1:0] irq_enable;

  logic                           unused_inputs;

  assign unused_inputs = ^{pprot, paddr[1:0]};

  // APB handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // An access whose setup phase met the internal reset is held with pready
  // low, so we keep sampling its address until the reset has ended.
  assign apb_setup = psel && (!penable || !pready_q);
  assign apb_access = psel && penable && pready_q;
  assign apb_write = apb_access && apb_decode_q.write && !apb_decode_q.error && !apb_commit_busy;

  // Busy is a flop of the compiler, so this check stays in the access phase
  assign apb_commit_busy = apb_decode_q.commit && compile_regs_busy;

  assign pready = pready_q;
  assign prdata = (apb_decode_q.write || apb_decode_q.error) ? '0 : read_data;
  assign pslverr = apb_access && (apb_decode_q.error || apb_commit_busy);

  // Setup phase decode
  assign setup_word = {paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    setup_hit = 1'b1;
    if (paddr[11:9] == PROFILE_WINDOW) begin
      setup_hit = (paddr[4:2] == PROFILE_PCODE) || (paddr[4:2] == PROFILE_PSOFT) ||
                  (paddr[4:2] == PROFILE_PSTATE) || (paddr[4:2] == PROFILE_PEXT) ||
                  (paddr[4:2] == PROFILE_PERASE) || (paddr[4:2] == PROFILE_PTP);
    end else if (paddr[11:7] == STATS_WINDOW) begin
      setup_hit = 32'(paddr[6:2]) < STAT_EVENTS;
    end else begin
      case (setup_word)
        ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_SCREEN_THR, ADDR_WATCHDOG, ADDR_COMB_TIMEOUT,
        ADDR_PROFILE_COMMIT, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_IRQ_COAL_COUNT,
        ADDR_IRQ_COAL_TIME, ADDR_SLOT_BASE_LO, ADDR_SLOT_BASE_HI, ADDR_RING_BASE_LO,
        ADDR_RING_BASE_HI, ADDR_RING_LOG2, ADDR_PROD_IDX, ADDR_CONS_IDX, ADDR_DMA_ERR_SEQ,
        ADDR_EXT_BASE_LO, ADDR_EXT_BASE_HI, ADDR_STAT_CLEAR:
        setup_hit = 1'b1;
        default: setup_hit = 1'b0;
      endcase
    end
  end

  // A write needs every strobe, and RING_LOG2 only takes 6 to 16
  assign write_error = pwrite && ((pstrb != STROBE_ALL) ||
                                  (setup_word == ADDR_RING_LOG2 &&
                                   (pwdata[4:0] < RING_LOG2_LOW || pwdata[4:0] > RING_LOG2_HIGH)));

  always_comb begin
    setup_decode.word       = paddr[APB_ADDR_W-1:2];
    setup_decode.write      = pwrite;
    setup_decode.error      = !setup_hit || write_error;
    setup_decode.commit     = pwrite && (setup_word == ADDR_PROFILE_COMMIT);
    setup_decode.stat_clear = pwrite && (setup_word == ADDR_STAT_CLEAR) && pwdata[STAT_CLEAR_BIT];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_decode_q <= '0;
    end else if (apb_setup) begin
      apb_decode_q <= setup_decode;
    end
  end

  // Access phase read
  assign addr_word        = {apb_decode_q.word, 2'b00};
  assign addr_in_profiles = (addr_word[11:9] == PROFILE_WINDOW);
  assign addr_profile     = addr_word[8:5];
  assign addr_profile_reg = addr_word[4:2];
  assign addr_in_stats    = (addr_word[11:7] == STATS_WINDOW);
  assign addr_stat        = addr_word[6:2];

  always_comb begin
    read_data = '0;
    if (addr_in_profiles) begin
      case (addr_profile_reg)
        PROFILE_PCODE: begin
          read_data = {
            staging_q[addr_profile].k,
            staging_q[addr_profile].n,
            staging_q[addr_profile].fcr,
            staging_q[addr_profile].poly
          };
        end
        PROFILE_PSOFT: begin
          read_data[3:0]   = staging_q[addr_profile].depth;
          read_data[18:8]  = staging_q[addr_profile].budget;
          read_data[22:20] = staging_q[addr_profile].max_list;
          read_data[24]    = staging_q[addr_profile].stop_rule;
          read_data[25]    = staging_q[addr_profile].overload;
        end
        PROFILE_PSTATE: begin
          read_data[1:0] = prof_state_q[addr_profile];
          read_data[7:4] = reject_q[addr_profile];
        end
        PROFILE_PEXT: begin
          read_data[0]    = staging_q[addr_profile].ext_en;
          read_data[14:8] = staging_q[addr_profile].beta;
        end
        PROFILE_PERASE: begin
          read_data[0]    = staging_q[addr_profile].erase_en;
          read_data[13:8] = staging_q[addr_profile].erase_max;
        end
        PROFILE_PTP: read_data[TP_ETA_W-1:0] = staging_q[addr_profile].tp_eta;
        default: read_data = '0;
      endcase
    end else if (addr_in_stats) begin
      read_data = stat_read_data;
    end else begin
      case (addr_word)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_CTRL: begin
          read_data[CTRL_IN_EN]  = ctrl_in_en_q;
          read_data[CTRL_ENC_EN] = ctrl_enc_en_q;
          read_data[CTRL_FLUSH]  = flush_active || flush_start_q;
        end
        ADDR_STATUS: read_data[3:0] = {input_idle, compile_regs_busy, dma_halted, flush_active};
        ADDR_SCREEN_THR: read_data[7:0] = screen_thr_q;
        ADDR_WATCHDOG: read_data[23:0] = watchdog_q;
        ADDR_COMB_TIMEOUT: read_data[23:0] = comb_timeout_q;
        ADDR_PROFILE_COMMIT: begin
          read_data[PROF_IDX_W-1:0] = commit_index_q;
          read_data[8]              = compile_regs_busy;
        end
        ADDR_IRQ_STATUS: read_data[IRQ_SOURCES-1:0] = irq_status;
        ADDR_IRQ_ENABLE: read_data[IRQ_SOURCES-1:0] = irq_enable;
        ADDR_IRQ_COAL_COUNT: read_data[15:0] = irq_coal_count_q;
        ADDR_IRQ_COAL_TIME: read_data[23:0] = irq_coal_time_q;
        ADDR_SLOT_BASE_LO: read_data[31:8] = slot_base_lo_q;
        ADDR_SLOT_BASE_HI: read_data = slot_base_hi_q;
        ADDR_RING_BASE_LO: read_data[31:4] = ring_base_lo_q;
        ADDR_RING_BASE_HI: read_data = ring_base_hi_q;
        ADDR_RING_LOG2: read_data[4:0] = ring_log2_q;
        ADDR_PROD_IDX: read_data = prod_idx;
        ADDR_CONS_IDX: read_data = cons_idx_q;
        ADDR_DMA_ERR_SEQ: read_data = dma_err_seq;
        ADDR_EXT_BASE_LO: read_data[31:12] = ext_base_lo_q;
        ADDR_EXT_BASE_HI: read_data = ext_base_hi_q;
        default: read_data = '0;
      endcase
    end
  end

  // Write strobes
  assign write_ctrl       = apb_write && (addr_word == ADDR_CTRL);
  assign write_commit     = apb_write && (addr_word == ADDR_PROFILE_COMMIT);
  assign write_irq_status = apb_write && (addr_word == ADDR_IRQ_STATUS);
  assign write_irq_enable = apb_write && (addr_word == ADDR_IRQ_ENABLE);
  assign write_stat_clear = apb_write && apb_decode_q.stat_clear;

  for (genvar p = 0; p < PROFILES; p++) begin : g_profile_strobe
    assign write_pcode[p] = apb_write && addr_in_profiles && (addr_profile == PROF_IDX_W'(p)) &&
                            (addr_profile_reg == PROFILE_PCODE);
    assign write_psoft[p] = apb_write && addr_in_profiles && (addr_profile == PROF_IDX_W'(p)) &&
                            (addr_profile_reg == PROFILE_PSOFT);
    assign write_pext[p]  = apb_write && addr_in_profiles && (addr_profile == PROF_IDX_W'(p)) &&
                            (addr_profile_reg == PROFILE_PEXT);
    assign write_perase[p] = apb_write && addr_in_profiles && (addr_profile == PROF_IDX_W'(p)) &&
                             (addr_profile_reg == PROFILE_PERASE);
    assign write_ptp[p]    = apb_write && addr_in_profiles && (addr_profile == PROF_IDX_W'(p)) &&
                             (addr_profile_reg == PROFILE_PTP);
  end

  // Control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_in_en_q   <= 1'b0;
      ctrl_enc_en_q  <= 1'b0;
      screen_thr_q   <= SCREEN_THR_RESET;
      watchdog_q     <= WATCHDOG_RESET;
      comb_timeout_q <= COMB_TIMEOUT_RESET;
      commit_index_q <= '0;
      slot_base_lo_q <= '0;
      slot_base_hi_q <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ext_base_lo_q  <= '0;
      ext_base_hi_q  <= '0;
      ring_log2_q    <= RING_LOG2_RESET;
      cons_idx_q     <= '0;
    end else begin
      if (write_ctrl) begin
        ctrl_in_en_q  <= pwdata[CTRL_IN_EN];
        ctrl_enc_en_q <= pwdata[CTRL_ENC_EN];
      end
      if (apb_write && addr_word == ADDR_SCREEN_THR) begin
        screen_thr_q <= pwdata[7:0];
      end
      if (apb_write && addr_word == ADDR_WATCHDOG) begin
        watchdog_q <= pwdata[23:0];
      end
      if (apb_write && addr_word == ADDR_COMB_TIMEOUT) begin
        comb_timeout_q <= pwdata[23:0];
      end
      if (write_commit) begin
        commit_index_q <= pwdata[PROF_IDX_W-1:0];
      end
      if (apb_write && addr_word == ADDR_SLOT_BASE_LO) begin
        slot_base_lo_q <= pwdata[31:8];
      end
      if (apb_write && addr_word == ADDR_SLOT_BASE_HI) begin
        slot_base_hi_q <= pwdata;
      end
      if (apb_write && addr_word == ADDR_RING_BASE_LO) begin
        ring_base_lo_q <= pwdata[31:4];
      end
      if (apb_write && addr_word == ADDR_RING_BASE_HI) begin
        ring_base_hi_q <= pwdata;
      end
      if (apb_write && addr_word == ADDR_EXT_BASE_LO) begin
        ext_base_lo_q <= pwdata[31:12];
      end
      if (apb_write && addr_word == ADDR_EXT_BASE_HI) begin
        ext_base_hi_q <= pwdata;
      end
      if (apb_write && addr_word == ADDR_RING_LOG2) begin
        ring_log2_q <= pwdata[4:0];
      end
      if (apb_write && addr_word == ADDR_CONS_IDX) begin
        cons_idx_q <= pwdata;
      end
    end
  end

  // Flush start. A write while a flush runs is ignored, except that it
  // restarts an output that halted again during the flush.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_start_q <= 1'b0;
    end else begin
      flush_start_q <= write_ctrl && pwdata[CTRL_FLUSH] && (!flush_active || dma_halted)
          && !flush_start_q;
    end
  end

  assign ctrl_in_en         = ctrl_in_en_q;
  assign ctrl_enc_en        = ctrl_enc_en_q;
  assign ctrl_flush_start   = flush_start_q;
  assign screen_thr         = screen_thr_q;
  assign watchdog           = watchdog_q;
  assign comb_timeout       = comb_timeout_q;
  assign slot_base          = {slot_base_hi_q, slot_base_lo_q, 8'h00};
  assign ring_base          = {ring_base_hi_q, ring_base_lo_q, 4'h0};
  assign ext_base           = {ext_base_hi_q, ext_base_lo_q, 12'h000};
  assign ring_log2          = ring_log2_q;
  assign cons_idx           = cons_idx_q;

  // Profile staging, state and compiled table
  assign regs_compile_index = pwdata[PROF_IDX_W-1:0];

  for (genvar p = 0; p < PROFILES; p++) begin : g_profile
    logic load_compiled;

    assign load_compiled = compile_regs_done && (compile_regs_index == PROF_IDX_W'(p));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staging_q[p] <= '0;
      end else begin
        if (write_pcode[p]) begin
          {staging_q[p].k, staging_q[p].n, staging_q[p].fcr, staging_q[p].poly} <= pwdata;
        end
        if (write_psoft[p]) begin
          staging_q[p].depth     <= pwdata[3:0];
          staging_q[p].budget    <= pwdata[18:8];
          staging_q[p].max_list  <= pwdata[22:20];
          staging_q[p].stop_rule <= pwdata[24];
          staging_q[p].overload  <= pwdata[25];
        end
        if (write_pext[p]) begin
          staging_q[p].ext_en <= pwdata[0];
          staging_q[p].beta   <= pwdata[14:8];
        end
        if (write_perase[p]) begin
          staging_q[p].erase_en  <= pwdata[0];
          staging_q[p].erase_max <= pwdata[13:8];
        end
        if (write_ptp[p]) begin
          staging_q[p].tp_eta <= pwdata[TP_ETA_W-1:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prof_state_q[p] <= PROF_INVALID;
        reject_q[p]     <= REJECT_NONE;
      end else begin
        if (write_commit && regs_compile_index == PROF_IDX_W'(p)) begin
          prof_state_q[p] <= PROF_COMPILING;
        end else if (load_compiled) begin
          prof_state_q[p] <= (compile_regs_reject == REJECT_NONE) ? PROF_VALID : PROF_INVALID;
          reject_q[p]     <= compile_regs_reject;
        end
      end
    end

    // The compiled entry is only read while the state says valid, so it needs no reset
    always_ff @(posedge clk) begin
      if (load_compiled && compile_regs_reject == REJECT_NONE) begin
        prof_table_q[p] <= compile_regs_entry;
        prof_gen_q[p]   <= compile_regs_gen;
      end
    end
  end

  assign prof_table = prof_table_q;
  assign prof_state = prof_state_q;
  assign prof_gen   = prof_gen_q;

  cbt_profile_compile u_profile_compile (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_compile_commit(write_commit),
      .regs_compile_index (regs_compile_index),
      .regs_compile_user  (staging_q[regs_compile_index]),
      .compile_regs_busy  (compile_regs_busy),
      .compile_regs_done  (compile_regs_done),
      .compile_regs_index (compile_regs_index),
      .compile_regs_reject(compile_regs_reject),
      .compile_regs_entry (compile_regs_entry),
      .compile_regs_gen   (compile_regs_gen)
  );

  // Interrupt coalescing registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_coal_count_q <= IRQ_COAL_COUNT_RESET;
      irq_coal_time_q  <= IRQ_COAL_TIME_RESET;
    end else begin
      if (apb_write && addr_word == ADDR_IRQ_COAL_COUNT) begin
        irq_coal_count_q <= pwdata[15:0];
      end
      if (apb_write && addr_word == ADDR_IRQ_COAL_TIME) begin
        irq_coal_time_q <= pwdata[23:0];
      end
    end
  end

  cbt_stats u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .stat_events(stat_events),
      .clear      (write_stat_clear),
      .read_index (addr_stat),
      .read_data  (stat_read_data)
  );

  always_comb begin
    irq_all_events                   = irq_events;
    irq_all_events[IRQ_COMPILE_DONE] = irq_events[IRQ_COMPILE_DONE] || compile_regs_done;
  end

  cbt_irq u_irq (
      .clk              (clk),
      .rst_n            (rst_n),
      .irq_events       (irq_all_events),
      .coal_count       (irq_coal_count_q),
      .coal_time        (irq_coal_time_q),
      .status_clear_en  (write_irq_status),
      .status_clear_mask(pwdata[IRQ_SOURCES-1:0]),
      .enable_write_en  (write_irq_enable),
      .enable_write_data(pwdata[IRQ_SOURCES-1:0]),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .irq              (irq)
  );

endmodule
