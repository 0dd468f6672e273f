// Word entry in a legal environment with its outputs masked by their valids,
// for equivalence runs of the mutants
module cbt_word_entry_env
  import cbt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      comb_entry_valid,
    output logic      comb_entry_ready,
    input  sym_llr_t  comb_entry_llr,
    input  logic      comb_entry_first,
    input  logic      comb_entry_last,
    input  logic      comb_entry_poison,
    input  word_hdr_t comb_entry_hdr,

    input  logic                  rob_entry_alloc_ready,
    output logic                  entry_rob_alloc_valid,
    input  logic [     SEQ_W-1:0] rob_entry_seq,
    input  logic [ ROB_IDX_W-1:0] rob_entry_idx,
    output logic [     TAG_W-1:0] entry_rob_tag,
    output logic [  CW_IDX_W-1:0] entry_rob_cw_index,
    output logic [PROF_IDX_W-1:0] entry_rob_profile,
    output logic [     SYM_W-1:0] entry_rob_k,
    output rec_flags_t            entry_rob_flags,
    output logic [           2:0] entry_rob_copies,

    input  logic                  ret_entry_slot_valid,
    input  logic [RET_SLOT_W-1:0] ret_entry_slot,
    output logic                  entry_ret_alloc,
    output logic                  entry_ret_wr_en,
    output logic [RET_SLOT_W-1:0] entry_ret_wr_slot,
    output logic [     POS_W-1:0] entry_ret_wr_addr,
    output sym_llr_t              entry_ret_wr_data,

    input  logic                   correct_entry_credit_valid,
    input  logic [HARD_SLOT_W-1:0] correct_entry_credit_slot,
    input  logic                   correct_entry_ring_valid,
    input  logic [     POS_W-1:0]  correct_entry_ring_count,
    output logic                   entry_hbuf_wr_en,
    output logic                   entry_hbuf_wr_ring,
    output logic [HARD_SLOT_W-1:0] entry_hbuf_wr_slot,
    output logic [     POS_W-1:0]  entry_hbuf_wr_addr,
    output hard_sym_t              entry_hbuf_wr_data,

    output logic             entry_syn_valid,
    input  logic             entry_syn_ready,
    output logic [SYM_W-1:0] entry_syn_sym,
    output logic             entry_syn_first,
    output logic             entry_syn_last,
    output logic             entry_syn_poison,
    output word_ctx_t        entry_syn_ctx,
    output logic             entry_syn_erased,

    output logic word_entered,
    output logic erased_symbol,
    output logic word_erased,
    output logic word_erase_limit
);

  // The formal run starts in reset, as the block does after power-up
  logic      env_started_q = 1'b0;
  logic      env_rst_n;
  logic      env_word_open_q;
  logic      env_first;
  logic      env_accept;

  logic      dut_ret_wr_en;
  logic      dut_hbuf_wr_en;
  logic      dut_hbuf_wr_ring;
  logic      dut_syn_valid;
  sym_llr_t  dut_ret_wr_data;
  hard_sym_t dut_hbuf_wr_data;
  word_ctx_t dut_syn_ctx;
  logic [RET_SLOT_W-1:0]  dut_ret_wr_slot;
  logic [     POS_W-1:0]  dut_ret_wr_addr;
  logic [HARD_SLOT_W-1:0] dut_hbuf_wr_slot;
  logic [     POS_W-1:0]  dut_hbuf_wr_addr;
  logic [     SYM_W-1:0]  dut_syn_sym;
  logic                   dut_syn_first;
  logic                   dut_syn_last;
  logic                   dut_syn_poison;
  logic                   dut_syn_erased;

  // Input protocol. Outside a word the next symbol is taken as a first symbol,
  // which maps every input sequence onto a legal one and keeps legal ones.
  always_ff @(posedge clk) env_started_q <= 1'b1;
  assign env_rst_n = rst_n && env_started_q;

  assign env_first  = comb_entry_first || !env_word_open_q;
  assign env_accept = comb_entry_valid && comb_entry_ready;

  always_ff @(posedge clk or negedge env_rst_n) begin
    if (!env_rst_n) begin
      env_word_open_q <= 1'b0;
    end else if (env_accept) begin
      env_word_open_q <= !comb_entry_last;
    end
  end

  cbt_word_entry u_entry (
      .clk                       (clk),
      .rst_n                     (env_rst_n),
      .comb_entry_valid          (comb_entry_valid),
      .comb_entry_ready          (comb_entry_ready),
      .comb_entry_llr            (comb_entry_llr),
      .comb_entry_first          (env_first),
      .comb_entry_last           (comb_entry_last),
      .comb_entry_poison         (comb_entry_poison),
      .comb_entry_hdr            (comb_entry_hdr),
      .rob_entry_alloc_ready     (rob_entry_alloc_ready),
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
      .entry_ret_wr_en           (dut_ret_wr_en),
      .entry_ret_wr_slot         (dut_ret_wr_slot),
      .entry_ret_wr_addr         (dut_ret_wr_addr),
      .entry_ret_wr_data         (dut_ret_wr_data),
      .correct_entry_credit_valid(correct_entry_credit_valid),
      .correct_entry_credit_slot (correct_entry_credit_slot),
      .correct_entry_ring_valid  (correct_entry_ring_valid),
      .correct_entry_ring_count  (correct_entry_ring_count),
      .entry_hbuf_wr_en          (dut_hbuf_wr_en),
      .entry_hbuf_wr_ring        (dut_hbuf_wr_ring),
      .entry_hbuf_wr_slot        (dut_hbuf_wr_slot),
      .entry_hbuf_wr_addr        (dut_hbuf_wr_addr),
      .entry_hbuf_wr_data        (dut_hbuf_wr_data),
      .entry_syn_valid           (dut_syn_valid),
      .entry_syn_ready           (entry_syn_ready),
      .entry_syn_sym             (dut_syn_sym),
      .entry_syn_first           (dut_syn_first),
      .entry_syn_last            (dut_syn_last),
      .entry_syn_poison          (dut_syn_poison),
      .entry_syn_ctx             (dut_syn_ctx),
      .entry_syn_erased          (dut_syn_erased),
      .word_entered              (word_entered),
      .erased_symbol             (erased_symbol),
      .word_erased               (word_erased),
      .word_erase_limit          (word_erase_limit)
  );

  // Outputs as the consumers read them, with data only while it is valid
  assign entry_ret_wr_en    = dut_ret_wr_en;
  assign entry_ret_wr_slot  = dut_ret_wr_en ? dut_ret_wr_slot : '0;
  assign entry_ret_wr_addr  = dut_ret_wr_en ? dut_ret_wr_addr : '0;
  assign entry_ret_wr_data  = dut_ret_wr_en ? dut_ret_wr_data : '0;
  assign entry_hbuf_wr_en   = dut_hbuf_wr_en;
  assign entry_hbuf_wr_ring = dut_hbuf_wr_en && dut_hbuf_wr_ring;
  assign entry_hbuf_wr_slot = dut_hbuf_wr_en ? dut_hbuf_wr_slot : '0;
  assign entry_hbuf_wr_addr = dut_hbuf_wr_en ? dut_hbuf_wr_addr : '0;
  assign entry_hbuf_wr_data = dut_hbuf_wr_en ? dut_hbuf_wr_data : '0;
  assign entry_syn_valid    = dut_syn_valid;
  assign entry_syn_sym      = dut_syn_valid ? dut_syn_sym : '0;
  assign entry_syn_first    = dut_syn_valid && dut_syn_first;
  assign entry_syn_last     = dut_syn_valid && dut_syn_last;
  assign entry_syn_poison   = dut_syn_valid && dut_syn_poison;
  assign entry_syn_ctx      = dut_syn_valid ? dut_syn_ctx : '0;
  assign entry_syn_erased   = dut_syn_valid && dut_syn_erased;

endmodule
