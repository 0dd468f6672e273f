// Roth-Ruckenstein factorizer on the reversed interpolation polynomial, to nk
// series terms. We find the x-degree D by a scan from the top block, load the
// top columns of Q_rev into the root bank and walk the tree depth first with
// roots in ascending order, so the series come out in lexicographic order.
// Each node shifts its polynomial column by column into the other bank of a
// ping-pong pair. The root's shift by zero only offsets its rows, so depth one
// reads the root bank directly. Only the chosen root of every level and a flag
// for a further root are kept, so a backtrack replays the shifts from there.
module cbt_factor
  import cbt_pkg::*;
  import cbt_factor_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             ctrl_factor_valid,
    output logic                             ctrl_factor_ready,
    input  factor_cmd_t                      ctrl_factor_cmd,
    output logic                             factor_poly_rd_en,
    output poly_addr_t                       factor_poly_rd_addr,
    input  coeff_block_t                     poly_factor_rd_data,
    output logic                             factor_select_valid,
    input  logic                             factor_select_ready,
    output factor_series_t                   factor_select_series,
    output logic           [ROW_COUNT_W-1:0] parity_errors,
    input  logic                             clear
);

  localparam int unsigned ROOT_BANK = 2;
  localparam int unsigned TOP_ROW = COMPONENTS - 1;
  localparam int unsigned ADDR_SUM_W = COLUMN_W + 2;

  typedef enum logic [3:0] {
    FACTOR_IDLE        = 4'd0,
    FACTOR_SCAN_READ   = 4'd1,
    FACTOR_SCAN_CHECK  = 4'd2,
    FACTOR_LOAD_READ   = 4'd3,
    FACTOR_LOAD_WAIT   = 4'd4,
    FACTOR_LOAD_WRITE  = 4'd5,
    FACTOR_ROOT        = 4'd6,
    FACTOR_SHIFT       = 4'd7,
    FACTOR_SEARCH_WAIT = 4'd8,
    FACTOR_EMIT        = 4'd9,
    FACTOR_BACK        = 4'd10,
    FACTOR_END         = 4'd11,
    FACTOR_SHIFT_NEXT  = 4'd12
  } factor_state_e;

  factor_state_e                                                 state_q;
  factor_cmd_t                                                   cmd_q;
  logic                                                          accept;

  // Scan and load
  logic          [  COMPONENT_W-1:0]                             component_q;
  logic          [ POLY_BLOCK_W-1:0]                             block_q;
  logic                                                          scan_found_q;
  logic          [BLOCK_COEFF_W-1:0]                             scan_top_q;
  logic                                                          block_nonzero;
  logic          [BLOCK_COEFF_W-1:0]                             block_top;
  logic          [     DEGREE_W-1:0]                             degree_q;
  coeff_block_t                                                  hold_q;
  logic          [     COLUMN_W-1:0]                             load_column_q;
  logic signed   [   DEGREE_W+1-1:0]                             load_degree;
  logic                                                          load_last_column;
  logic                                                          root_constant_zero_q;
  logic          [   COMPONENTS-1:0][ COMPONENTS-1:0][SYM_W-1:0] root_low_q;
  logic          [     COLUMN_W-1:0]                             root_strip;
  z_coeffs_t                                                     root_child;
  logic          [     COLUMN_W-1:0]                             depth_one_window;
  logic                                                          back_replay;
  logic                                                          back_search;

  // Tree walk
  logic          [      LEVEL_W-1:0]                             level_q;
  logic          [      LEVEL_W-1:0]                             target_q;
  logic          [      LEVEL_W-1:0]                             child_level;
  logic          [     COLUMN_W-1:0]                             window_q;
  logic          [     COLUMN_W-1:0]                             root_window;
  logic          [       LEVELS-1:0][      SYM_W-1:0]            chosen_q;
  logic          [       LEVELS-1:0]                             more_q;
  logic          [       LEVELS-1:0]                             more_live;
  logic                                                          back_found;
  logic          [      LEVEL_W-1:0]                             back_level;
  logic          [        SYM_W-1:0]                             back_chosen;
  logic          [      BOUND_W-1:0]                             bound_q;
  logic          [       LIST_W-1:0]                             count_q;
  logic                                                          parity_seen_q;

  // Node decision, in the cycle the search of the node ends
  logic                                                          decide;

  // Shift pipeline
  gf_t                                                           gamma_q;
  gf_t                                                           gamma_sq_q;
  gf_t                                                           gamma_cube_q;
  gf_t                                                           gamma_fourth_q;
  gf_t                                                           gamma_next;
  logic                                                          gamma_load;
  logic          [      STRIP_W-1:0]                             strip_q;
  logic                                                          shift_start;
  logic                                                          pass_end;
  logic                                                          shift_issue_q;
  logic          [     COLUMN_W-1:0]                             shift_column_q;
  logic                                                          read_valid_q;
  logic          [     COLUMN_W-1:0]                             read_column_q;
  logic          [   COMPONENTS-1:0]                             read_zero_q;
  logic          [   COMPONENTS-1:0]                             read_zero;
  logic                                                          mix_valid_q;
  logic          [     COLUMN_W-1:0]                             mix_column_q;
  z_coeffs_t                                                     mix_plain_q;
  logic          [              5:0][      SYM_W-1:0]            mix_product_q;
  z_coeffs_t                                                     shifted;
  logic                                                          shift_busy;
  logic          [     COLUMN_W-1:0]                             strip_run_q;
  logic          [     COLUMN_W-1:0]                             strip_here;
  logic                                                          strip_here_valid;
  logic          [   COMPONENTS-1:0][ COMPONENTS-1:0][SYM_W-1:0] capture_q;
  logic                                                          capture_ready_q;
  z_coeffs_t                                                     child_coeffs;

  // Node RAMs, one per z power
  logic          [   COMPONENTS-1:0]                             ram_write_enable;
  logic          [   COMPONENTS-1:0][NODE_ADDR_W-1:0]            ram_write_address;
  z_coeffs_t                                                     ram_write_data;
  logic          [   COMPONENTS-1:0]                             ram_read_enable;
  logic          [   COMPONENTS-1:0][NODE_ADDR_W-1:0]            ram_read_address;
  logic          [   COMPONENTS-1:0][NODE_ADDR_W-1:0]            read_address_q;
  logic          [   COMPONENTS-1:0][NODE_ADDR_W-1:0]            read_start;
  logic          [   COMPONENTS-1:0][NODE_ADDR_W-1:0]            root_read_start_q;
  z_coeffs_t                                                     ram_read_data;
  logic          [   COMPONENTS-1:0]                             ram_parity_error;
  logic          [        BANKS-1:0][NODE_ADDR_W-1:0]            bank_base;

  // Root search
  logic                                                          search_start;
  logic                                                          search_pending_q;
  logic                                                          search_busy;
  logic                                                          search_first_valid;
  gf_t                                                           search_first;
  logic                                                          search_second_valid;
  logic                                                          search_done;
  z_coeffs_t                                                     search_coeffs_q;
  z_coeffs_t                                                     search_coeffs;
  logic          [      BOUND_W-1:0]                             search_bound;

  assign ctrl_factor_ready = (state_q == FACTOR_IDLE);
  assign accept            = ctrl_factor_valid && ctrl_factor_ready;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_base[bank] = NODE_ADDR_W'(bank * WINDOW_MAX);
    end
  end

  // Scan of one block for its top nonzero coefficient
  always_comb begin
    block_nonzero = 1'b0;
    block_top     = '0;
    for (int unsigned coeff = 0; coeff < BLOCK_COEFFS; coeff++) begin
      if (poly_factor_rd_data[coeff] != '0) begin
        block_nonzero = 1'b1;
        block_top     = BLOCK_COEFF_W'(coeff);
      end
    end
  end

  assign root_window      = COLUMN_W'(1) + COLUMN_W'(cmd_q.top_component) * COLUMN_W'(cmd_q.nk);
  assign load_degree      = $signed({1'b0, degree_q}) - $signed({1'b0, load_column_q});
  assign load_last_column = (load_column_q == root_window - 1'b1);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FACTOR_IDLE;
    end else if (clear) begin
      state_q <= FACTOR_IDLE;
    end else begin
      case (state_q)
        FACTOR_IDLE: begin
          if (accept) begin
            state_q <= FACTOR_SCAN_READ;
          end
        end
        FACTOR_SCAN_READ: begin
          state_q <= FACTOR_SCAN_CHECK;
        end
        FACTOR_SCAN_CHECK: begin
          if (component_q != cmd_q.top_component) begin
            state_q <= FACTOR_SCAN_READ;
          end else if (scan_found_q || block_nonzero) begin
            state_q <= FACTOR_LOAD_READ;
          end else if (block_q == '0) begin
            state_q <= FACTOR_END;
          end else begin
            state_q <= FACTOR_SCAN_READ;
          end
        end
        FACTOR_LOAD_READ: begin
          state_q <= FACTOR_LOAD_WAIT;
        end
        FACTOR_LOAD_WAIT: begin
          state_q <= FACTOR_LOAD_WRITE;
        end
        FACTOR_LOAD_WRITE: begin
          if (load_last_column) begin
            if (component_q == cmd_q.top_component) begin
              state_q <= FACTOR_ROOT;
            end else begin
              state_q <= FACTOR_LOAD_READ;
            end
          end else if (load_degree > 0 && load_degree[BLOCK_COEFF_W-1:0] == '0) begin
            state_q <= FACTOR_LOAD_READ;
          end
        end
        FACTOR_ROOT: begin
          state_q <= root_constant_zero_q ? FACTOR_SEARCH_WAIT : FACTOR_END;
        end
        FACTOR_SHIFT: begin
          if (pass_end) begin
            state_q <= (level_q + 1'b1 == target_q) ? FACTOR_SEARCH_WAIT : FACTOR_SHIFT_NEXT;
          end
        end
        FACTOR_SHIFT_NEXT: begin
          state_q <= FACTOR_SHIFT;
        end
        FACTOR_SEARCH_WAIT: begin
          if (search_done) begin
            if (!search_first_valid) begin
              state_q <= FACTOR_BACK;
            end else if (level_q == cmd_q.nk) begin
              state_q <= FACTOR_EMIT;
            end else begin
              state_q <= FACTOR_SHIFT;
            end
          end
        end
        FACTOR_EMIT: begin
          if (factor_select_ready) begin
            state_q <= FACTOR_BACK;
          end
        end
        FACTOR_BACK: begin
          if (!back_found) begin
            state_q <= FACTOR_END;
          end else if (back_search) begin
            state_q <= FACTOR_SEARCH_WAIT;
          end else begin
            state_q <= FACTOR_SHIFT;
          end
        end
        FACTOR_END: begin
          if (factor_select_ready) begin
            state_q <= FACTOR_IDLE;
          end
        end
        default: begin
          state_q <= FACTOR_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cmd_q <= ctrl_factor_cmd;
    end
  end

  // Scan from the top block down, every component of a block in turn
  always_ff @(posedge clk) begin
    if (accept) begin
      component_q  <= '0;
      block_q      <= POLY_BLOCK_W'(POLY_BLOCKS - 1);
      scan_found_q <= 1'b0;
      scan_top_q   <= '0;
    end else if (state_q == FACTOR_SCAN_CHECK) begin
      if (block_nonzero && (!scan_found_q || block_top > scan_top_q)) begin
        scan_top_q <= block_top;
      end
      scan_found_q <= scan_found_q || block_nonzero;
      if (component_q != cmd_q.top_component) begin
        component_q <= component_q + 1'b1;
      end else begin
        component_q <= '0;
        if (!(scan_found_q || block_nonzero)) begin
          block_q <= block_q - 1'b1;
        end
      end
    end else if (state_q == FACTOR_LOAD_WRITE && load_last_column) begin
      component_q <= component_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FACTOR_SCAN_CHECK && component_q == cmd_q.top_component) begin
      degree_q <= {
        block_q,
        (block_nonzero && (!scan_found_q || block_top > scan_top_q)) ? block_top : scan_top_q
      };
    end
  end

  // Load of the root bank, column c holding coefficient D - c
  always_ff @(posedge clk) begin
    if (state_q == FACTOR_SCAN_CHECK) begin
      load_column_q <= '0;
    end else if (state_q == FACTOR_LOAD_WRITE) begin
      load_column_q <= load_last_column ? '0 : load_column_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FACTOR_LOAD_WAIT) begin
      hold_q <= poly_factor_rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      root_low_q <= '0;
    end else if (state_q == FACTOR_LOAD_WRITE && load_column_q < COLUMN_W'(COMPONENTS)) begin
      for (int unsigned row = 0; row < COMPONENTS; row++) begin
        if (component_q == COMPONENT_W'(row)) begin
          root_low_q[load_column_q[COMPONENT_W-1:0]][row] <= ram_write_data[row];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FACTOR_LOAD_WRITE && component_q == '0 && load_column_q == '0) begin
      root_constant_zero_q <= hold_q[degree_q[BLOCK_COEFF_W-1:0]] == '0;
    end
  end

  always_comb begin
    factor_poly_rd_en = (state_q == FACTOR_SCAN_READ) || (state_q == FACTOR_LOAD_READ);
    factor_poly_rd_addr.component = component_q;
    factor_poly_rd_addr.block     = (state_q == FACTOR_LOAD_READ) ?
        load_degree[DEGREE_W-1:BLOCK_COEFF_W] : block_q;
  end

  // Further roots below the current level, deepest first
  always_comb begin
    more_live   = '0;
    back_found  = 1'b0;
    back_level  = '0;
    back_chosen = chosen_q[0];
    for (int unsigned level = 0; level < LEVELS; level++) begin
      more_live[level] = more_q[level] && (LEVEL_W'(level) <= level_q);
      if (more_live[level]) begin
        back_found  = 1'b1;
        back_level  = LEVEL_W'(level);
        back_chosen = chosen_q[level];
      end
    end
  end

  // The root follows only gamma = 0, whose shift leaves row j of the root
  // offset by j. Its strip and the depth-one P(0, z) come from the low columns
  // seen during the load.
  always_comb begin
    root_strip = '1;
    for (int column = COMPONENTS - 1; column >= 0; column--) begin
      for (int row = COMPONENTS - 1; row >= 0; row--) begin
        if (root_low_q[column][row] != '0 && COLUMN_W'(column + row) < root_strip) begin
          root_strip = COLUMN_W'(column + row);
        end
      end
    end
    for (int unsigned row = 0; row < COMPONENTS; row++) begin
      root_child[row] = '0;
      for (int unsigned column = 0; column < COMPONENTS; column++) begin
        if (32'(root_strip) == column + row) begin
          root_child[row] = root_low_q[column][row];
        end
      end
    end
  end

  assign depth_one_window = root_window - COLUMN_W'(cmd_q.top_component);
  assign back_search      = back_found && (back_level == level_q || back_level == LEVEL_W'(1));
  assign back_replay      = back_found && back_level != level_q;

  // Tree walk
  always_ff @(posedge clk) begin
    if (state_q == FACTOR_ROOT || (state_q == FACTOR_BACK && back_replay)) begin
      level_q  <= LEVEL_W'(1);
      window_q <= depth_one_window;
      strip_q  <= STRIP_W'(root_strip);
    end else if (pass_end) begin
      level_q  <= level_q + 1'b1;
      window_q <= window_q - COLUMN_W'(cmd_q.top_component);
      strip_q  <= STRIP_W'(strip_run_q);
    end
  end

  assign decide = (state_q == FACTOR_SEARCH_WAIT) && search_done;

  always_ff @(posedge clk) begin
    if (state_q == FACTOR_ROOT) begin
      more_q <= '0;
    end else if (decide) begin
      chosen_q[level_q] <= search_first;
      more_q[level_q]   <= search_first_valid && search_second_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      target_q <= level_q + 1'b1;
      bound_q  <= '0;
    end else if (state_q == FACTOR_BACK) begin
      target_q <= back_level;
      bound_q  <= BOUND_W'(back_chosen) + 1'b1;
    end
  end

  // Series count and sticky parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      parity_seen_q <= 1'b0;
    end else if (clear) begin
      count_q       <= '0;
      parity_seen_q <= 1'b0;
    end else if (accept) begin
      count_q       <= '0;
      parity_seen_q <= 1'b0;
    end else begin
      if (state_q == FACTOR_EMIT && factor_select_ready) begin
        count_q <= count_q + 1'b1;
      end
      if (ram_parity_error != '0) begin
        parity_seen_q <= 1'b1;
      end
    end
  end

  // Root of each shift and its powers
  assign child_level = level_q + 1'b1;

  always_comb begin
    gamma_load = 1'b0;
    gamma_next = gamma_q;
    if (decide) begin
      gamma_load = 1'b1;
      gamma_next = search_first;
    end else if (state_q == FACTOR_BACK) begin
      gamma_load = 1'b1;
      gamma_next = chosen_q[1];
    end else if (pass_end) begin
      gamma_load = 1'b1;
      gamma_next = (child_level < LEVEL_W'(LEVELS)) ? chosen_q[child_level] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (gamma_load) begin
      gamma_q <= gamma_next;
      gamma_sq_q <= cbt_gf_pkg::gf_sq_f(gamma_next, cmd_q.red);
      gamma_cube_q <= cbt_gf_pkg::gf_mul_f(
          cbt_gf_pkg::gf_sq_f(gamma_next, cmd_q.red), gamma_next, cmd_q.red
      );
      gamma_fourth_q <= cbt_gf_pkg::gf_sq_f(cbt_gf_pkg::gf_sq_f(gamma_next, cmd_q.red), cmd_q.red);
    end
  end

  // Shift issue, one column of every row per cycle
  assign shift_start = (decide && search_first_valid
                        && level_q != cmd_q.nk)
      || (state_q == FACTOR_BACK && back_replay && !back_search)
      || (state_q == FACTOR_SHIFT_NEXT);
  assign pass_end = (state_q == FACTOR_SHIFT) && !shift_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_issue_q <= 1'b0;
    end else if (clear) begin
      shift_issue_q <= 1'b0;
    end else if (shift_start) begin
      shift_issue_q <= 1'b1;
    end else if (shift_issue_q && shift_column_q == window_q - 1'b1) begin
      shift_issue_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_start) begin
      shift_column_q <= '0;
    end else if (shift_issue_q) begin
      shift_column_q <= shift_column_q + 1'b1;
    end
  end

  // Row j of column c lies at c + strip - j of the bank, where depth one reads
  // the root bank. Places below zero are the zero fill of the u^j factor.
  always_comb begin
    for (int unsigned row = 0; row < COMPONENTS; row++) begin
      read_zero[row] = (ADDR_SUM_W'(shift_column_q) + ADDR_SUM_W'(strip_q)) < ADDR_SUM_W'(row)
          || row > 32'(cmd_q.top_component);
      ram_read_enable[row] = shift_issue_q && !read_zero[row];
      ram_read_address[row] = read_address_q[row];
    end
  end

  // Read addresses
  // Each row counts its own address from the pass start, because adding the
  // bank, strip and column ahead of the RAM decode missed the slack margin.
  // A backtrack replay sets depth one in its start cycle, so its start comes
  // from the root strip copied at the root, which the walk never changes.
  always_comb begin
    for (int unsigned row = 0; row < COMPONENTS; row++) begin
      read_start[row] = bank_base[(level_q == LEVEL_W'(1)) ? ROOT_BANK : 32'(level_q[0])]
          + NODE_ADDR_W'(strip_q) - NODE_ADDR_W'(row);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FACTOR_ROOT) begin
      for (int unsigned row = 0; row < COMPONENTS; row++) begin
        root_read_start_q[row] <= bank_base[ROOT_BANK] + NODE_ADDR_W'(STRIP_W'(root_strip))
            - NODE_ADDR_W'(row);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift_start) begin
      read_address_q <= (state_q == FACTOR_BACK) ? root_read_start_q : read_start;
    end else if (shift_issue_q) begin
      for (int unsigned row = 0; row < COMPONENTS; row++) begin
        read_address_q[row] <= read_address_q[row] + 1'b1;
      end
    end
  end

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      mix_valid_q  <= 1'b0;
    end else if (clear) begin
      read_valid_q <= 1'b0;
      mix_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= shift_issue_q;
      mix_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_issue_q) begin
      read_column_q <= shift_column_q;
      read_zero_q   <= read_zero;
    end
  end

  // Product stage of P(u, u z + gamma). Odd binomials C(j, s) for j, s <= 4
  // with j > s are (1,0), (2,0), (3,0), (4,0), (3,1) and (3,2).
  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      z_coeffs_t plain;
      for (int unsigned row = 0; row < COMPONENTS; row++) begin
        plain[row] = read_zero_q[row] ? '0 : ram_read_data[row];
      end
      mix_column_q     <= read_column_q;
      mix_plain_q      <= plain;
      mix_product_q[0] <= cbt_gf_pkg::gf_mul_f(gamma_q, plain[1], cmd_q.red);
      mix_product_q[1] <= cbt_gf_pkg::gf_mul_f(gamma_sq_q, plain[2], cmd_q.red);
      mix_product_q[2] <= cbt_gf_pkg::gf_mul_f(gamma_cube_q, plain[3], cmd_q.red);
      mix_product_q[3] <= cbt_gf_pkg::gf_mul_f(gamma_fourth_q, plain[4], cmd_q.red);
      mix_product_q[4] <= cbt_gf_pkg::gf_mul_f(gamma_sq_q, plain[3], cmd_q.red);
      mix_product_q[5] <= cbt_gf_pkg::gf_mul_f(gamma_q, plain[3], cmd_q.red);
    end
  end

  // Sum stage and write into the child bank
  always_comb begin
    shifted[0] = mix_plain_q[0] ^ mix_product_q[0] ^ mix_product_q[1] ^ mix_product_q[2]
        ^ mix_product_q[3];
    shifted[1] = mix_plain_q[1] ^ mix_product_q[4];
    shifted[2] = mix_plain_q[2] ^ mix_product_q[5];
    shifted[3] = mix_plain_q[3];
    shifted[4] = mix_plain_q[4];
  end

  always_comb begin
    for (int unsigned row = 0; row < COMPONENTS; row++) begin
      if (state_q == FACTOR_LOAD_WRITE) begin
        ram_write_enable[row]  = component_q == COMPONENT_W'(row);
        ram_write_address[row] = bank_base[ROOT_BANK] + NODE_ADDR_W'(load_column_q);
        ram_write_data[row]    = (load_degree < 0) ? '0 :
            hold_q[load_degree[BLOCK_COEFF_W-1:0]];
      end else begin
        ram_write_enable[row]  = mix_valid_q;
        ram_write_address[row] = bank_base[32'(!level_q[0])] + NODE_ADDR_W'(mix_column_q);
        ram_write_data[row]    = shifted[row];
      end
    end
  end

  // Strip: the smallest c + s over the nonzero T_s[c]
  always_comb begin
    strip_here_valid = 1'b0;
    strip_here       = '0;
    for (int row = TOP_ROW; row >= 0; row--) begin
      if (shifted[row] != '0) begin
        strip_here_valid = 1'b1;
        strip_here       = mix_column_q + COLUMN_W'(row);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift_start) begin
      strip_run_q <= '1;
    end else if (mix_valid_q && strip_here_valid && strip_here < strip_run_q) begin
      strip_run_q <= strip_here;
    end
  end


  // Low columns of the shifted rows, for the child's P(0, z)
  always_ff @(posedge clk) begin
    if (mix_valid_q && mix_column_q < COLUMN_W'(COMPONENTS)) begin
      capture_q[mix_column_q[COMPONENT_W-1:0]] <= shifted;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_ready_q <= 1'b0;
    end else if (clear) begin
      capture_ready_q <= 1'b0;
    end else begin
      capture_ready_q <= mix_valid_q && mix_column_q == COLUMN_W'(cmd_q.top_component)
          && level_q + 1'b1 == target_q;
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < COMPONENTS; row++) begin
      child_coeffs[row] = '0;
      for (int unsigned column = 0; column < COMPONENTS; column++) begin
        if (32'(strip_run_q) == column + row) begin
          child_coeffs[row] = capture_q[column][row];
        end
      end
    end
  end

  assign shift_busy = shift_issue_q || read_valid_q || mix_valid_q || capture_ready_q;

  // Root search of a new node, or again after a backtrack
  assign search_start = capture_ready_q || (state_q == FACTOR_ROOT && root_constant_zero_q)
      || (state_q == FACTOR_BACK && back_search);

  always_comb begin
    search_coeffs = search_coeffs_q;
    if (capture_ready_q) begin
      search_coeffs = child_coeffs;
    end else if (state_q == FACTOR_ROOT || (state_q == FACTOR_BACK && back_replay)) begin
      search_coeffs = root_child;
    end
  end

  always_ff @(posedge clk) begin
    if (search_start) begin
      search_coeffs_q <= search_coeffs;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_pending_q <= 1'b0;
    end else if (clear) begin
      search_pending_q <= 1'b0;
    end else if (search_start) begin
      search_pending_q <= 1'b1;
    end else if (state_q == FACTOR_SEARCH_WAIT && search_done) begin
      search_pending_q <= 1'b0;
    end
  end

  assign search_done = search_pending_q && !search_busy;
  always_comb begin
    search_bound = bound_q;
    if (state_q == FACTOR_BACK) begin
      search_bound = BOUND_W'(back_chosen) + 1'b1;
    end else if (state_q == FACTOR_ROOT) begin
      search_bound = '0;
    end
  end

  cbt_factor_roots u_roots (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .factor_roots_start       (search_start),
      .factor_roots_coeffs      (search_coeffs),
      .factor_roots_bound       (search_bound),
      .factor_roots_red         (cmd_q.red),
      .roots_factor_busy        (search_busy),
      .roots_factor_first_valid (search_first_valid),
      .roots_factor_first       (search_first),
      .roots_factor_second_valid(search_second_valid),
      .clear                    (clear)
  );

  for (genvar row = 0; row < COMPONENTS; row++) begin : g_row
    cbt_ram_1r1w #(
        .WIDTH(SYM_W),
        .DEPTH(NODE_DEPTH)
    ) u_node_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (ram_write_enable[row]),
        .write_address(ram_write_address[row]),
        .write_data   (ram_write_data[row]),
        .read_enable  (ram_read_enable[row]),
        .read_address (ram_read_address[row]),
        .read_data    (ram_read_data[row]),
        .parity_error (ram_parity_error[row]),
        .clear        (clear)
    );
  end

  // Series and end beats
  always_comb begin
    factor_select_valid               = (state_q == FACTOR_EMIT) || (state_q == FACTOR_END);
    factor_select_series.done         = (state_q == FACTOR_END);
    factor_select_series.count        = count_q;
    factor_select_series.parity_error = parity_seen_q;
    for (int unsigned term = 0; term < NK_MAX; term++) begin
      factor_select_series.terms[term] = (NK_W'(term) < cmd_q.nk && state_q == FACTOR_EMIT) ?
          chosen_q[term+1] : '0;
    end
  end

  // Node RAMs with a bad read in this cycle
  always_comb begin
    parity_errors = '0;
    for (int row = 0; row < COMPONENTS; row++) begin
      parity_errors = parity_errors + ROW_COUNT_W'(ram_parity_error[row]);
    end
  end

endmodule
