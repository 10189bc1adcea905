// Resource-element buffer types

package pxo_reb_pkg;
  import pxo_pkg::*;

  localparam int unsigned N_CLAIM = 2;
  localparam int unsigned N_READER = 2;
  localparam int unsigned READER_DMRS = 0;
  localparam int unsigned READER_EQ = 1;

  // In-flight entries that need each position, per reader
  typedef inflight_mask_t [N_READER-1:0][N_REB_POS-1:0] reb_need_t;
  typedef inflight_mask_t [N_READER-1:0][N_SYM-1:0] reb_claim_need_t;

  typedef struct packed {
    logic            valid;
    abs_slot_t       abs_slot;
    reb_claim_need_t need;
  } reb_pending_t;

endpackage
