// PSS frequency hypotheses and antenna sum

module pxo_pss_comb
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pss_clear,

    input logic       corr_comb_valid,
    input pss_group_t corr_comb_group,

    output logic        comb_det_valid,
    output pss_metric_t comb_det_metric
);

  localparam int unsigned SUM_W = PSS_SUM_W;

  typedef struct packed {
    logic [31:0]          j;
    logic [1:0]           n_id2;
    logic [ANT_W-1:0]     ant;
    logic [PSS_HYP_W-1:0] hyp;
  } comb_tag_t;

  typedef struct packed {
    logic signed [PSS_PRE_W-1:0] im;
    logic signed [PSS_PRE_W-1:0] re;
  } pre_t;

  typedef struct packed {
    logic signed [PSS_ROT_W-1:0] im;
    logic signed [PSS_ROT_W-1:0] re;
  } rot_t;

  typedef struct packed {
    logic signed [PSS_TURN_W-1:0] im;
    logic signed [PSS_TURN_W-1:0] re;
  } turn_t;

  // Hold the group for its five hypotheses
  pss_group_t                 group_q;
  logic                       busy_q;
  logic       [PSS_HYP_W-1:0] hyp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      hyp_q  <= '0;
    end else if (pss_clear) begin
      busy_q <= 1'b0;
      hyp_q  <= '0;
    end else if (corr_comb_valid) begin
      busy_q <= 1'b1;
      hyp_q  <= '0;
    end else if (busy_q) begin
      if (hyp_q == PSS_HYP_W'(PSS_HYPS - 1)) begin
        busy_q <= 1'b0;
      end else begin
        hyp_q <= hyp_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (corr_comb_valid) begin
      group_q <= corr_comb_group;
    end
  end

  // Take the turn of each part, (-h p) mod 8 eighths
  logic [2:0] hyp_negated;
  logic [2:0] turn[PSS_PARTS];

  assign hyp_negated = 3'd2 - hyp_q;

  always_comb begin
    for (int unsigned p = 0; p < PSS_PARTS; p++) begin
      turn[p] = 3'(32'(hyp_negated) * p);
    end
  end

  // Form the odd-turn operands
  logic            k0_valid_q;
  comb_tag_t       k0_tag_q;
  pre_t            k0_pre_q    [PSS_PARTS];
  logic            k0_odd_q    [PSS_PARTS];
  logic      [1:0] k0_quarter_q[PSS_PARTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k0_valid_q <= 1'b0;
    end else begin
      k0_valid_q <= busy_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q) begin
      k0_tag_q.j     <= group_q.j;
      k0_tag_q.n_id2 <= group_q.n_id2;
      k0_tag_q.ant   <= group_q.ant;
      k0_tag_q.hyp   <= hyp_q;
      for (int unsigned p = 0; p < PSS_PARTS; p++) begin
        k0_odd_q[p]     <= turn[p][0];
        k0_quarter_q[p] <= turn[p][2:1];
        if (turn[p][0]) begin
          k0_pre_q[p].re <= PSS_PRE_W'(group_q.part[p].re) - PSS_PRE_W'(group_q.part[p].im);
          k0_pre_q[p].im <= PSS_PRE_W'(group_q.part[p].re) + PSS_PRE_W'(group_q.part[p].im);
        end else begin
          k0_pre_q[p].re <= PSS_PRE_W'(group_q.part[p].re);
          k0_pre_q[p].im <= PSS_PRE_W'(group_q.part[p].im);
        end
      end
    end
  end

  // Multiply by cos(pi/4) as two sums of shifted copies, 23,170 = 2^14 + 2^12 + 2^11 + 2^9 +
  // 2^7 + 2^1, or by one (2^15) for even turns. The product takes two stages to meet the clock.
  logic            k1p_valid_q;
  comb_tag_t       k1p_tag_q;
  rot_t            k1p_high_q   [PSS_PARTS];
  rot_t            k1p_low_q    [PSS_PARTS];
  logic      [1:0] k1p_quarter_q[PSS_PARTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1p_valid_q <= 1'b0;
    end else begin
      k1p_valid_q <= k0_valid_q && !pss_clear;
    end
  end

  function automatic logic signed [PSS_ROT_W-1:0] high_part(
      input logic signed [PSS_PRE_W-1:0] value, input logic odd);
    logic signed [PSS_ROT_W-1:0] wide;
    wide = PSS_ROT_W'(value);
    if (!odd) begin
      return wide <<< 15;
    end
    return (wide <<< 14) + (wide <<< 12) + (wide <<< 11);
  endfunction

  function automatic logic signed [PSS_ROT_W-1:0] low_part(input logic signed [PSS_PRE_W-1:0] value,
                                                           input logic odd);
    logic signed [PSS_ROT_W-1:0] wide;
    wide = PSS_ROT_W'(value);
    if (!odd) begin
      return '0;
    end
    return (wide <<< 9) + (wide <<< 7) + (wide <<< 1);
  endfunction

  always_ff @(posedge clk) begin
    if (k0_valid_q) begin
      k1p_tag_q <= k0_tag_q;
      for (int unsigned p = 0; p < PSS_PARTS; p++) begin
        k1p_quarter_q[p] <= k0_quarter_q[p];
        k1p_high_q[p].re <= high_part(k0_pre_q[p].re, k0_odd_q[p]);
        k1p_high_q[p].im <= high_part(k0_pre_q[p].im, k0_odd_q[p]);
        k1p_low_q[p].re  <= low_part(k0_pre_q[p].re, k0_odd_q[p]);
        k1p_low_q[p].im  <= low_part(k0_pre_q[p].im, k0_odd_q[p]);
      end
    end
  end

  logic            k1_valid_q;
  comb_tag_t       k1_tag_q;
  rot_t            k1_rot_q    [PSS_PARTS];
  logic      [1:0] k1_quarter_q[PSS_PARTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_valid_q <= 1'b0;
    end else begin
      k1_valid_q <= k1p_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (k1p_valid_q) begin
      k1_tag_q <= k1p_tag_q;
      for (int unsigned p = 0; p < PSS_PARTS; p++) begin
        k1_quarter_q[p] <= k1p_quarter_q[p];
        k1_rot_q[p].re  <= k1p_high_q[p].re + k1p_low_q[p].re;
        k1_rot_q[p].im  <= k1p_high_q[p].im + k1p_low_q[p].im;
      end
    end
  end

  // Round, then turn by quarters
  function automatic logic signed [PSS_TURN_W-1:0] round15(
      input logic signed [PSS_ROT_W-1:0] value);
    logic signed [PSS_ROT_W-1:0] biased;
    biased = value + PSS_ROT_W'(1 << 14);
    return PSS_TURN_W'(biased >>> 15);
  endfunction

  logic      k2_valid_q;
  comb_tag_t k2_tag_q;
  turn_t     k2_turn_q  [PSS_PARTS];
  turn_t     rounded    [PSS_PARTS];

  always_comb begin
    for (int unsigned p = 0; p < PSS_PARTS; p++) begin
      rounded[p].re = round15(k1_rot_q[p].re);
      rounded[p].im = round15(k1_rot_q[p].im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k2_valid_q <= 1'b0;
    end else begin
      k2_valid_q <= k1_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (k1_valid_q) begin
      k2_tag_q <= k1_tag_q;
      for (int unsigned p = 0; p < PSS_PARTS; p++) begin
        case (k1_quarter_q[p])
          2'd0: begin
            k2_turn_q[p].re <= rounded[p].re;
            k2_turn_q[p].im <= rounded[p].im;
          end
          2'd1: begin
            k2_turn_q[p].re <= -rounded[p].im;
            k2_turn_q[p].im <= rounded[p].re;
          end
          2'd2: begin
            k2_turn_q[p].re <= -rounded[p].re;
            k2_turn_q[p].im <= -rounded[p].im;
          end
          default: begin
            k2_turn_q[p].re <= rounded[p].im;
            k2_turn_q[p].im <= -rounded[p].re;
          end
        endcase
      end
    end
  end

  // Sum the parts
  logic                    k3_valid_q;
  comb_tag_t               k3_tag_q;
  logic signed [SUM_W-1:0] k3_re_q;
  logic signed [SUM_W-1:0] k3_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k3_valid_q <= 1'b0;
    end else begin
      k3_valid_q <= k2_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (k2_valid_q) begin
      k3_tag_q <= k2_tag_q;
      k3_re_q  <= SUM_W'(k2_turn_q[0].re) + SUM_W'(k2_turn_q[1].re) + SUM_W'(k2_turn_q[2].re)
          + SUM_W'(k2_turn_q[3].re);
      k3_im_q  <= SUM_W'(k2_turn_q[0].im) + SUM_W'(k2_turn_q[1].im) + SUM_W'(k2_turn_q[2].im)
          + SUM_W'(k2_turn_q[3].im);
    end
  end

  // Round by 8 and saturate to 20 bits
  localparam logic signed [SUM_W-1:0] Z_MAX = SUM_W'((1 << (PSS_Z_W - 1)) - 1);

  function automatic logic signed [PSS_Z_W-1:0] round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] biased;
    logic signed [SUM_W-1:0] rounded_value;
    biased        = value + SUM_W'(1 << (PSS_Z_SHIFT - 1));
    rounded_value = biased >>> PSS_Z_SHIFT;
    if (rounded_value > Z_MAX) begin
      return PSS_Z_W'(Z_MAX);
    end
    if (rounded_value < -Z_MAX) begin
      return -PSS_Z_W'(Z_MAX);
    end
    return PSS_Z_W'(rounded_value);
  endfunction

  logic                      k4_valid_q;
  comb_tag_t                 k4_tag_q;
  logic signed [PSS_Z_W-1:0] k4_re_q;
  logic signed [PSS_Z_W-1:0] k4_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k4_valid_q <= 1'b0;
    end else begin
      k4_valid_q <= k3_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (k3_valid_q) begin
      k4_tag_q <= k3_tag_q;
      k4_re_q  <= round_sat(k3_re_q);
      k4_im_q  <= round_sat(k3_im_q);
    end
  end

  // Square
  logic                     k5_valid_q;
  comb_tag_t                k5_tag_q;
  logic      [PSS_SQ_W-1:0] k5_re_sq_q;
  logic      [PSS_SQ_W-1:0] k5_im_sq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k5_valid_q <= 1'b0;
    end else begin
      k5_valid_q <= k4_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (k4_valid_q) begin
      k5_tag_q   <= k4_tag_q;
      k5_re_sq_q <= $unsigned(PSS_SQ_W'(k4_re_q) * PSS_SQ_W'(k4_re_q));
      k5_im_sq_q <= $unsigned(PSS_SQ_W'(k4_im_q) * PSS_SQ_W'(k4_im_q));
    end
  end

  // Add the squares
  logic                      k6_valid_q;
  comb_tag_t                 k6_tag_q;
  logic      [PSS_MAG_W-1:0] k6_mag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k6_valid_q <= 1'b0;
    end else begin
      k6_valid_q <= k5_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (k5_valid_q) begin
      k6_tag_q <= k5_tag_q;
      k6_mag_q <= PSS_MAG_W'(k5_re_sq_q) + PSS_MAG_W'(k5_im_sq_q);
    end
  end

  // Sum over the antennas, one running sum per hypothesis
  logic [PSS_METRIC_W-1:0] ant_sum_q[PSS_HYPS];
  logic [PSS_METRIC_W-1:0] ant_sum;

  assign ant_sum = ((k6_tag_q.ant == '0) ? '0 : ant_sum_q[k6_tag_q.hyp]) + PSS_METRIC_W'(k6_mag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned h = 0; h < PSS_HYPS; h++) begin
        ant_sum_q[h] <= '0;
      end
    end else if (pss_clear) begin
      for (int unsigned h = 0; h < PSS_HYPS; h++) begin
        ant_sum_q[h] <= '0;
      end
    end else if (k6_valid_q) begin
      ant_sum_q[k6_tag_q.hyp] <= ant_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_det_valid <= 1'b0;
    end else begin
      comb_det_valid <= k6_valid_q && (k6_tag_q.ant == 2'd3) && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (k6_valid_q && (k6_tag_q.ant == 2'd3)) begin
      comb_det_metric.j       <= k6_tag_q.j;
      comb_det_metric.n_id2   <= k6_tag_q.n_id2;
      comb_det_metric.cfo_hyp <= $signed(k6_tag_q.hyp) - PSS_HYP_W'(2);
      comb_det_metric.metric  <= ant_sum;
    end
  end

endmodule
