// Cell search definitions

package pxo_sss_pkg;

  import pxo_pkg::*;

  // SSB layout
  localparam int unsigned SEQ_LEN = 127;
  localparam int unsigned SEQ_W = 7;
  localparam int unsigned SSB_REF_SC = 120;
  localparam int unsigned SEQ_FIRST_SC = 56;
  localparam int unsigned SSB_FIRST_SYM = 2;

  // SSS hypotheses, 16 per pass over the 127 subcarriers
  localparam int unsigned N_ID1_COUNT = 336;
  localparam int unsigned N_ID1_W = 9;
  localparam int unsigned SSS_LANES = 16;
  localparam int unsigned SSS_LANE_W = 4;
  localparam int unsigned SSS_PASSES = N_ID1_COUNT / SSS_LANES;
  localparam int unsigned SSS_PASS_W = 5;
  localparam int unsigned G_W = 20;
  localparam int unsigned G_SHIFT = 15;
  localparam int unsigned G_SUM_W = 2 * SAMPLE_W + 3;
  localparam int unsigned X_W = 27;
  localparam int unsigned S_SHIFT = 16;
  localparam int unsigned S_W = 40;
  localparam int unsigned S_SUM_W = 49;
  localparam int unsigned S_SHARE = 21;

  // PBCH DMRS hypotheses
  localparam int unsigned SSB_HYPS = 8;
  localparam int unsigned SSB_HYP_W = 3;
  localparam int unsigned DMRS_RES = 144;
  localparam int unsigned PBCH_RE_W = 8;
  localparam int unsigned DMRS_BLOCK = 6;
  localparam int unsigned GOLD_SKIP = 1600;
  localparam int unsigned GOLD_W = 31;
  localparam int unsigned W_W = 21;
  localparam int unsigned R_W = 17;
  localparam int unsigned R_SHIFT = 15;
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned T_W = 32;
  localparam int unsigned T_SUM_W = T_W + 3;
  localparam int unsigned PBCH_SHARE_W = T_SUM_W + 2;

  // Frequency estimate
  localparam int unsigned Z_W = 32;
  localparam int unsigned CORDIC_W = 34;
  localparam int unsigned CORDIC_STEPS = 14;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned HZ_PER_TURN = 14015;
  localparam int unsigned CFO_STEP_HZ = 15000;
  localparam int unsigned COARSE_RES = 60;

  // Search registers, offsets inside the window
  localparam logic [WIN_ADDR_W-1:0] SRCH_CTRL = 6'h00;
  localparam logic [WIN_ADDR_W-1:0] SRCH_THR = 6'h04;
  localparam logic [WIN_ADDR_W-1:0] SRCH_STATUS = 6'h08;
  localparam logic [WIN_ADDR_W-1:0] SRCH_START = 6'h0C;
  localparam logic [WIN_ADDR_W-1:0] SRCH_PCI = 6'h10;
  localparam logic [WIN_ADDR_W-1:0] SRCH_CFO = 6'h14;
  localparam logic [WIN_ADDR_W-1:0] SRCH_CFO_PARTS = 6'h18;
  localparam logic [WIN_ADDR_W-1:0] SRCH_T_OFF = 6'h1C;
  localparam logic [WIN_ADDR_W-1:0] SRCH_PSS_AT = 6'h20;
  localparam logic [WIN_ADDR_W-1:0] SRCH_FRAME = 6'h24;
  localparam logic [WIN_ADDR_W-1:0] SRCH_SSS_METRIC = 6'h28;
  localparam logic [WIN_ADDR_W-1:0] SRCH_PBCH_METRIC = 6'h2C;
  localparam logic [WIN_ADDR_W-1:0] SRCH_ACQ_AT = 6'h30;
  localparam logic [WIN_ADDR_W-1:0] SRCH_ACQ_METRIC = 6'h34;

  localparam logic [31:0] SRCH_CTRL_RESET = 32'h0000_424C;
  localparam logic [PSS_THR_W-1:0] SRCH_THR_RESET = 16'h0900;

  typedef enum logic [2:0] {
    SRCH_IDLE      = 3'd0,
    SRCH_ACQUIRE   = 3'd1,
    SRCH_CONFIRM   = 3'd2,
    SRCH_FOUND     = 3'd3,
    SRCH_NOT_FOUND = 3'd4,
    SRCH_ABORTED   = 3'd5
  } srch_state_e;

  // Search configuration from SRCH_CTRL and SRCH_THR
  typedef struct packed {
    logic [3:0]           bursts;
    logic [2:0]           period;
    logic [1:0]           n_id2_sel;
    logic                 lmax4;
    logic [3:0]           max_restarts;
    logic [PSS_THR_W-1:0] thr;
  } srch_cfg_t;

  // SSS correlation of one hypothesis, and a phase sum over bursts
  typedef struct packed {
    logic signed [X_W-1:0] im;
    logic signed [X_W-1:0] re;
  } sss_x_t;

  typedef struct packed {
    logic signed [Z_W-1:0] im;
    logic signed [Z_W-1:0] re;
  } sss_z_t;

  // Results of the burst processor after each burst
  typedef struct packed {
    logic [N_ID1_W-1:0]   n_id1;
    logic [SSB_HYP_W-1:0] ssb_idx;
    logic [S_W-1:0]       sss_metric;
    logic [T_W-1:0]       pbch_metric;
    logic signed [15:0]   cfo_frac;
    logic                 sss_pass;
    logic                 pbch_pass;
  } srch_result_t;

  // Bit i of an m-sequence of TS 38.211 section 7.4.2, from its first seven bits and taps
  function automatic logic [SEQ_LEN-1:0] sss_mseq(input logic [6:0] seed, input logic [6:0] taps);
    logic [SEQ_LEN-1:0] bits;
    bits[6:0] = seed;
    for (int unsigned i = 0; i < SEQ_LEN - 7; i++) begin
      bits[i+7] = ^(bits[i+:7] & taps);
    end
    return bits;
  endfunction

  // PSS x(i + 7) = x(i + 4) + x(i), SSS x0 the same, x1(i + 7) = x1(i + 1) + x1(i)
  localparam logic [SEQ_LEN-1:0] PSS_X = sss_mseq(7'b1110110, 7'b0010001);
  localparam logic [SEQ_LEN-1:0] SSS_X0 = sss_mseq(7'b0000001, 7'b0010001);
  localparam logic [SEQ_LEN-1:0] SSS_X1 = sss_mseq(7'b0000001, 7'b0000011);

endpackage
