// Systematic RS encoder over the compiled profiles. The first byte of a
// message snapshots its profile, and each message byte then passes through a
// one-entry input stage into a 32-stage LFSR whose top (x^(nk-1)) coefficient
// is kept in a separate flop, so the feedback is one XOR and the generator
// needs no alignment to nk. After byte k (or zero fill after an early tlast)
// the remainder is shifted out. The input opens during the last parity byte
// only, which keeps the output gapless without taking the next message in early.
module cbt_encoder
  import cbt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enc_en,
    input  logic                          s_axis_enc_tvalid,
    output logic                          s_axis_enc_tready,
    input  logic        [      SYM_W-1:0] s_axis_enc_tdata,
    input  logic        [ENC_TUSER_W-1:0] s_axis_enc_tuser,
    input  logic                          s_axis_enc_tlast,
    output logic                          m_axis_enc_tvalid,
    input  logic                          m_axis_enc_tready,
    output logic        [      SYM_W-1:0] m_axis_enc_tdata,
    output logic                          m_axis_enc_tlast,
    input  prof_snap_t  [   PROFILES-1:0] prof_table,
    input  prof_state_e [   PROFILES-1:0] prof_state,
    input  gen_poly_t   [   PROFILES-1:0] prof_gen,
    output logic                          enc_length_error,
    output logic                          enc_invalid_profile
);

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_MSG,
    IN_DROP
  } in_state_e;

  typedef enum logic [1:0] {
    CORE_MSG,
    CORE_PAD,
    CORE_PARITY
  } core_phase_e;

  localparam logic [POS_W-1:0] COUNT_ONE = 8'd1;

  // Input side
  in_state_e                           in_state_q;
  logic        [ POS_W-1:0]            in_left_q;
  logic                                in_accept;
  logic                                in_first;
  logic                                in_hold;
  logic                                in_window;
  logic                                in_forward;
  logic                                in_invalid;
  logic        [ POS_W-1:0]            in_left_after;
  logic                                in_closes;
  logic                                in_overrun;
  logic                                in_early;
  prof_state_e                         first_state;
  prof_snap_t                          first_entry;
  gen_poly_t                           first_gen;
  logic        [NK_MAX-1:0]            first_sel;
  gf_t                                 first_gtop;
  logic                                unused_entry_fields;

  // Input stage
  logic                                s0_valid_q;
  logic        [ SYM_W-1:0]            s0_data_q;
  logic                                s0_closes_q;
  logic        [ POS_W-1:0]            s0_pad_q;
  logic                                s0_consume;

  // Codeword snapshot
  gf_red_t                             snap_red_q;
  gen_poly_t                           snap_gen_q;
  gf_t                                 snap_gtop_q;
  logic        [NK_MAX-1:0]            snap_sel_q;
  logic        [  NK_W-1:0]            snap_nk_q;

  // Core and LFSR
  core_phase_e                         phase_q;
  logic        [ POS_W-1:0]            count_q;
  logic        [NK_MAX-1:0][SYM_W-1:0] par_q;
  gf_t                                 top_q;
  gf_t                                 lfsr_feedback;
  logic        [NK_MAX-1:0][SYM_W-1:0] lfsr_products;
  gf_t                                 lfsr_top_product;
  gf_t                                 lfsr_below_top;
  logic                                core_valid;
  logic                                core_ready;
  logic                                core_step;
  logic                                core_msg_step;
  logic                                core_shift_step;
  logic                                core_last_parity;
  gf_t                                 core_data;

  // Events
  logic                                length_error_q;
  logic                                invalid_profile_q;

  // First-byte lookup
  assign first_state = prof_state[s_axis_enc_tuser];
  assign first_entry = prof_table[s_axis_enc_tuser];
  assign first_gen = prof_gen[s_axis_enc_tuser];

  // Only k, nk and the reduction constants matter here
  assign unused_entry_fields = ^first_entry;

  always_comb begin
    first_gtop = '0;
    for (int unsigned j = 0; j < NK_MAX; j++) begin
      first_sel[j] = (first_entry.nk == NK_W'(j + 2));
      if (first_entry.nk == NK_W'(j + 1)) begin
        first_gtop = first_gen[j];
      end
    end
  end

  // Input handshake
  assign core_last_parity = (phase_q == CORE_PARITY) && (count_q == COUNT_ONE) && core_ready;
  assign s0_consume = (phase_q == CORE_MSG) && s0_valid_q && core_ready;
  assign in_window        = ((phase_q == CORE_MSG) && (!s0_valid_q || (s0_consume && !s0_closes_q))) ||
                            core_last_parity;
  assign in_first = (in_state_q == IN_IDLE);
  assign in_hold = in_first && (first_state == PROF_COMPILING);
  assign s_axis_enc_tready = enc_en && in_window && !in_hold;
  assign in_accept = s_axis_enc_tvalid && s_axis_enc_tready;

  assign in_invalid = in_first && (first_state != PROF_VALID);
  assign in_forward = in_accept && (in_state_q == IN_MSG || (in_first && !in_invalid));
  assign in_left_after = (in_first ? first_entry.user.k : in_left_q) - 1'b1;
  assign in_closes = s_axis_enc_tlast || (in_left_after == '0);
  assign in_overrun = !s_axis_enc_tlast && (in_left_after == '0);
  assign in_early = s_axis_enc_tlast && (in_left_after != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q <= IN_IDLE;
    end else if (in_accept) begin
      case (in_state_q)
        IN_IDLE, IN_MSG: begin
          if (in_invalid || in_overrun) begin
            in_state_q <= s_axis_enc_tlast ? IN_IDLE : IN_DROP;
          end else begin
            in_state_q <= in_closes ? IN_IDLE : IN_MSG;
          end
        end
        IN_DROP: begin
          if (s_axis_enc_tlast) begin
            in_state_q <= IN_IDLE;
          end
        end
        default: in_state_q <= IN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (in_forward) begin
      in_left_q <= in_left_after;
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_error_q    <= 1'b0;
      invalid_profile_q <= 1'b0;
    end else begin
      length_error_q    <= in_forward && (in_early || in_overrun);
      invalid_profile_q <= in_accept && in_invalid;
    end
  end

  assign enc_length_error    = length_error_q;
  assign enc_invalid_profile = invalid_profile_q;

  // Snapshot on the first byte
  always_ff @(posedge clk) begin
    if (in_forward && in_first) begin
      snap_red_q  <= first_entry.red;
      snap_gen_q  <= first_gen;
      snap_gtop_q <= first_gtop;
      snap_sel_q  <= first_sel;
      snap_nk_q   <= first_entry.nk;
    end
  end

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else if (in_forward || s0_consume) begin
      s0_valid_q <= in_forward;
    end
  end

  always_ff @(posedge clk) begin
    if (in_forward) begin
      s0_data_q   <= s_axis_enc_tdata;
      s0_closes_q <= in_closes;
      s0_pad_q    <= in_early ? in_left_after : '0;
    end
  end

  // Core sequencing
  assign core_valid      = (phase_q == CORE_MSG) ? s0_valid_q : 1'b1;
  assign core_step       = core_valid && core_ready;
  assign core_msg_step   = s0_consume || ((phase_q == CORE_PAD) && core_ready);
  assign core_shift_step = (phase_q == CORE_PARITY) && core_ready;
  assign core_data       = (phase_q == CORE_MSG) ? s0_data_q : (phase_q == CORE_PAD) ? '0 : top_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= CORE_MSG;
      count_q <= '0;
    end else if (core_step) begin
      case (phase_q)
        CORE_MSG: begin
          if (s0_closes_q) begin
            phase_q <= (s0_pad_q != '0) ? CORE_PAD : CORE_PARITY;
            count_q <= (s0_pad_q != '0) ? s0_pad_q : POS_W'(snap_nk_q);
          end
        end
        CORE_PAD: begin
          if (count_q == COUNT_ONE) begin
            phase_q <= CORE_PARITY;
            count_q <= POS_W'(snap_nk_q);
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        CORE_PARITY: begin
          if (count_q == COUNT_ONE) begin
            phase_q <= CORE_MSG;
          end
          count_q <= count_q - 1'b1;
        end
        default: phase_q <= CORE_MSG;
      endcase
    end
  end

  // LFSR: one XOR of feedback, then a multiply-accumulate per stage
  assign lfsr_feedback = ((phase_q == CORE_MSG) ? s0_data_q : '0) ^ top_q;

  for (genvar j = 0; j < NK_MAX; j++) begin : g_lfsr_mul
    cbt_gf_mul u_gf_mul (
        .a_in       (snap_gen_q[j]),
        .b_in       (lfsr_feedback),
        .red_in     (snap_red_q),
        .product_out(lfsr_products[j])
    );
  end

  cbt_gf_mul u_gf_mul_top (
      .a_in       (snap_gtop_q),
      .b_in       (lfsr_feedback),
      .red_in     (snap_red_q),
      .product_out(lfsr_top_product)
  );

  always_comb begin
    lfsr_below_top = '0;
    for (int unsigned j = 0; j < NK_MAX; j++) begin
      lfsr_below_top |= par_q[j] & {SYM_W{snap_sel_q[j]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_q <= '0;
      top_q <= '0;
    end else if (core_msg_step) begin
      par_q[0] <= lfsr_products[0];
      for (int unsigned j = 1; j < NK_MAX; j++) begin
        par_q[j] <= par_q[j-1] ^ lfsr_products[j];
      end
      top_q <= lfsr_below_top ^ lfsr_top_product;
    end else if (core_shift_step) begin
      // The last parity byte leaves the registers clear for the next nk
      if (count_q == COUNT_ONE) begin
        par_q <= '0;
        top_q <= '0;
      end else begin
        par_q <= {par_q[NK_MAX-2:0], 8'h00};
        top_q <= lfsr_below_top;
      end
    end
  end

  // Output register
  cbt_reg_slice #(
      .WIDTH(SYM_W + 1)
  ) u_out_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (core_valid),
      .in_ready (core_ready),
      .in_data  ({(phase_q == CORE_PARITY) && (count_q == COUNT_ONE), core_data}),
      .out_valid(m_axis_enc_tvalid),
      .out_ready(m_axis_enc_tready),
      .out_data ({m_axis_enc_tlast, m_axis_enc_tdata})
  );

endmodule
