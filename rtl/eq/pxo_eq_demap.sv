// Equalizer max-log demapper

module pxo_eq_demap
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_clear,

    // Rotated layer estimates
    input logic                        rot_demap_valid_s10,
    input eq_zside_t                   rot_demap_side_s10,
    input zcplx_t    [ITEM_LAYERS-1:0] rot_demap_z_s10,

    // LLRs of two layers, bit b of layer l in llr[l][b]
    output logic                                               demap_pack_valid_s16,
    output eq_lside_t                                          demap_pack_side_s16,
    output logic      [ITEM_LAYERS-1:0][QM_MAX-1:0][LLR_W-1:0] demap_pack_llr_s16
);

  localparam int unsigned DIMS = 2;
  localparam int unsigned LEVELS = QM_MAX / DIMS;
  localparam int unsigned K_PROD_W = Z_W + 17;
  localparam int unsigned U_FRAC = 8;
  localparam int unsigned U_SHIFT = 16;
  localparam int unsigned G_PROD_W = SINR_W + SCALE_W;
  localparam int unsigned G_SHIFT = 12;
  localparam int unsigned DIFF_W = U_W + 1;
  localparam int unsigned SLOPE_W = 5;
  localparam int unsigned LLR_PROD_W = DIST_W + GAIN_W + 1;
  localparam int unsigned LLR_SHIFT = 18;
  localparam int unsigned U_MAX = (1 << (U_W - 1)) - 1;
  localparam int unsigned STAGES = 6;

  typedef logic signed [K_PROD_W-1:0] kprod_t;
  typedef logic signed [U_W-1:0] uval_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [DIST_W-1:0] dist_t;
  typedef logic signed [LLR_PROD_W-1:0] lprod_t;

  localparam logic [G_PROD_W-1:0] G_HALF = G_PROD_W'(1) << (G_SHIFT - 1);
  localparam logic [G_PROD_W-1:0] G_CAP = G_PROD_W'({GAIN_W{1'b1}});

  logic [STAGES-1:0] valid_q;
  eq_lside_t [STAGES-1:0] side_q;

  kprod_t [ITEM_LAYERS-1:0][DIMS-1:0] kprod_s11;
  logic [ITEM_LAYERS-1:0][G_PROD_W-1:0] gprod_s11;
  uval_t [ITEM_LAYERS-1:0][DIMS-1:0] u_s12;
  logic [ITEM_LAYERS-1:0][GAIN_W-1:0] gain_s12;
  slope_t [ITEM_LAYERS-1:0][DIMS-1:0][LEVELS-1:0] slope_s13;
  diff_t [ITEM_LAYERS-1:0][DIMS-1:0][LEVELS-1:0] diff_s13;
  logic [ITEM_LAYERS-1:0][GAIN_W-1:0] gain_s13;
  dist_t [ITEM_LAYERS-1:0][DIMS-1:0][LEVELS-1:0] dist_s14;
  logic [ITEM_LAYERS-1:0][GAIN_W-1:0] gain_s14;
  lprod_t [ITEM_LAYERS-1:0][DIMS-1:0][LEVELS-1:0] prod_s15;
  logic [ITEM_LAYERS-1:0][QM_MAX-1:0][LLR_W-1:0] llr_s16;

  logic [ITEM_LAYERS-1:0][DIMS-1:0][3:0] region;
  slope_t [ITEM_LAYERS-1:0][DIMS-1:0][LEVELS-1:0] slope;
  slope_t [ITEM_LAYERS-1:0][DIMS-1:0][LEVELS-1:0] centre;
  logic [16:0] k_scale;

  // Round and saturate a scaled dimension
  function automatic uval_t round_u(input kprod_t value);
    kprod_t shifted;
    shifted = (value + $signed(K_PROD_W'(1 << (U_SHIFT - 1)))) >>> U_SHIFT;
    if (shifted > $signed(K_PROD_W'(U_MAX))) begin
      return $signed(U_W'(U_MAX));
    end
    if (shifted < -$signed(K_PROD_W'(U_MAX))) begin
      return -$signed(U_W'(U_MAX));
    end
    return U_W'(shifted);
  endfunction

  // Round and cap a layer gain
  function automatic logic [GAIN_W-1:0] round_gain(input logic [G_PROD_W-1:0] value);
    logic [G_PROD_W-1:0] shifted;
    shifted = (value + G_HALF) >> G_SHIFT;
    if (shifted > G_CAP) begin
      return '1;
    end
    return GAIN_W'(shifted);
  endfunction

  // Round and saturate an LLR
  function automatic logic [LLR_W-1:0] round_llr(input lprod_t value);
    lprod_t shifted;
    shifted = (value + $signed(LLR_PROD_W'(1 << (LLR_SHIFT - 1)))) >>> LLR_SHIFT;
    if (shifted > $signed(LLR_PROD_W'(LLR_MAX))) begin
      return LLR_W'(LLR_MAX);
    end
    if (shifted < -$signed(LLR_PROD_W'(LLR_MAX))) begin
      return LLR_W'($unsigned(-$signed(LLR_PROD_W'(LLR_MAX))));
    end
    return LLR_W'($unsigned(shifted));
  endfunction

  // Valid and side pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctl_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], rot_demap_valid_s10};
    end
  end

  always_ff @(posedge clk) begin
    if (rot_demap_valid_s10) begin
      side_q[0] <= rot_demap_side_s10.lside;
    end
    for (int unsigned s = 1; s < STAGES; s++) begin
      if (valid_q[s-1]) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // Scale to constellation units and form the layer gains
  assign k_scale = {1'b0, eq_k(rot_demap_side_s10.lside.qam)};

  always_ff @(posedge clk) begin
    if (rot_demap_valid_s10) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        kprod_s11[l][0] <= K_PROD_W'(rot_demap_z_s10[l].re) * K_PROD_W'($signed(k_scale));
        kprod_s11[l][1] <= K_PROD_W'(rot_demap_z_s10[l].im) * K_PROD_W'($signed(k_scale));
        gprod_s11[l] <= G_PROD_W'(rot_demap_side_s10.sinr[l]) * G_PROD_W'(rot_demap_side_s10.llr_mult);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned d = 0; d < DIMS; d++) begin
          u_s12[l][d] <= round_u(kprod_s11[l][d]);
        end
        gain_s12[l] <= round_gain(gprod_s11[l]);
      end
    end
  end

  // Find the region and the nearest amplitudes of every bit
  always_comb begin
    for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
      for (int unsigned d = 0; d < DIMS; d++) begin
        uval_t half_unit;
        uval_t shifted;
        uval_t top;
        half_unit = $signed(U_W'(1) << side_q[1].qam);
        top = $signed(U_W'(2) << side_q[1].qam) - $signed(U_W'(1));
        shifted = (u_s12[l][d] >>> (U_FRAC + 1)) + half_unit;
        if (shifted < 0) begin
          region[l][d] = '0;
        end else if (shifted > top) begin
          region[l][d] = 4'($unsigned(top));
        end else begin
          region[l][d] = 4'($unsigned(shifted));
        end
      end
    end
  end

  for (genvar l = 0; l < ITEM_LAYERS; l++) begin : g_layer
    for (genvar d = 0; d < DIMS; d++) begin : g_dim
      for (genvar t = 0; t < LEVELS; t++) begin : g_level
        pxo_eq_demap_rom u_rom (
            .qam   (side_q[1].qam),
            .level (2'(t)),
            .region(region[l][d]),
            .slope (slope[l][d][t]),
            .centre(centre[l][d][t])
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned d = 0; d < DIMS; d++) begin
          for (int unsigned t = 0; t < LEVELS; t++) begin
            slope_s13[l][d][t] <= slope[l][d][t];
            diff_s13[l][d][t]  <= DIFF_W'(u_s12[l][d]) - (DIFF_W'(centre[l][d][t]) <<< U_FRAC);
          end
        end
      end
      gain_s13 <= gain_s12;
    end
  end

  // Distance terms, a quarter of Dq
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned d = 0; d < DIMS; d++) begin
          for (int unsigned t = 0; t < LEVELS; t++) begin
            dist_s14[l][d][t] <= DIST_W'(slope_s13[l][d][t]) * DIST_W'(diff_s13[l][d][t]);
          end
        end
      end
      gain_s14 <= gain_s13;
    end
  end

  // Scale by the layer gain
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned d = 0; d < DIMS; d++) begin
          for (int unsigned t = 0; t < LEVELS; t++) begin
            prod_s15[l][d][t] <= LLR_PROD_W'(dist_s14[l][d][t]) * $signed(LLR_PROD_W'(gain_s14[l]));
          end
        end
      end
    end
  end

  // Round, saturate and order the bits
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned t = 0; t < LEVELS; t++) begin
          for (int unsigned d = 0; d < DIMS; d++) begin
            llr_s16[l][2*t+d] <= round_llr(prod_s15[l][d][t]);
          end
        end
      end
    end
  end

  assign demap_pack_valid_s16 = valid_q[STAGES-1];
  assign demap_pack_side_s16  = side_q[STAGES-1];
  assign demap_pack_llr_s16   = llr_s16;

endmodule
