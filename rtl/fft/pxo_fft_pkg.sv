// FFT widths and internal types

package pxo_fft_pkg;

  import pxo_pkg::*;

  // Pipeline shape
  localparam int unsigned STAGES = FFT_LOG2_MAX;
  localparam int unsigned IN_W = SAMPLE_W;
  localparam int unsigned FIRST_W = IN_W + RE_FRAC_W;
  localparam int unsigned MAX_W = FIRST_W + STAGES + 1;
  localparam int unsigned RAM_MIN_DELAY = 64;
  localparam int unsigned ENTRY_STAGES = 4;

  // Twiddle format
  localparam int unsigned TW_W = 16;
  localparam int unsigned TW_FRAC = 14;
  localparam int unsigned TW_MAG_W = 15;
  localparam int unsigned TW_EXP_W = FFT_LOG2_MAX;
  localparam int unsigned TW_ADDR_W = FFT_LOG2_MAX - 2;

  // Block exponent rule
  localparam int unsigned PEAK_W = SAMPLE_W - 1;
  localparam int unsigned POS_W = 6;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SHIFT_MAX = 15;
  localparam int unsigned LEVEL_POS = 17;

  // Component width after stage s
  function automatic int unsigned stage_width(input int unsigned stage);
    return FIRST_W + 1 + stage;
  endfunction

  // Commutator delay after stage s
  function automatic int unsigned stage_delay(input int unsigned stage);
    return 1 << (STAGES - 1 - stage);
  endfunction

  // Control that travels with the data
  typedef struct packed {
    logic             valid;
    logic [BIN_W-1:0] idx;
    logic [ANT_W-1:0] ant;
    logic             tag;
  } fft_ctl_t;

  // Per-symbol record selected by the tag
  typedef struct packed {
    abs_slot_t          abs_slot;
    logic [SYM_W-1:0]   sym;
    exp_t               exponent;
    logic [SHIFT_W-1:0] shift;
  } fft_sym_rec_t;

  typedef fft_sym_rec_t [1:0] fft_rec_table_t;

endpackage
