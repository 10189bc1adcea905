// Channel estimation definitions

package pxo_chest_pkg;

  import pxo_pkg::*;

  // LS store
  localparam int unsigned N_PAGE = 4;
  localparam int unsigned PAGE_W = 2;
  localparam int unsigned N_BANK = 16;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned BANK_DEPTH = 205;
  localparam int unsigned BANK_ROW_W = 8;
  localparam int unsigned STORE_ADDR_W = 12;
  localparam int unsigned LS_W = RE_W;
  localparam logic [STORE_ADDR_W-1:0] REGION_TYPE1 = 12'd1638;
  localparam logic [STORE_ADDR_W-1:0] REGION_TYPE2 = 12'd1092;

  // Filter
  localparam int unsigned TAPS = 16;
  localparam int unsigned NOISE_TAPS = 32;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COEF_FRAC = 13;
  localparam int unsigned NW_W = 16;
  localparam int unsigned ACC_W = 39;
  localparam int unsigned P_W = 28;
  localparam int unsigned ROW_W = TAPS * COEF_W;
  localparam int unsigned NOISE_ROW_W = NOISE_TAPS * COEF_W + NW_W;
  localparam int unsigned ROM_ADDR_W = 10;
  localparam int unsigned NOISE_ADDR_W = 5;
  localparam int unsigned NOISE_WINDOWS_MAX = 512;

  // Phase and rotation
  localparam int unsigned PHASE_W = 20;
  localparam int unsigned ROT_LAT = 4;
  localparam int unsigned ROT_W = 16;
  localparam int unsigned SIN_ADDR_W = 11;
  localparam int unsigned SIN_W = 15;
  localparam logic [PHASE_W-1:0] CENTRE_WIDE = 20'd42467;
  localparam logic [PHASE_W-1:0] CENTRE_NARROW = 20'd15729;

  // DMRS power boosting removal, 1 / (sqrt(2) beta) in Q1.15 by CDM groups without data
  localparam logic [15:0] KAPPA_1 = 16'd23170;
  localparam logic [15:0] KAPPA_2 = 16'd16384;
  localparam logic [15:0] KAPPA_3 = 16'd13378;

  // Measurements
  localparam int unsigned POWER_W = 32;
  localparam int unsigned CORR_W = 36;
  localparam int unsigned NOISE_SUM_W = 60;
  localparam int unsigned MEAS_SHIFT = 16;

  // Output FIFO
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = 4;

  // Occasion records and frames
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned COMBOS = 4;
  localparam int unsigned FRAME_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ALPHA_W = 9;
  localparam int unsigned ALPHA_ONE = 256;
  localparam int unsigned ALIGN_MAX = 17;
  localparam int unsigned ALPHA_STAGES = 5;
  localparam int unsigned LOOK_STAGES = 3;

  // Set selection figures
  localparam int unsigned SEL_P_W = 15;
  localparam int unsigned SEL_SH_W = 5;

  typedef logic signed [LS_W-1:0] ls_t;
  typedef cplx_re_t ls_cplx_t;

  typedef ls_cplx_t [N_ANT-1:0] ls_vec_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } acc_cplx_t;

  typedef acc_cplx_t [N_ANT-1:0] acc_vec_t;

  // One occasion held in the LS store
  typedef struct packed {
    inflight_idx_t                 idx;
    logic [OCC_W-1:0]              occ;
    logic [PAGE_W-1:0]             page;
    logic                          double_symbol;
    exp_t                          exponent;
    logic [4:0]                    peak_bits;
    logic [2:0]                    wiener_set;
    logic [PHASE_W-1:0]            theta;
    logic [DMRS_RE_W-1:0]          count;
    logic [N_ANT-1:0][POWER_W-1:0] power;
    logic signed [CORR_W-1:0]      corr_re;
    logic signed [CORR_W-1:0]      corr_im;
  } occ_rec_t;

  // One filter operation, issued to the store and the ROMs
  typedef struct packed {
    logic                    noise;
    logic                    corr;
    logic                    corr_prev;
    logic [BANK_W:0]         corr_count;
    logic                    corr_end;
    logic [PAGE_W-1:0]       page;
    logic [STORE_ADDR_W-1:0] base;
    logic [ROM_ADDR_W-1:0]   row;
    logic                    reverse;
    logic [5:0]              length;
    logic                    part;
    logic                    last_part;
    logic                    complex_row;
    logic [4:0]              self_tap;
    logic                    window_end;
    logic [SLOT_W-1:0]       slot;
    logic                    set_end;
    logic [SC_W-1:0]         sc;
  } mac_op_t;

  // Group configuration for the output and noise stages
  typedef struct packed {
    inflight_idx_t           idx;
    logic [OCC_W-1:0]        group;
    logic                    double_symbol;
    logic [2:0]              layers;
    logic [N_LAYER-1:0][1:0] layer_slot;
    logic [N_LAYER-1:0]      layer_fd;
    logic [SC_W-1:0]         last_sc;
    logic [15:0]             kappa;
    logic [PHASE_W-1:0]      theta;
    logic [4:0]              h_shift;
    exp_t                    h_exp;
    exp_t                    store_exp;
    logic                    interp;
    logic [ALPHA_W-1:0]      alpha;
    logic [4:0]              h_shift_next;
    logic [4:0]              align;
    logic [4:0]              align_next;
    exp_t                    h_exp_out;
  } group_cfg_t;

  // Thresholds of the automatic set choice
  typedef struct packed {
    logic [1:0][15:0] ds_thr;
    logic [2:0][7:0]  snr_thr;
  } sel_cfg_t;

  // Figures of one automatic set choice
  typedef struct packed {
    logic [2:0]          set;
    logic                narrow;
    logic signed [7:0]   snr;
    abs_slot_t           abs_slot;
    logic [SEL_P_W-1:0]  power;
    logic [SEL_SH_W-1:0] shift;
    logic signed [15:0]  corr_re;
    logic signed [15:0]  corr_im;
  } sel_status_t;

  // Reciprocals of the distances in half symbols, 2^16 / d rounded, for d from 2 on
  function automatic logic [31:0][15:0] half_symbol_recips();
    logic [31:0][15:0] recips;
    recips = '0;
    for (int unsigned d = 2; d < 32; d++) begin
      recips[d] = 16'((131072 + d) / (2 * d));
    end
    return recips;
  endfunction

  localparam logic [31:0][15:0] HALF_SYMBOL_RECIP = half_symbol_recips();

  // Window of one combo for one output subcarrier
  typedef struct packed {
    logic [ROM_ADDR_W-1:0] row;
    logic                  reverse;
  } row_sel_t;

  // Row of the interpolator window (type, pairs) and output offset x from its first RE
  function automatic row_sel_t interp_row_sel(input logic type2, input logic [3:0] pairs,
                                              input logic signed [7:0] x);
    logic signed [7:0] span;
    logic signed [7:0] x_half;
    logic signed [7:0] x_eff;
    logic [6:0] base;
    row_sel_t sel;
    span = signed'({4'b0, pairs});
    if (!type2) begin
      x_half = (span <<< 1) - 8'sd1;
      sel.reverse = (x > x_half);
      x_eff = sel.reverse ? ((span <<< 2) - 8'sd2 - x) : x;
      case (pairs)
        4'd3: base = 7'd0;
        4'd6: base = 7'd7;
        default: base = 7'd20;
      endcase
      sel.row = ROM_ADDR_W'(base) + ROM_ADDR_W'(unsigned'(x_eff + 8'sd1));
    end else begin
      x_half = span * 8'sd3 - 8'sd3;
      sel.reverse = (x > x_half);
      x_eff = sel.reverse ? (span * 8'sd6 - 8'sd5 - x) : x;
      case (pairs)
        4'd2: base = 7'd37;
        4'd4: base = 7'd45;
        4'd6: base = 7'd59;
        default: base = 7'd79;
      endcase
      sel.row = ROM_ADDR_W'(base) + ROM_ADDR_W'(unsigned'(x_eff + 8'sd4));
    end
    return sel;
  endfunction

  // Row of the noise predictor for a window of length REs
  function automatic logic [3:0] noise_row_index(input logic type2, input logic [5:0] length);
    if (!type2) begin
      case (length)
        6'd6: return 4'd0;
        6'd12: return 4'd1;
        default: return 4'd2;
      endcase
    end
    return 4'(length >> 2) + 4'd2;
  endfunction

  // Windows with at most four REs of each cover use complex rows
  function automatic logic noise_row_complex(input logic type2, input logic [5:0] length);
    return type2 ? ((length == 6'd4) || (length == 6'd8)) : (length == 6'd6);
  endfunction

  // Reversed and conjugated complex row of the second prediction
  function automatic logic [3:0] noise_mirror_index(input logic type2, input logic [5:0] length);
    if (!type2) begin
      return 4'd11;
    end
    return (length == 6'd4) ? 4'd12 : 4'd13;
  endfunction

  // Alloc-relative subcarrier of RE j of CDM group g
  function automatic logic [SC_W-1:0] re_subcarrier(input logic type2, input logic [1:0] group,
                                                    input logic [DMRS_RE_W-1:0] re);
    logic [SC_W-1:0] pair;
    pair = SC_W'(re >> 1);
    if (!type2) begin
      return (pair << 2) + SC_W'({re[0], 1'b0}) + SC_W'(group);
    end
    return (pair << 2) + (pair << 1) + SC_W'(re[0]) + SC_W'({group, 1'b0});
  endfunction

endpackage
