// Equalizer drift rotation

module pxo_eq_rot
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_clear,

    // Phase inputs of the item, in step with the multiply
    input logic               join_rot_valid_s1,
    input kc_t                join_rot_kc_s1,
    input logic [PHASE_W-1:0] join_rot_step_s1,

    // Layer estimates
    input logic                        mac_rot_valid_s7,
    input eq_zside_t                   mac_rot_side_s7,
    input zcplx_t    [ITEM_LAYERS-1:0] mac_rot_z_s7,

    // Rotated estimates
    output logic                        rot_demap_valid_s10,
    output eq_zside_t                   rot_demap_side_s10,
    output zcplx_t    [ITEM_LAYERS-1:0] rot_demap_z_s10
);

  localparam int unsigned INDEX_W = 10;
  localparam int unsigned QUARTER_W = 8;
  localparam int unsigned TRIG_QUARTER = 256;
  localparam int unsigned ROM_W = 15;
  localparam int unsigned ROT_FRAC = 14;
  localparam int unsigned ROT_PROD_W = Z_W + TRIG_W;
  localparam int unsigned ROT_SUM_W = ROT_PROD_W + 1;
  localparam int unsigned Z_MAX = (1 << (Z_W - 1)) - 1;
  localparam int unsigned PHASE_STAGES = 5;
  localparam logic [QUARTER_W:0] QUARTER = (QUARTER_W + 1)'(TRIG_QUARTER);
  localparam int unsigned ROT_STAGES = 3;

  typedef struct packed {
    logic signed [TRIG_W-1:0] sin;
    logic signed [TRIG_W-1:0] cos;
  } trig_t;

  typedef struct packed {
    logic signed [ROT_PROD_W-1:0] re_cos;
    logic signed [ROT_PROD_W-1:0] im_sin;
    logic signed [ROT_PROD_W-1:0] re_sin;
    logic signed [ROT_PROD_W-1:0] im_cos;
  } rot_prod_t;

  typedef struct packed {
    logic signed [ROT_SUM_W-1:0] im;
    logic signed [ROT_SUM_W-1:0] re;
  } rot_sum_t;

  logic [PHASE_STAGES-1:0] phase_valid_q;
  logic [INDEX_W:0] phase_s2;
  logic [1:0] quadrant_s3;
  logic [QUARTER_W:0] sin_addr_s3;
  logic [QUARTER_W:0] cos_addr_s3;
  logic [1:0] quadrant_s4;
  logic [ROM_W-1:0] sin_rom_s4;
  logic [ROM_W-1:0] cos_rom_s4;
  trig_t trig_s5;
  trig_t trig_s6;
  trig_t trig_s7;

  logic [ROT_STAGES-1:0] valid_q;
  eq_zside_t [ROT_STAGES-1:0] side_q;
  rot_prod_t [ITEM_LAYERS-1:0] prod_s8;
  rot_sum_t [ITEM_LAYERS-1:0] sum_s9;
  zcplx_t [ITEM_LAYERS-1:0] z_s10;

  logic [INDEX_W-1:0] index;
  logic [QUARTER_W-1:0] offset;
  logic [ROM_W-1:0] sin_rom;
  logic [ROM_W-1:0] cos_rom;

  // Round a sum to z and saturate
  function automatic zval_t round_rot(input logic signed [ROT_SUM_W-1:0] value);
    logic signed [ROT_SUM_W-1:0] shifted;
    shifted = value >>> ROT_FRAC;
    if (shifted > $signed(ROT_SUM_W'(Z_MAX))) begin
      return zval_t'(Z_MAX);
    end
    if (shifted < -$signed(ROT_SUM_W'(Z_MAX))) begin
      return -zval_t'(Z_MAX);
    end
    return zval_t'(shifted);
  endfunction

  // Phase valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_q <= '0;
    end else if (ctl_dp_clear) begin
      phase_valid_q <= '0;
    end else begin
      phase_valid_q <= {phase_valid_q[PHASE_STAGES-2:0], join_rot_valid_s1};
    end
  end

  // Multiply the subcarrier by the step, modulo one turn
  always_ff @(posedge clk) begin
    if (join_rot_valid_s1) begin
      phase_s2 <= (INDEX_W + 1)
          '(($unsigned(PHASE_W'(join_rot_kc_s1)) * join_rot_step_s1) >> (PHASE_W - INDEX_W - 1));
    end
  end

  // Round to the table index and fold into one quadrant
  always_comb begin
    index  = phase_s2[INDEX_W:1] + INDEX_W'(phase_s2[0]);
    offset = index[QUARTER_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (phase_valid_q[0]) begin
      quadrant_s3 <= index[INDEX_W-1-:2];
      if (index[QUARTER_W]) begin
        sin_addr_s3 <= QUARTER - (QUARTER_W + 1)'(offset);
        cos_addr_s3 <= (QUARTER_W + 1)'(offset);
      end else begin
        sin_addr_s3 <= (QUARTER_W + 1)'(offset);
        cos_addr_s3 <= QUARTER - (QUARTER_W + 1)'(offset);
      end
    end
  end

  // Look up the quarter wave
  pxo_eq_trig_rom u_sin_rom (
      .addr (sin_addr_s3),
      .value(sin_rom)
  );

  pxo_eq_trig_rom u_cos_rom (
      .addr (cos_addr_s3),
      .value(cos_rom)
  );

  always_ff @(posedge clk) begin
    if (phase_valid_q[1]) begin
      quadrant_s4 <= quadrant_s3;
      sin_rom_s4  <= sin_rom;
      cos_rom_s4  <= cos_rom;
    end
  end

  // Apply the quadrant signs
  always_ff @(posedge clk) begin
    if (phase_valid_q[2]) begin
      trig_s5.sin <= quadrant_s4[1] ? -$signed(TRIG_W'(sin_rom_s4)) : $signed(TRIG_W'(sin_rom_s4));
      trig_s5.cos <= (quadrant_s4[1] != quadrant_s4[0]) ? -$signed(
          TRIG_W'(cos_rom_s4)
      ) : $signed(
          TRIG_W'(cos_rom_s4)
      );
    end
    if (phase_valid_q[3]) begin
      trig_s6 <= trig_s5;
    end
    if (phase_valid_q[4]) begin
      trig_s7 <= trig_s6;
    end
  end

  // Valid and side pipeline of the rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctl_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ROT_STAGES-2:0], mac_rot_valid_s7};
    end
  end

  always_ff @(posedge clk) begin
    if (mac_rot_valid_s7) begin
      side_q[0] <= mac_rot_side_s7;
    end
    for (int unsigned s = 1; s < ROT_STAGES; s++) begin
      if (valid_q[s-1]) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // Multiply by the rotation
  always_ff @(posedge clk) begin
    if (mac_rot_valid_s7) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        prod_s8[l].re_cos <= mac_rot_z_s7[l].re * trig_s7.cos;
        prod_s8[l].im_sin <= mac_rot_z_s7[l].im * trig_s7.sin;
        prod_s8[l].re_sin <= mac_rot_z_s7[l].re * trig_s7.sin;
        prod_s8[l].im_cos <= mac_rot_z_s7[l].im * trig_s7.cos;
      end
    end
  end

  // Sum with the rounding bias
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        sum_s9[l].re <= ROT_SUM_W'(prod_s8[l].re_cos) - ROT_SUM_W'(prod_s8[l].im_sin) + $signed(
            ROT_SUM_W'(1 << (ROT_FRAC - 1))
        );
        sum_s9[l].im <= ROT_SUM_W'(prod_s8[l].re_sin) + ROT_SUM_W'(prod_s8[l].im_cos) + $signed(
            ROT_SUM_W'(1 << (ROT_FRAC - 1))
        );
      end
    end
  end

  // Shift and saturate
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        z_s10[l].re <= round_rot(sum_s9[l].re);
        z_s10[l].im <= round_rot(sum_s9[l].im);
      end
    end
  end

  assign rot_demap_valid_s10 = valid_q[ROT_STAGES-1];
  assign rot_demap_side_s10 = side_q[ROT_STAGES-1];
  assign rot_demap_z_s10 = z_s10;

endmodule
