// Proof harness for the locator acceptance of cbt_chien
module cbt_chien_formal
  import cbt_pkg::*;
(
    input logic                         clk,
    input logic                         kes_chien_valid,
    input errata_t                      kes_chien_locator,
    input errata_eval_t                 kes_chien_evaluator,
    input logic       [       NK_W-1:0] kes_chien_length,
    input logic       [ERASE_CNT_W-1:0] kes_chien_erasures,
    input syndromes_t                   kes_chien_syndromes,
    input word_ctx_t                    kes_chien_ctx,
    input logic                         chien_correct_ready,
    input logic                         correct_chien_release_valid,
    input logic       [ROOT_BANK_W-1:0] correct_chien_release_bank
);

  localparam int unsigned BOUND_W = NK_W + ERASE_CNT_W + 1;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under proof. The lanes are cut in the script, so root hits and the
  // locator's degree check are free.
  logic                       kes_chien_ready;
  logic                       chien_correct_valid;
  logic [ROOT_BANK_W-1:0]     chien_correct_bank;
  logic                       chien_correct_accepted;
  logic [       NK_W-1:0]     chien_correct_count;
  logic [ERASE_CNT_W-1:0]     chien_correct_erasures;
  syndromes_t                 chien_correct_syndromes;
  word_ctx_t                  chien_correct_ctx;
  logic                       chien_correct_clear;
  logic                       chien_correct_root_valid;
  logic [ROOT_BANK_W-1:0]     chien_correct_root_bank;
  logic [$clog2(NK_MAX)-1:0]  chien_correct_root_slot;
  logic [      POS_W-1:0]     chien_correct_root_index;
  logic                       chien_correct_value_valid;
  logic [ROOT_BANK_W-1:0]     chien_correct_value_bank;
  logic [$clog2(NK_MAX)-1:0]  chien_correct_value_slot;
  gf_t                        chien_correct_value;
  logic                       parity_error;

  cbt_chien #(
      .BANKS  (ROOT_BANKS),
      .HEADERS(CHIEN_HEADERS),
      .GUARD  (1'b1)
  ) u_chien (.*);

  function automatic logic within_bound(input logic [NK_W-1:0] count,
                                        input logic [ERASE_CNT_W-1:0] erasures,
                                        input word_ctx_t ctx);
    return ((BOUND_W'(count) << 1) <= BOUND_W'(ctx.hdr.prof.nk) + BOUND_W'(erasures))
        && (erasures == '0 || BOUND_W'(count) + BOUND_W'(2) <= BOUND_W'(ctx.hdr.prof.nk));
  endfunction

  function automatic logic within_limit(input logic [ERASE_CNT_W-1:0] erasures,
                                        input word_ctx_t ctx);
    return !ctx.hdr.prof.user.erase_en
        || (erasures <= ERASE_CNT_W'(ctx.hdr.prof.user.erase_max));
  endfunction

  // Property
  p_accept_bound :
  assert property (@(posedge clk) !rst_n || !chien_correct_valid || !chien_correct_accepted
                   || (within_bound(chien_correct_count, chien_correct_erasures, chien_correct_ctx)
                       && within_limit(chien_correct_erasures, chien_correct_ctx)));

`ifndef CBT_FORMAL_NO_HELPERS
  // Helpers
  logic scanning;

  assign scanning = (u_chien.state_q == 2'd2)
      || ((u_chien.state_q == 2'd1) && (u_chien.step_q != '0));

  h_state :
  assert property (@(posedge clk) !rst_n || (u_chien.state_q != 2'd3));

  // Header entries. The fields that the bounds read are held in flops.
  localparam int unsigned HEADERS = CHIEN_HEADERS;

  function automatic word_ctx_t ctx_of(input logic [NK_W-1:0] nk, input logic erase_en,
                                       input logic [ERASE_MAX_W-1:0] erase_max);
    word_ctx_t ctx;
    ctx                         = '0;
    ctx.hdr.prof.nk             = nk;
    ctx.hdr.prof.user.erase_en  = erase_en;
    ctx.hdr.prof.user.erase_max = erase_max;
    return ctx;
  endfunction

  word_ctx_t                    entry_ctx     [HEADERS];
  logic      [ERASE_CNT_W-1:0]  entry_erasures[HEADERS];
  word_ctx_t                    scan_ctx;

  for (genvar i = 0; i < HEADERS; i++) begin : g_route
    assign entry_ctx[i] = ctx_of(u_chien.header_route_q[i].nk, u_chien.header_route_q[i].erase_en,
                                 u_chien.header_route_q[i].erase_max);
    assign entry_erasures[i] = u_chien.header_route_q[i].erasures;
  end

  // The scan's own copy of the word's fields matches its header entry
  assign scan_ctx = entry_ctx[u_chien.header_scan_ptr_q];

  // Entries held from load to take, and the read register holds the oldest
  // A word is loaded but not yet scanned only while the lanes are busy
  h_held :
  assert property (@(posedge clk) !rst_n
                   || ((u_chien.header_held_q <= HEADERS)
                       && (u_chien.header_held_q - u_chien.header_ready_q
                           == ((u_chien.state_q != 2'd0) ? 5'd1 : 5'd0))
                       && ((u_chien.header_load_ptr_q - u_chien.header_take_ptr_q)
                           == u_chien.header_held_q[$clog2(HEADERS)-1:0])));

  h_fetched :
  assert property (@(posedge clk) !rst_n || !u_chien.header_fetched_q
                   || ((u_chien.header_held_q != '0)
                       && (u_chien.g_shape_ram.u_header_ram.read_word_q
                           == u_chien.g_shape_ram.u_header_ram.mem[u_chien.header_take_ptr_q])));

  h_checked :
  assert property (@(posedge clk) !rst_n || !u_chien.header_checked_q || u_chien.header_fetched_q);

  h_pointers :
  assert property (@(posedge clk) !rst_n
                   || ((u_chien.header_load_ptr_q < HEADERS)
                       && (u_chien.header_scan_ptr_q < HEADERS)
                       && (u_chien.header_take_ptr_q < HEADERS)));

  h_scan_entry :
  assert property (@(posedge clk) !rst_n
                   || ((u_chien.state_q == 2'd0)
                       ? (u_chien.header_scan_ptr_q == u_chien.header_load_ptr_q)
                       : (u_chien.header_next(u_chien.header_scan_ptr_q)
                          == u_chien.header_load_ptr_q)));

  h_scan_fields :
  assert property (@(posedge clk) !rst_n || (u_chien.state_q == 2'd0)
                   || ((u_chien.nk_q == scan_ctx.hdr.prof.nk)
                       && (u_chien.erase_en_q == scan_ctx.hdr.prof.user.erase_en)
                       && (u_chien.erase_max_q == scan_ctx.hdr.prof.user.erase_max)
                       && (u_chien.erasures_q == entry_erasures[u_chien.header_scan_ptr_q])));

  h_locator :
  assert property (@(posedge clk) !rst_n || !scanning || !u_chien.locator_ok_q
                   || (within_bound(u_chien.length_q, u_chien.erasures_q, scan_ctx)
                       && within_limit(u_chien.erasures_q, scan_ctx)));

  for (genvar i = 0; i < HEADERS; i++) begin : g_entry
    h_entry_accepted :
    assert property (@(posedge clk) !rst_n || !u_chien.header_accepted_q[i]
                     || (within_bound(u_chien.header_count_q[i], entry_erasures[i], entry_ctx[i])
                         && within_limit(entry_erasures[i], entry_ctx[i])));
  end

`endif

  // Cover
  c_accepted_with_erasures :
  cover property (@(posedge clk) rst_n && chien_correct_valid && chien_correct_accepted
                  && (chien_correct_erasures != '0) && (chien_correct_count != '0));

endmodule
