// Profile compiler. A commit snapshots one profile's user fields and checks
// the length and depth rules in one cycle. It then walks x^0 .. x^255 with one
// shift-and-reduce per cycle, which proves the field polynomial primitive and
// picks up the reduction constants, alpha^FCR, alpha^(1-FCR) and alpha^(N-1).
// Rules 7 to 9 are decided in the walk's last cycle, rule 9 from an
// N - ERASE_MAX that the check cycle registers. An accepted profile gets its
// generator one root per cycle, and the whole entry is handed to the register
// block in one pulse.
module cbt_profile_compile
  import cbt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        regs_compile_commit,
    input  logic       [PROF_IDX_W-1:0] regs_compile_index,
    input  prof_user_t                  regs_compile_user,
    output logic                        compile_regs_busy,
    output logic                        compile_regs_done,
    output logic       [PROF_IDX_W-1:0] compile_regs_index,
    output reject_e                     compile_regs_reject,
    output prof_snap_t                  compile_regs_entry,
    output gen_poly_t                   compile_regs_gen
);

  typedef enum logic [2:0] {
    COMPILE_IDLE,
    COMPILE_CHECK,
    COMPILE_SWEEP,
    COMPILE_GEN,
    COMPILE_DONE
  } compile_state_e;

  localparam logic [SYM_W-1:0] LAST_STEP = 8'd255;
  localparam logic [SYM_W-1:0] ORDER_15 = 8'd15;
  localparam logic [SYM_W-1:0] ORDER_51 = 8'd51;
  localparam logic [SYM_W-1:0] ORDER_85 = 8'd85;
  localparam logic [SYM_W-1:0] NK_LIMIT = 8'(NK_MAX);
  localparam logic [DEPTH_W-1:0] DEPTH_LIMIT = DEPTH_W'(DEPTH_MAX);
  localparam logic [LIST_W-1:0] LIST_LIMIT = LIST_W'(LIST_MAX);
  localparam logic [TP_ETA_W-1:0] TP_ETA_LIMIT = TP_ETA_W'(4);
  localparam gf_t GF_ONE = 8'h01;

  compile_state_e                             state_q;
  prof_user_t                                 user_q;
  logic           [PROF_IDX_W-1:0]            index_q;
  reject_e                                    reject_q;
  logic           [      NK_W-1:0]            nk_q;
  logic           [     SYM_W-1:0]            exp_1mfcr_q;
  logic           [     POS_W-1:0]            tp_room_q;

  // Walk over the powers of x
  logic           [     SYM_W-1:0]            step_q;
  gf_t                                        power_q;
  logic                                       order_fail_q;
  gf_red_t                                    red_q;
  gf_t                                        alpha_fcr_q;
  gf_t                                        alpha_1mfcr_q;
  gf_t                                        alpha_top_q;
  gf_t                                        alpha_fcr_d;

  // Generator build, one root per cycle
  logic           [      NK_W-1:0]            gen_step_q;
  gf_t                                        root_q;
  logic           [      NK_MAX:0][SYM_W-1:0] gen_q;
  logic           [    NK_MAX-1:0][SYM_W-1:0] gen_products;
  logic           [    NK_MAX-1:0][SYM_W-1:0] roots_q;

  // Rule checks on the snapshot
  logic           [     SYM_W-1:0]            nk_wide;
  reject_e                                    length_reject;
  logic                                       walk_fail;
  logic                                       erase_fail;
  logic           [     POS_W-1:0]            tp_room;
  logic                                       tp_eta_fail;

  function automatic gf_t xtime_f(input gf_t value, input gf_t poly);
    return {value[SYM_W-2:0], 1'b0} ^ (value[SYM_W-1] ? poly : '0);
  endfunction

  assign nk_wide = user_q.n - user_q.k;

  // Rule 8 holds whatever ERASE_EN is
  assign erase_fail = (SYM_W'(user_q.erase_max) + 8'd2) > SYM_W'(nk_q);

  // Rule 9. N - ERASE_MAX wraps when ERASE_MAX > N, but rule 8 rejects such
  // a profile first, so a wrapped value never decides a result.
  assign tp_room = user_q.erase_en ? user_q.n - POS_W'(user_q.erase_max) : user_q.n;
  assign tp_eta_fail = (user_q.tp_eta > TP_ETA_LIMIT) || (POS_W'(user_q.tp_eta) > tp_room_q);

  always_comb begin
    length_reject = REJECT_NONE;
    if (user_q.n < 8'd2) begin
      length_reject = REJECT_N_RANGE;
    end else if (user_q.n[0] != user_q.k[0]) begin
      length_reject = REJECT_NK_ODD;
    end else if (!(user_q.k < user_q.n) || nk_wide < 8'd2 || nk_wide > NK_LIMIT) begin
      length_reject = REJECT_NK_RANGE;
    end else if (user_q.k == '0) begin
      length_reject = REJECT_K_ZERO;
    end else if (user_q.depth == '0 || user_q.depth > DEPTH_LIMIT) begin
      length_reject = REJECT_DEPTH;
    end else if (!user_q.poly[0]) begin
      length_reject = REJECT_POLY;
    end
  end

  // x has order 255 only if no proper divisor of 255 already gives one
  assign walk_fail   = order_fail_q || (power_q != GF_ONE);
  assign alpha_fcr_d = (step_q == user_q.fcr) ? power_q : alpha_fcr_q;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= COMPILE_IDLE;
      reject_q <= REJECT_NONE;
    end else begin
      case (state_q)
        COMPILE_IDLE: begin
          if (regs_compile_commit) begin
            state_q <= COMPILE_CHECK;
          end
        end
        COMPILE_CHECK: begin
          reject_q <= length_reject;
          state_q  <= (length_reject == REJECT_NONE) ? COMPILE_SWEEP : COMPILE_DONE;
        end
        COMPILE_SWEEP: begin
          if (step_q == LAST_STEP) begin
            if (walk_fail) begin
              reject_q <= REJECT_POLY;
              state_q  <= COMPILE_DONE;
            end else if (user_q.max_list > LIST_LIMIT) begin
              reject_q <= REJECT_LIST;
              state_q  <= COMPILE_DONE;
            end else if (erase_fail) begin
              reject_q <= REJECT_ERASE_MAX;
              state_q  <= COMPILE_DONE;
            end else if (tp_eta_fail) begin
              reject_q <= REJECT_TP_ETA;
              state_q  <= COMPILE_DONE;
            end else begin
              state_q <= COMPILE_GEN;
            end
          end
        end
        COMPILE_GEN: begin
          if (gen_step_q == nk_q - 1'b1) begin
            state_q <= COMPILE_DONE;
          end
        end
        COMPILE_DONE: begin
          state_q <= COMPILE_IDLE;
        end
        default: begin
          state_q <= COMPILE_IDLE;
        end
      endcase
    end
  end

  // Snapshot of the committed fields
  always_ff @(posedge clk) begin
    if (state_q == COMPILE_IDLE && regs_compile_commit) begin
      user_q  <= regs_compile_user;
      index_q <= regs_compile_index;
    end
  end

  // Walk state
  always_ff @(posedge clk) begin
    if (state_q == COMPILE_CHECK) begin
      step_q        <= '0;
      power_q       <= GF_ONE;
      order_fail_q  <= 1'b0;
      nk_q          <= nk_wide[NK_W-1:0];
      tp_room_q     <= tp_room;
      exp_1mfcr_q   <= (user_q.fcr <= 8'd1) ? 8'd1 - user_q.fcr : 8'd0 - user_q.fcr;
      alpha_fcr_q   <= GF_ONE;
      alpha_1mfcr_q <= GF_ONE;
      alpha_top_q   <= GF_ONE;
    end else if (state_q == COMPILE_SWEEP) begin
      step_q      <= step_q + 1'b1;
      power_q     <= xtime_f(power_q, user_q.poly);
      alpha_fcr_q <= alpha_fcr_d;
      if (step_q == exp_1mfcr_q) begin
        alpha_1mfcr_q <= power_q;
      end
      if (step_q == user_q.n - 1'b1) begin
        alpha_top_q <= power_q;
      end
      if ((step_q == ORDER_15 || step_q == ORDER_51 || step_q == ORDER_85) && power_q == GF_ONE) begin
        order_fail_q <= 1'b1;
      end
    end
  end

  // red[i] = x^(8+i), taken as the walk passes it
  for (genvar i = 0; i < RED_CONSTS; i++) begin : g_red
    always_ff @(posedge clk) begin
      if (state_q == COMPILE_SWEEP && step_q == 8'(SYM_W + i)) begin
        red_q[i] <= power_q;
      end
    end
  end

  // Generator: g <- g * (x - root), root <- root * x
  for (genvar j = 0; j < NK_MAX; j++) begin : g_gen_mul
    cbt_gf_mul u_gf_mul (
        .a_in       (gen_q[j]),
        .b_in       (root_q),
        .red_in     (red_q),
        .product_out(gen_products[j])
    );
  end

  always_ff @(posedge clk) begin
    if (state_q == COMPILE_SWEEP) begin
      gen_step_q <= '0;
      root_q     <= alpha_fcr_d;
      gen_q      <= {{NK_MAX{8'h00}}, GF_ONE};
      roots_q    <= '0;
    end else if (state_q == COMPILE_GEN) begin
      gen_step_q          <= gen_step_q + 1'b1;
      root_q              <= xtime_f(root_q, user_q.poly);
      roots_q[gen_step_q] <= root_q;
      gen_q[0]            <= gen_products[0];
      for (int unsigned j = 1; j < NK_MAX; j++) begin
        gen_q[j] <= gen_q[j-1] ^ gen_products[j];
      end
      gen_q[NK_MAX] <= gen_q[NK_MAX-1];
    end
  end

  // Result
  always_comb begin
    compile_regs_entry.user        = user_q;
    compile_regs_entry.index       = index_q;
    compile_regs_entry.red         = red_q;
    compile_regs_entry.alpha_fcr   = alpha_fcr_q;
    compile_regs_entry.alpha_1mfcr = alpha_1mfcr_q;
    compile_regs_entry.alpha_top   = alpha_top_q;
    compile_regs_entry.nk          = nk_q;
    compile_regs_entry.t           = nk_q[NK_W-1:1];
    compile_regs_entry.roots       = roots_q;
    for (int unsigned j = 0; j < NK_MAX; j++) begin
      compile_regs_gen[j] = (NK_W'(j) < nk_q) ? gen_q[j] : '0;
    end
  end

  assign compile_regs_busy   = (state_q != COMPILE_IDLE);
  assign compile_regs_done   = (state_q == COMPILE_DONE);
  assign compile_regs_index  = index_q;
  assign compile_regs_reject = reject_q;

endmodule
