// PSS detector definitions

package pxo_pss_pkg;

  import pxo_pkg::*;

  // Decimation filter
  localparam int unsigned FIR_PHASES = 8;
  localparam int unsigned FIR_PHASE_W = 5;
  localparam int unsigned FIR_COEF_W = 16;
  localparam int unsigned FIR_ROM_W = FIR_PHASES * FIR_COEF_W;
  localparam int unsigned FIR_PROD_W = 32;
  localparam int unsigned FIR_ACC_W = 40;

  // Mixer
  localparam int unsigned MIX_PHASE_W = 12;
  localparam int unsigned MIX_PROD_W = 32;

  // Correlator schedule: 12 groups (sequence, antenna) of 8 chunks of 16 taps
  localparam int unsigned PSS_TAPS = 128;
  localparam int unsigned PSS_CHUNK = 16;
  localparam int unsigned PSS_CHUNK_W = 3;
  localparam int unsigned PSS_CHUNKS = PSS_TAPS / PSS_CHUNK;
  localparam int unsigned PSS_PARTS = 4;
  localparam int unsigned PSS_SEQS = 3;
  localparam int unsigned PSS_GROUPS = PSS_SEQS * N_ANT;
  localparam int unsigned PSS_GROUP_W = 4;
  localparam int unsigned PSS_PASS = PSS_GROUPS * PSS_CHUNKS;
  localparam int unsigned PSS_SLOT_W = 7;
  localparam int unsigned PSS_Q_W = 8;
  localparam int unsigned PSS_ROM_W = PSS_CHUNK * 2 * PSS_Q_W;
  localparam int unsigned PSS_PROD_W = 24;
  localparam int unsigned PSS_PART_W = 30;

  // Hypotheses and metric
  localparam int unsigned PSS_HYPS = 5;
  localparam int unsigned PSS_HYP_W = 3;
  localparam int unsigned PSS_PRE_W = 31;
  localparam int unsigned PSS_ROT_W = 48;
  localparam int unsigned PSS_TURN_W = 31;
  localparam int unsigned PSS_SUM_W = 33;
  localparam int unsigned PSS_Z_W = 20;
  localparam int unsigned PSS_Z_SHIFT = 8;
  localparam int unsigned PSS_SQ_W = 40;
  localparam int unsigned PSS_MAG_W = 41;

  // Power average and detector
  localparam int unsigned PSS_BLOCK = 128;
  localparam int unsigned PSS_BLOCK_W = 7;
  localparam int unsigned PSS_POW_W = 34;
  localparam int unsigned PSS_BSUM_W = 42;
  localparam int unsigned PSS_ARM = 256;
  localparam int unsigned PSS_THR_SHIFT = 12;
  localparam int unsigned PSS_CMP_W = 58;
  localparam int unsigned PSS_WINDOW = 128;
  localparam int unsigned PSS_PEAK_BACK = 131;

  typedef logic signed [FIR_COEF_W-1:0] fir_coef_t;

  // Quantized PSS tap, real part in the low half
  typedef struct packed {
    logic signed [PSS_Q_W-1:0] im;
    logic signed [PSS_Q_W-1:0] re;
  } pss_coef_t;

  typedef fir_coef_t [FIR_PHASES-1:0] fir_coef_vec_t;
  typedef pss_coef_t [PSS_CHUNK-1:0] pss_coef_vec_t;

  typedef struct packed {
    logic signed [PSS_PART_W-1:0] im;
    logic signed [PSS_PART_W-1:0] re;
  } pss_part_t;

  // Correlator to combiner, the four parts of one sequence and antenna
  typedef struct packed {
    logic [31:0]               j;
    logic [1:0]                n_id2;
    logic [ANT_W-1:0]          ant;
    pss_part_t [PSS_PARTS-1:0] part;
  } pss_group_t;

  // Combiner to detector, one metric summed over the antennas
  typedef struct packed {
    logic [31:0]                 j;
    logic [1:0]                  n_id2;
    logic signed [PSS_HYP_W-1:0] cfo_hyp;
    logic [PSS_METRIC_W-1:0]     metric;
  } pss_metric_t;

  // Log2 of the decimation factor D = N / 128
  function automatic logic [2:0] pss_decim_log2(input fft_size_e size);
    return 3'd2 + 3'(size);
  endfunction

endpackage
