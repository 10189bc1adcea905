// Resource-element buffer types

package pxo_reb_pkg;
  import pxo_pkg::*;

  localparam int unsigned N_CLAIM = 2;
  localparam int unsigned N_READER = 2;
  localparam int unsigned READER_DMRS = 0;
  localparam int unsigned READER_EQ = 1;
  // One count per in-flight entry at most, so counts never saturate in use
  localparam int unsigned COUNT_W = INFLIGHT_W + 1;

  typedef logic [N_READER-1:0][N_REB_POS-1:0][COUNT_W-1:0] reb_count_t;
  typedef logic [N_READER-1:0][N_SYM-1:0][COUNT_W-1:0] reb_claim_count_t;

  typedef struct packed {
    logic             valid;
    abs_slot_t        abs_slot;
    reb_claim_count_t count;
  } reb_pending_t;

endpackage
