// Equalizer internal definitions

package pxo_eq_pkg;

  import pxo_pkg::*;

  // Buffer depths
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned DATA_CNT_W = 3;
  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned OUT_CNT_W = 6;
  localparam int unsigned ENT_DEPTH = 2;

  // Datapath widths
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned KC_W = 13;
  localparam int unsigned ETOT_W = 10;
  localparam int unsigned ACC_W = SAMPLE_W + RE_W + 2;
  localparam int unsigned Z_W = 16;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned U_W = 16;
  localparam int unsigned SCALE_W = 27;
  localparam int unsigned GAIN_W = 25;
  localparam int unsigned DIST_W = 21;
  localparam int unsigned SINR_W = 16;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned ITEM_LAYERS = 2;
  localparam int unsigned QM_MAX = 8;
  localparam int unsigned LLR_CNT_W = 5;

  // Fraction bits of z and the exponent offset that gives them
  localparam int unsigned Z_FRAC = 12;
  localparam int unsigned Z_EXP_OFFSET = Z_FRAC - RE_FRAC_W;

  typedef logic signed [Z_W-1:0] zval_t;
  typedef logic signed [ETOT_W-1:0] etot_t;
  typedef logic signed [KC_W-1:0] kc_t;

  typedef struct packed {
    zval_t im;
    zval_t re;
  } zcplx_t;

  // Slot values that travel with each resource element
  typedef struct packed {
    inflight_idx_t      idx;
    logic [7:0]         tag;
    qam_e               qam;
    logic [2:0]         layers;
    logic [SCALE_W-1:0] llr_mult;
  } eq_ctx_t;

  // Walk to issue entries
  typedef enum logic [1:0] {
    ENT_RB  = 2'd0,
    ENT_EOS = 2'd1,
    ENT_END = 2'd2
  } eq_ent_kind_e;

  typedef struct packed {
    eq_ent_kind_e         kind;
    reb_pos_t             pos;
    logic                 group_last;
    logic [RB_W-1:0]      rb;
    logic [SC_PER_RB-1:0] mask;
    exp_t                 sym_exp;
    logic [PHASE_W-1:0]   step;
    logic [SAT_W-1:0]     fft_sat;
  } eq_ent_t;

  // Issue to join token, one per data RE and one per slot end
  typedef struct packed {
    logic               slot_end;
    eq_ctx_t            ctx;
    exp_t               sym_exp;
    kc_t                kc;
    logic [PHASE_W-1:0] step;
    logic [SAT_W-1:0]   fft_sat;
  } eq_tok_t;

  // Half-RE item after the join, layers 2 hi and 2 hi + 1
  typedef struct packed {
    logic       slot_end;
    logic       hi;
    logic [7:0] tag;
    qam_e       qam;
    logic [2:0] layers;
  } eq_lside_t;

  typedef struct packed {
    eq_lside_t                          lside;
    logic [SCALE_W-1:0]                 llr_mult;
    logic [ITEM_LAYERS-1:0][SINR_W-1:0] sinr;
  } eq_zside_t;

  typedef struct packed {
    eq_zside_t          zside;
    etot_t              exp_total;
    kc_t                kc;
    logic [PHASE_W-1:0] step;
  } eq_side_t;

  typedef struct packed {
    eq_side_t                             side;
    re_vec_t                              y;
    cplx16_t [ITEM_LAYERS-1:0][N_ANT-1:0] w;
  } eq_item_t;

  // Packed LLR beat
  typedef struct packed {
    logic                    last;
    logic                    first;
    logic [7:0]              tag;
    logic [LLR_PER_BEAT-1:0] keep;
    logic [LLR_DATA_W-1:0]   data;
  } eq_beat_t;

  // Bits per modulation symbol
  function automatic logic [3:0] eq_qm(input qam_e qam);
    return 4'd2 + {1'b0, qam, 1'b0};
  endfunction

  // Constellation scale round(4096 / c)
  function automatic logic [15:0] eq_k(input qam_e qam);
    unique case (qam)
      QAM_QPSK: return 16'd5793;
      QAM_16:   return 16'd12953;
      QAM_64:   return 16'd26545;
      QAM_256:  return 16'd53405;
    endcase
  endfunction

  // Squared normalization round(2^24 c^2)
  function automatic logic [23:0] eq_c2(input qam_e qam);
    unique case (qam)
      QAM_QPSK: return 24'd8388608;
      QAM_16:   return 24'd1677722;
      QAM_64:   return 24'd399458;
      QAM_256:  return 24'd98690;
    endcase
  endfunction

endpackage
