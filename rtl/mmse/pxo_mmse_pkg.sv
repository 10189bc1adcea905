// MMSE solver definitions

package pxo_mmse_pkg;

  import pxo_pkg::*;

  // Fixed-point formats
  localparam int unsigned G_W = 36;
  localparam int unsigned A_W = 24;
  localparam int unsigned L_W = 26;
  localparam int unsigned L_F = 18;
  localparam int unsigned X_W = 32;
  localparam int unsigned R_W = 24;
  localparam int unsigned K_W = 5;
  localparam int unsigned NM_W = 18;
  localparam int unsigned U_W = 46;
  localparam int unsigned SH_W = 11;
  localparam int unsigned E_FRAC = 23;
  localparam int unsigned TABLE_BITS = 9;
  localparam int unsigned TABLE_W = 19;
  localparam int unsigned D_FLOOR = 256;
  localparam int unsigned FLOOR_SHIFT = 12;
  localparam int unsigned FLOOR_W = A_W - FLOOR_SHIFT;
  localparam int unsigned BOUND_FRAC = 9;
  localparam int unsigned BOUND_M_W = 20;
  localparam int unsigned BOUND_SHIFT = 15;
  localparam int unsigned UNIT = 1 << 21;
  localparam int unsigned BETA_MIN = 1 << 11;
  localparam int unsigned N_TRI = 10;
  localparam int unsigned N_L = 6;

  // Pipeline depths
  localparam int unsigned RECIP_LAT = 6;
  localparam int unsigned N_COLUMN = 8;
  localparam int unsigned ACCEPT_GAP = 6;
  localparam int unsigned LANE_GAP = 12;

  // Weight buffer geometry
  localparam int unsigned WSET_W = $bits(wset_t);
  localparam int unsigned BANK_DEPTH = HALF_SC_MAX;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);

  typedef logic signed [SH_W-1:0] shift_t;

  typedef struct packed {
    logic signed [G_W-1:0] im;
    logic signed [G_W-1:0] re;
  } cplx_g_t;

  typedef struct packed {
    logic signed [A_W-1:0] im;
    logic signed [A_W-1:0] re;
  } cplx_a_t;

  typedef struct packed {
    logic signed [L_W-1:0] im;
    logic signed [L_W-1:0] re;
  } cplx_l_t;

  typedef struct packed {
    logic signed [X_W-1:0] im;
    logic signed [X_W-1:0] re;
  } cplx_x_t;

  typedef cplx_x_t [N_LAYER-1:0] xvec_t;

  // Set identity carried beside the arithmetic
  typedef struct packed {
    inflight_idx_t   idx;
    logic [SC_W-1:0] sc;
    logic            half;
    logic [2:0]      layers;
  } set_meta_t;

  // Scaling results that the solve and post stages need
  typedef struct packed {
    set_meta_t                        meta;
    cplx16_t [N_LAYER-1:0][N_ANT-1:0] h;
    shift_t                           b_shift;
    logic [NM_W-1:0]                  noise;
    shift_t                           e_shift;
    shift_t                           exp_base;
  } side_t;

  // Factorization state passed from column to column
  typedef struct packed {
    cplx_a_t [N_TRI-1:0]             s;
    cplx_l_t [N_L-1:0]               l;
    logic [N_LAYER-1:0][R_W-1:0]     r;
    logic [N_LAYER-1:0][K_W-1:0]     k;
    logic [N_LAYER-1:0]              active;
    logic [N_LAYER-1:0][FLOOR_W-1:0] floor;
    logic                            clamp;
  } ldl_state_t;

  // Per-set operands of a solve lane
  typedef struct packed {
    side_t                       side;
    cplx_l_t [N_L-1:0]           l;
    logic [N_LAYER-1:0][R_W-1:0] r;
    logic [N_LAYER-1:0][K_W-1:0] k;
    logic [K_W-1:0]              k_min;
  } lane_op_t;

  // Solved set handed to the post stage
  typedef struct packed {
    side_t                       side;
    logic [K_W-1:0]              k_min;
    xvec_t [N_ANT-1:0]           w;
    logic [N_LAYER-1:0][X_W-1:0] q;
  } solved_t;

  // Index of element (i, j), i >= j, in the packed lower triangle
  function automatic int unsigned tri_index(input int unsigned i, input int unsigned j);
    return (i * (i + 1)) / 2 + j;
  endfunction

  // Index of multiplier l(i, j), i > j
  function automatic int unsigned l_index(input int unsigned i, input int unsigned j);
    return (i * (i - 1)) / 2 + j;
  endfunction

  // Pivot floor of a column from its diagonal element before the factorization
  function automatic logic [FLOOR_W-1:0] pivot_floor(input logic signed [A_W-1:0] diag);
    logic [FLOOR_W-1:0] scaled;
    scaled = FLOOR_W'($unsigned(diag) >> FLOOR_SHIFT);
    return (scaled < FLOOR_W'(D_FLOOR)) ? FLOOR_W'(D_FLOOR) : scaled;
  endfunction

  // Number of bits needed to write a non-negative value
  function automatic logic [6:0] bit_length(input logic [63:0] value);
    logic [6:0] length;
    length = '0;
    for (int unsigned b = 0; b < 64; b++) begin
      if (value[b]) begin
        length = 7'(b + 1);
      end
    end
    return length;
  endfunction

endpackage
