// Re-encoder widths and structs
package cbt_reencode_pkg;

  import cbt_pkg::*;
  import cbt_soft_pkg::*;

  // One stage of the product and Horner chain per possible open position
  localparam int unsigned CHAIN_STAGES = NK_MAX;
  localparam int unsigned OPEN_W = $clog2(NK_MAX);

  // Exponents d fcr mod 255 take one bit more than a degree
  localparam int unsigned EXP_W = SYM_W + 1;
  localparam int unsigned PRODUCT_W = 2 * SYM_W;

  typedef struct packed {
    gf_red_t                      red;
    gf_t                          fcr;
    logic [POS_W-1:0]             n;
    logic [POS_W-1:0]             k;
    logic [NK_MAX-1:0][SYM_W-1:0] syndromes;
  } reenc_cmd_t;

  typedef struct packed {logic parity_error;} reenc_done_t;

  // Result per sort rank. Points are zero for R ranks.
  typedef struct packed {
    logic [POS_W-1:0]                 position;
    gf_t                              x;
    gf_t                              factor;
    gf_t                              psi;
    logic [CANDIDATES-1:0][SYM_W-1:0] point;
  } reenc_entry_t;

  // Position on its way to the chain
  typedef struct packed {
    logic             open_pass;
    logic [POS_W-1:0] rank;
    logic [POS_W-1:0] position;
    logic [SYM_W-1:0] degree;
    logic [EXP_W-1:0] exponent;
    gf_t              x;
    gf_t              x_fcr;
  } power_entry_t;

  // Chain entry, a factor product or an Omega evaluation
  typedef struct packed {
    logic             horner;
    logic [POS_W-1:0] rank;
    logic [POS_W-1:0] position;
    gf_t              x;
    gf_t              acc;
  } chain_entry_t;

endpackage
