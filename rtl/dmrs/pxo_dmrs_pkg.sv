// DMRS extraction types

package pxo_dmrs_pkg;

  import pxo_pkg::*;

  // Output FIFO and its credits
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned CREDIT_W = 4;

  // Exponent alignment of a symbol pair
  localparam int unsigned SHIFT_W = 5;

  // Tag of one read, carried to its data
  typedef struct packed {
    logic                 second;
    logic [1:0]           group;
    logic [DMRS_RE_W-1:0] re;
    logic [1:0]           gold;
    logic                 emit_td0;
    logic                 emit_td1;
    logic                 last;
  } dmrs_read_tag_t;

  // Slot and occasion in progress
  typedef struct packed {
    inflight_idx_t        idx;
    logic [OCC_W-1:0]     occ;
    dmrs_type_e           dmrs_type;
    logic                 dmrs_double;
    logic [RB_W-1:0]      rb_count;
    logic [RB_W-1:0]      rb_start;
    abs_slot_t            abs_slot;
    logic [2:0][1:0]      combo_used;
    logic [SC_PER_RB-1:0] pos_mask;
    logic [SYM_W-1:0]     sym_a;
    logic [SYM_W-1:0]     sym_b;
    logic [SHIFT_W-1:0]   shift_a;
    logic [SHIFT_W-1:0]   shift_b;
    exp_t                 exponent;
  } dmrs_occ_cfg_t;

endpackage
