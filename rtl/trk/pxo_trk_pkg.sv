// Tracking widths and constants

package pxo_trk_pkg;

  // CP correlation sums
  localparam int unsigned CP_PAIRS_MAX = 256;
  localparam int unsigned CP_PAIR_W = 8;
  localparam int unsigned CP_SUM_W = 42;
  localparam int unsigned CP_ENERGY_W = 43;

  // Normalized correlation and angle
  localparam int unsigned NORM_W = 17;
  localparam int unsigned NORM_ENERGY_W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned CORDIC_STEPS = 14;
  localparam int unsigned CORDIC_W = 21;

  // Loop states
  localparam int unsigned FLL_WORD_W = 44;
  localparam int unsigned FLL_FRAC_W = 12;
  localparam int unsigned FLL_RATE_W = 40;
  localparam int unsigned FLL_ERR_W = 23;
  localparam int unsigned DLL_W = 32;
  localparam int unsigned DLL_ERR_W = 27;

  // Register offsets inside the window
  localparam logic [5:0] TRK_CTRL = 6'h00;
  localparam logic [5:0] TRK_FLL_GAIN = 6'h04;
  localparam logic [5:0] TRK_DLL_GAIN = 6'h08;
  localparam logic [5:0] TRK_CP_THR = 6'h0C;
  localparam logic [5:0] TRK_DL_SLOTS = 6'h10;
  localparam logic [5:0] TRK_DL_SPECIAL = 6'h14;
  localparam logic [5:0] TRK_DL_SYMS = 6'h18;
  localparam logic [5:0] TRK_DLL_TARGET = 6'h1C;
  localparam logic [5:0] TRK_STATUS = 6'h20;
  localparam logic [5:0] TRK_NCO = 6'h24;
  localparam logic [5:0] TRK_TAU = 6'h28;
  localparam logic [5:0] TRK_RATE = 6'h2C;

  localparam logic [7:0] CP_THR_RESET = 8'd64;
  localparam logic [19:0] DL_SLOTS_RESET = 20'hFFFFF;

  // Loop registers
  typedef struct packed {
    logic               fll_en;
    logic               dll_en;
    logic [15:0]        fll_kp;
    logic [15:0]        fll_ki;
    logic [15:0]        dll_kp;
    logic [15:0]        dll_ki;
    logic [7:0]         cp_thr;
    logic [19:0]        dl_slots;
    logic [19:0]        dl_special;
    logic [13:0]        dl_syms;
    logic signed [15:0] dll_target;
  } trk_cfg_t;

  // Loop state shown in the read-only registers
  typedef struct packed {
    logic [15:0]        late;
    logic [15:0]        fll_updates;
    logic [31:0]        nco;
    logic signed [31:0] tau;
    logic signed [31:0] rate;
  } trk_state_t;

  // NCO step of a CFO hypothesis h, h x 2^31 / N
  function automatic logic [31:0] trk_hyp_step(input logic signed [2:0] hyp,
                                               input logic [3:0] fft_log2);
    return $unsigned(32'(hyp) <<< (5'd31 - 5'(fft_log2)));
  endfunction

  // Symmetric 16-bit saturation
  function automatic logic signed [15:0] trk_sat16(input logic signed [47:0] value);
    if (value > 48'sd32767) begin
      return 16'sd32767;
    end else if (value < -48'sd32767) begin
      return -16'sd32767;
    end
    return $signed(value[15:0]);
  endfunction

endpackage
