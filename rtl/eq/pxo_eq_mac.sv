// Equalizer weight multiply and exponent

module pxo_eq_mac
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_clear,

    // Half-RE items
    input logic     join_mac_valid_s1,
    input eq_item_t join_mac_item_s1,

    // Layer estimates with 12 fraction bits
    output logic                        mac_rot_valid_s7,
    output eq_zside_t                   mac_rot_side_s7,
    output zcplx_t    [ITEM_LAYERS-1:0] mac_rot_z_s7
);

  localparam int unsigned PROD_W = ACC_W - 2;
  localparam int unsigned PAIR_W = ACC_W - 1;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned LEFT_MAX = 17;
  localparam int unsigned WIDE_W = ACC_W + LEFT_MAX + 1;
  localparam int unsigned Q_W = Z_W + 2;
  localparam int unsigned STAGES = 6;
  localparam int unsigned Z_MAX = (1 << (Z_W - 1)) - 1;

  typedef struct packed {
    logic signed [PROD_W-1:0] rr;
    logic signed [PROD_W-1:0] ii;
    logic signed [PROD_W-1:0] ri;
    logic signed [PROD_W-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } cprod_t;

  typedef struct packed {
    logic signed [PAIR_W-1:0] im;
    logic signed [PAIR_W-1:0] re;
  } cpair_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } cacc_t;

  typedef struct packed {
    logic signed [Q_W-1:0] im;
    logic signed [Q_W-1:0] re;
  } cq_t;

  logic [STAGES-1:0] valid_q;
  eq_zside_t [STAGES-1:0] side_q;
  etot_t [1:0] exp_q;

  prod_t [ITEM_LAYERS-1:0][N_ANT-1:0] prod_s2;
  cprod_t [ITEM_LAYERS-1:0][N_ANT-1:0] cprod_s3;
  cpair_t [ITEM_LAYERS-1:0][1:0] pair_s4;
  logic [SHIFT_W-1:0] rshift_s4;
  cacc_t [ITEM_LAYERS-1:0] acc_s5;
  logic [SHIFT_W-1:0] rshift_s5;
  cq_t [ITEM_LAYERS-1:0] q_s6;
  zcplx_t [ITEM_LAYERS-1:0] z_s7;

  logic signed [ETOT_W:0] rshift_full;

  // Clamp a shifted value to the width of q
  function automatic logic signed [Q_W-1:0] clamp_q(input logic signed [WIDE_W-1:0] value);
    logic signed [WIDE_W-1:0] limit;
    limit = $signed(WIDE_W'(1) << (Q_W - 1));
    if (value >= limit) begin
      return Q_W'(limit - $signed(WIDE_W'(1)));
    end
    if (value < -limit) begin
      return Q_W'(-limit);
    end
    return Q_W'(value);
  endfunction

  // Round q to z and saturate
  function automatic zval_t round_z(input logic signed [Q_W-1:0] value);
    logic signed [Q_W:0] half;
    half = ($signed({value[Q_W-1], value}) + $signed((Q_W + 1)'(1))) >>> 1;
    if (half > $signed((Q_W + 1)'(Z_MAX))) begin
      return zval_t'(Z_MAX);
    end
    if (half < -$signed((Q_W + 1)'(Z_MAX))) begin
      return -zval_t'(Z_MAX);
    end
    return zval_t'(half);
  endfunction

  // Valid and side pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctl_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], join_mac_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (join_mac_valid_s1) begin
      side_q[0] <= join_mac_item_s1.side.zside;
      exp_q[0]  <= join_mac_item_s1.side.exp_total;
    end
    if (valid_q[0]) begin
      exp_q[1] <= exp_q[0];
    end
    for (int unsigned s = 1; s < STAGES; s++) begin
      if (valid_q[s-1]) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // Multiply weights and samples
  always_ff @(posedge clk) begin
    if (join_mac_valid_s1) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          prod_s2[l][a].rr <= PROD_W'(join_mac_item_s1.w[l][a].re) * PROD_W'(join_mac_item_s1.y[a].re);
          prod_s2[l][a].ii <= PROD_W'(join_mac_item_s1.w[l][a].im) * PROD_W'(join_mac_item_s1.y[a].im);
          prod_s2[l][a].ri <= PROD_W'(join_mac_item_s1.w[l][a].re) * PROD_W'(join_mac_item_s1.y[a].im);
          prod_s2[l][a].ir <= PROD_W'(join_mac_item_s1.w[l][a].im) * PROD_W'(join_mac_item_s1.y[a].re);
        end
      end
    end
  end

  // Form the complex products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          cprod_s3[l][a].re <= prod_s2[l][a].rr - prod_s2[l][a].ii;
          cprod_s3[l][a].im <= prod_s2[l][a].ri + prod_s2[l][a].ir;
        end
      end
    end
  end

  // Sum antenna pairs and derive the shift
  always_comb begin
    rshift_full = $signed((ETOT_W + 1)'(LEFT_MAX - 1)) - (ETOT_W + 1)'(exp_q[1]);
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          pair_s4[l][p].re <= PAIR_W'(cprod_s3[l][2*p].re) + PAIR_W'(cprod_s3[l][2*p+1].re);
          pair_s4[l][p].im <= PAIR_W'(cprod_s3[l][2*p].im) + PAIR_W'(cprod_s3[l][2*p+1].im);
        end
      end
      if (rshift_full < 0) begin
        rshift_s4 <= '0;
      end else if (rshift_full > $signed((ETOT_W + 1)'(WIDE_W - 1))) begin
        rshift_s4 <= SHIFT_W'(WIDE_W - 1);
      end else begin
        rshift_s4 <= SHIFT_W'($unsigned(rshift_full));
      end
    end
  end

  // Sum all antennas
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        acc_s5[l].re <= ACC_W'(pair_s4[l][0].re) + ACC_W'(pair_s4[l][1].re);
        acc_s5[l].im <= ACC_W'(pair_s4[l][0].im) + ACC_W'(pair_s4[l][1].im);
      end
      rshift_s5 <= rshift_s4;
    end
  end

  // Apply the exponent, one bit above the rounding point
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        q_s6[l].re <= clamp_q((WIDE_W'(acc_s5[l].re) <<< LEFT_MAX) >>> rshift_s5);
        q_s6[l].im <= clamp_q((WIDE_W'(acc_s5[l].im) <<< LEFT_MAX) >>> rshift_s5);
      end
    end
  end

  // Round and saturate
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
        z_s7[l].re <= round_z(q_s6[l].re);
        z_s7[l].im <= round_z(q_s6[l].im);
      end
    end
  end

  assign mac_rot_valid_s7 = valid_q[STAGES-1];
  assign mac_rot_side_s7 = side_q[STAGES-1];
  assign mac_rot_z_s7 = z_s7;

endmodule
