// Framer shared definitions

package pxo_fram_pkg;

  import pxo_pkg::*;

  localparam int unsigned POS_W = FFT_LOG2_MAX + 1;
  localparam int unsigned INDEX_W = FFT_LOG2_MAX;
  localparam int unsigned ROT_W = 5;
  localparam int unsigned BANK_ADDR_W = FFT_LOG2_MAX - 1;
  localparam int unsigned BANK_DEPTH = FFT_MAX / 2;
  localparam int unsigned N_PHASE_ENTRY = 2 * N_SYM;

  // Grid position of a taken vector
  typedef struct packed {
    logic               window;
    logic               first;
    logic               last;
    logic [INDEX_W-1:0] index;
  } fram_tag_t;

  // Window flags carried through the measurements
  typedef struct packed {
    logic window;
    logic first;
    logic last;
  } fram_flag_t;

  // Symbol whose window is being written
  typedef struct packed {
    logic                    parity;
    logic signed [ROT_W-1:0] rotation;
    abs_slot_t               abs_slot;
    logic [SYM_W-1:0]        sym;
  } fram_sym_info_t;

  // Phase factor of one symbol
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] cos_value;
    logic signed [SAMPLE_W-1:0] sin_value;
  } fram_rot_t;

endpackage
