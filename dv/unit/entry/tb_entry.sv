// Testbench top for word entry, with the structs in plain ports
module tb_entry
  import cbt_pkg::*;
#(
    localparam int unsigned HDR_W = $bits(word_hdr_t)
) (
    input  logic                   clk,
    input  logic                   rst_n,

    // combining unit side
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [ RET_SYM_W-1:0]  in_llr,
    input  logic                   in_first,
    input  logic                   in_last,
    input  logic                   in_poison,
    input  logic [     HDR_W-1:0]  in_hdr,
    output logic [     TAG_W-1:0]  in_hdr_tag,
    output logic [  CW_IDX_W-1:0]  in_hdr_cw_index,
    output logic [PROF_IDX_W-1:0]  in_hdr_profile,
    output logic [     POS_W-1:0]  in_hdr_k,
    output logic [     POS_W-1:0]  in_hdr_n,
    output logic [    COPY_W-1:0]  in_hdr_copies,
    output logic                   in_hdr_length_error,
    output logic                   in_hdr_erase_en,
    output logic [ ERASE_MAX_W-1:0] in_hdr_erase_max,

    // reorder buffer
    input  logic                   rob_ready,
    output logic                   rob_alloc,
    input  logic [     SEQ_W-1:0]  rob_seq,
    input  logic [ ROB_IDX_W-1:0]  rob_idx,
    output logic [     TAG_W-1:0]  rob_tag,
    output logic [  CW_IDX_W-1:0]  rob_cw_index,
    output logic [PROF_IDX_W-1:0]  rob_profile,
    output logic [     POS_W-1:0]  rob_k,
    output logic [$bits(rec_flags_t)-1:0] rob_flags,
    output logic [                   2:0] rob_copies,

    // retention store
    input  logic                   ret_slot_valid,
    input  logic [RET_SLOT_W-1:0]  ret_slot,
    output logic                   ret_alloc,
    output logic                   ret_wr_en,
    output logic [RET_SLOT_W-1:0]  ret_wr_slot,
    output logic [     POS_W-1:0]  ret_wr_addr,
    output logic [ RET_SYM_W-1:0]  ret_wr_data,

    // hard-path credits and hard word buffer
    input  logic                   credit_valid,
    input  logic [HARD_SLOT_W-1:0] credit_slot,
    input  logic                   ring_valid,
    input  logic [     POS_W-1:0]  ring_count,
    output logic                   hbuf_wr_en,
    output logic                   hbuf_wr_ring,
    output logic [HARD_SLOT_W-1:0] hbuf_wr_slot,
    output logic [     POS_W-1:0]  hbuf_wr_addr,
    output logic [     SYM_W-1:0]  hbuf_wr_hard,
    output logic [     REL_W-1:0]  hbuf_wr_rel,
    output logic                   hbuf_wr_erased,

    // syndrome unit
    output logic                   syn_valid,
    input  logic                   syn_ready,
    output logic [     SYM_W-1:0]  syn_sym,
    output logic                   syn_erased,
    output logic                   syn_first,
    output logic                   syn_last,
    output logic                   syn_poison,
    output logic [     HDR_W-1:0]  syn_hdr,
    output logic [     SEQ_W-1:0]  syn_seq,
    output logic [ ROB_IDX_W-1:0]  syn_rob_idx,
    output logic [RET_SLOT_W-1:0]  syn_ret_slot,
    output logic [HARD_SLOT_W-1:0] syn_hard_slot,

    output logic                   word_entered,
    output logic                   erased_symbol,
    output logic                   word_erased,
    output logic                   word_erase_limit
);

  word_hdr_t  hdr;
  sym_llr_t   llr;
  sym_llr_t   ret_data;
  rec_flags_t flags;
  hard_sym_t  hbuf_data;
  word_ctx_t  syn_ctx;

  // header fields the reorder buffer takes
  assign hdr                 = word_hdr_t'(in_hdr);
  assign in_hdr_tag          = hdr.tag;
  assign in_hdr_cw_index     = hdr.cw_index;
  assign in_hdr_profile      = hdr.prof.index;
  assign in_hdr_k            = hdr.prof.user.k;
  assign in_hdr_n            = hdr.prof.user.n;
  assign in_hdr_copies       = hdr.copies;
  assign in_hdr_length_error = hdr.length_error;
  assign in_hdr_erase_en     = hdr.prof.user.erase_en;
  assign in_hdr_erase_max    = hdr.prof.user.erase_max;

  assign llr          = sym_llr_t'(in_llr);
  assign ret_wr_data  = RET_SYM_W'(ret_data);
  assign rob_flags    = flags;
  assign hbuf_wr_hard = hbuf_data.hard;
  assign hbuf_wr_rel  = hbuf_data.rel;
  assign hbuf_wr_erased = hbuf_data.erased;

  assign syn_hdr       = HDR_W'(syn_ctx.hdr);
  assign syn_seq       = syn_ctx.seq;
  assign syn_rob_idx   = syn_ctx.rob_idx;
  assign syn_ret_slot  = syn_ctx.ret_slot;
  assign syn_hard_slot = syn_ctx.hard_slot;

  cbt_word_entry u_entry (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .comb_entry_valid          (in_valid),
      .comb_entry_ready          (in_ready),
      .comb_entry_llr            (llr),
      .comb_entry_first          (in_first),
      .comb_entry_last           (in_last),
      .comb_entry_poison         (in_poison),
      .comb_entry_hdr            (hdr),
      .rob_entry_alloc_ready     (rob_ready),
      .entry_rob_alloc_valid     (rob_alloc),
      .rob_entry_seq             (rob_seq),
      .rob_entry_idx             (rob_idx),
      .entry_rob_tag             (rob_tag),
      .entry_rob_cw_index        (rob_cw_index),
      .entry_rob_profile         (rob_profile),
      .entry_rob_k               (rob_k),
      .entry_rob_flags           (flags),
      .entry_rob_copies          (rob_copies),
      .ret_entry_slot_valid      (ret_slot_valid),
      .ret_entry_slot            (ret_slot),
      .entry_ret_alloc           (ret_alloc),
      .entry_ret_wr_en           (ret_wr_en),
      .entry_ret_wr_slot         (ret_wr_slot),
      .entry_ret_wr_addr         (ret_wr_addr),
      .entry_ret_wr_data         (ret_data),
      .correct_entry_credit_valid(credit_valid),
      .correct_entry_credit_slot (credit_slot),
      .correct_entry_ring_valid  (ring_valid),
      .correct_entry_ring_count  (ring_count),
      .entry_hbuf_wr_en          (hbuf_wr_en),
      .entry_hbuf_wr_ring        (hbuf_wr_ring),
      .entry_hbuf_wr_slot        (hbuf_wr_slot),
      .entry_hbuf_wr_addr        (hbuf_wr_addr),
      .entry_hbuf_wr_data        (hbuf_data),
      .entry_syn_valid           (syn_valid),
      .entry_syn_ready           (syn_ready),
      .entry_syn_sym             (syn_sym),
      .entry_syn_erased          (syn_erased),
      .entry_syn_first           (syn_first),
      .entry_syn_last            (syn_last),
      .entry_syn_poison          (syn_poison),
      .entry_syn_ctx             (syn_ctx),
      .word_entered              (word_entered),
      .erased_symbol             (erased_symbol),
      .word_erased               (word_erased),
      .word_erase_limit          (word_erase_limit)
  );

endmodule
