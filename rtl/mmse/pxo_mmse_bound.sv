// Rounding bound of the LDL pivots

module pxo_mmse_bound
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic       in_valid,
    input ldl_state_t in_state,

    output logic           out_valid,
    output logic           out_flag,
    output logic [K_W-1:0] out_length
);

  localparam int unsigned T_W = L_W - BOUND_FRAC + 1;
  localparam int unsigned P_W = T_W + BOUND_M_W + 1;
  localparam int unsigned SUM_W = P_W + 2;
  localparam int unsigned N_W = 2 * BOUND_M_W + 4;
  localparam int unsigned LAT = RECIP_LAT + 1;
  localparam int unsigned HOLD = LAT - 2;
  localparam logic signed [P_W-1:0] P_HALF = P_W'(1) <<< (BOUND_FRAC - 1);
  localparam logic [N_W-1:0] N_ONE = N_W'(1) << (2 * BOUND_FRAC);
  localparam logic signed [L_W:0] T_HALF = (L_W + 1)'(1) <<< (BOUND_FRAC - 1);

  typedef struct packed {
    logic signed [T_W-1:0] im;
    logic signed [T_W-1:0] re;
  } cplx_t_t;

  typedef struct packed {
    logic signed [BOUND_M_W-1:0] im;
    logic signed [BOUND_M_W-1:0] re;
  } cplx_m_t;

  typedef struct packed {
    logic signed [P_W-1:0] im;
    logic signed [P_W-1:0] re;
  } cplx_p_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } cplx_sum_t;

  logic [LAT-1:0] valid_q;

  cplx_t_t [N_L-1:0] t_q;
  logic [N_LAYER-1:0][R_W-1:0] pivot_q[HOLD];
  logic [N_LAYER-1:0] clamped_q[HOLD];
  logic [N_LAYER-1:0] active_q[HOLD];

  cplx_t_t [N_L-1:0] t_hold_q[2];
  cplx_p_t p21_10_q;
  cplx_p_t p31_10_q;
  cplx_p_t p32_21_q;
  cplx_m_t m10_q[3];
  cplx_m_t m21_q[2];
  cplx_m_t m32_q[2];
  cplx_m_t m20_q;
  cplx_m_t m31_q;
  cplx_sum_t partial30_q[2];
  logic signed [T_W-1:0] t32_re_q;
  logic signed [T_W-1:0] t32_im_q;
  cplx_p_t p32_20_q;
  logic [N_W-1:0] square10_q;
  logic [N_W-1:0] square20_q;
  logic [N_W-1:0] square21_q;
  logic [N_W-1:0] square31_q;
  logic [N_W-1:0] square32_q;
  logic [N_W-1:0] norm1_q;
  logic [N_W-1:0] norm2_q;
  logic [N_W-1:0] norm3_part_q;
  cplx_m_t m30_q;
  logic [N_W-1:0] square30_q;
  logic signed [N_W:0] margin3_q;
  logic flag012_q;
  logic [K_W-1:0] length012_q;
  logic [K_W-1:0] length0123_q;
  logic active3_q;
  logic clamped3_q;
  logic flag_q;
  logic [K_W-1:0] length_q;

  logic [N_LAYER-1:0][R_W-1:0] pivot_used;
  logic [N_LAYER-1:0] clamped;
  cplx_t_t [N_L-1:0] t_round;
  cplx_sum_t m20_sum;
  cplx_sum_t m31_sum;
  cplx_sum_t m30_sum;
  logic [N_LAYER-1:0] bound_low;
  logic [N_LAYER-1:0] flagged;
  logic [N_LAYER-1:0][K_W-1:0] pivot_length;
  logic [K_W-1:0] length_max;
  logic low3;
  logic unused_state;

  // Round a product to the bound's fraction bits after negating it
  function automatic logic signed [SUM_W-1:0] neg_rnd(input logic signed [P_W-1:0] product);
    logic signed [P_W-1:0] negated;
    negated = -product + P_HALF;
    return SUM_W'(negated >>> BOUND_FRAC);
  endfunction

  function automatic logic signed [SUM_W-1:0] pos_rnd(input logic signed [P_W-1:0] product);
    logic signed [P_W-1:0] biased;
    biased = product + P_HALF;
    return SUM_W'(biased >>> BOUND_FRAC);
  endfunction

  function automatic logic signed [BOUND_M_W-1:0] sat_m(input logic signed [SUM_W-1:0] value);
    return BOUND_M_W'(pxo_sat(64'(value), BOUND_M_W));
  endfunction

  function automatic logic [N_W-1:0] square(input cplx_m_t value);
    return $unsigned(N_W'(value.re) * N_W'(value.re)) + $unsigned(N_W'(value.im) * N_W'(value.im));
  endfunction

  // Only the pivots, floors, multipliers and layers are read
  assign unused_state = ^{in_state.r, in_state.k, in_state.clamp, in_state.s[tri_index(
      1, 0
  )], in_state.s[tri_index(
      2, 0
  )], in_state.s[tri_index(
      2, 1
  )], in_state.s[tri_index(
      3, 0
  )], in_state.s[tri_index(
      3, 1
  )], in_state.s[tri_index(
      3, 2
  )], in_state.s[tri_index(
      0, 0
  )].im, in_state.s[tri_index(
      1, 1
  )].im, in_state.s[tri_index(
      2, 2
  )].im, in_state.s[tri_index(
      3, 3
  )].im};

  // Track valid through the bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAT-2:0], in_valid};
    end
  end

  // Clamp the pivots as the columns did and round the multipliers
  always_comb begin
    for (int unsigned j = 0; j < N_LAYER; j++) begin
      clamped[j] = in_state.active[j] &&
          (in_state.s[tri_index(j, j)].re < $signed(A_W'(in_state.floor[j])));
      pivot_used[j] = clamped[j] ? R_W'(in_state.floor[j]) :
          $unsigned(in_state.s[tri_index(j, j)].re);
    end
    for (int unsigned n = 0; n < N_L; n++) begin
      t_round[n].re = T_W'(((L_W + 1)'(in_state.l[n].re) + T_HALF) >>> BOUND_FRAC);
      t_round[n].im = T_W'(((L_W + 1)'(in_state.l[n].im) + T_HALF) >>> BOUND_FRAC);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      t_q <= t_round;
      pivot_q[0] <= pivot_used;
      clamped_q[0] <= clamped;
      active_q[0] <= in_state.active;
    end
    for (int unsigned n = 1; n < HOLD; n++) begin
      if (valid_q[n-1]) begin
        pivot_q[n]   <= pivot_q[n-1];
        clamped_q[n] <= clamped_q[n-1];
        active_q[n]  <= active_q[n-1];
      end
    end
  end

  // Form the products of two multipliers and the rows next to the diagonal
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      p21_10_q.re <= P_W'(t_q[l_index(
          2, 1
      )].re) * P_W'(t_q[l_index(
          1, 0
      )].re) - P_W'(t_q[l_index(
          2, 1
      )].im) * P_W'(t_q[l_index(
          1, 0
      )].im);
      p21_10_q.im <= P_W'(t_q[l_index(
          2, 1
      )].re) * P_W'(t_q[l_index(
          1, 0
      )].im) + P_W'(t_q[l_index(
          2, 1
      )].im) * P_W'(t_q[l_index(
          1, 0
      )].re);
      p31_10_q.re <= P_W'(t_q[l_index(
          3, 1
      )].re) * P_W'(t_q[l_index(
          1, 0
      )].re) - P_W'(t_q[l_index(
          3, 1
      )].im) * P_W'(t_q[l_index(
          1, 0
      )].im);
      p31_10_q.im <= P_W'(t_q[l_index(
          3, 1
      )].re) * P_W'(t_q[l_index(
          1, 0
      )].im) + P_W'(t_q[l_index(
          3, 1
      )].im) * P_W'(t_q[l_index(
          1, 0
      )].re);
      p32_21_q.re <= P_W'(t_q[l_index(
          3, 2
      )].re) * P_W'(t_q[l_index(
          2, 1
      )].re) - P_W'(t_q[l_index(
          3, 2
      )].im) * P_W'(t_q[l_index(
          2, 1
      )].im);
      p32_21_q.im <= P_W'(t_q[l_index(
          3, 2
      )].re) * P_W'(t_q[l_index(
          2, 1
      )].im) + P_W'(t_q[l_index(
          3, 2
      )].im) * P_W'(t_q[l_index(
          2, 1
      )].re);
      m10_q[0].re <= -BOUND_M_W'(t_q[l_index(1, 0)].re);
      m10_q[0].im <= -BOUND_M_W'(t_q[l_index(1, 0)].im);
      m21_q[0].re <= -BOUND_M_W'(t_q[l_index(2, 1)].re);
      m21_q[0].im <= -BOUND_M_W'(t_q[l_index(2, 1)].im);
      m32_q[0].re <= -BOUND_M_W'(t_q[l_index(3, 2)].re);
      m32_q[0].im <= -BOUND_M_W'(t_q[l_index(3, 2)].im);
      t_hold_q[0] <= t_q;
    end
  end

  // Finish rows 2 and 3 apart from the product with m20. The products above
  // were taken with t10 and t21, so their negation gives those with m10 and m21.
  always_comb begin
    m20_sum.re = -(SUM_W'(t_hold_q[0][l_index(2, 0)].re) + neg_rnd(p21_10_q.re));
    m20_sum.im = -(SUM_W'(t_hold_q[0][l_index(2, 0)].im) + neg_rnd(p21_10_q.im));
    m31_sum.re = -(SUM_W'(t_hold_q[0][l_index(3, 1)].re) + neg_rnd(p32_21_q.re));
    m31_sum.im = -(SUM_W'(t_hold_q[0][l_index(3, 1)].im) + neg_rnd(p32_21_q.im));
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      m20_q.re <= sat_m(m20_sum.re);
      m20_q.im <= sat_m(m20_sum.im);
      m31_q.re <= sat_m(m31_sum.re);
      m31_q.im <= sat_m(m31_sum.im);
      partial30_q[0].re <= SUM_W'(t_hold_q[0][l_index(3, 0)].re) + neg_rnd(p31_10_q.re);
      partial30_q[0].im <= SUM_W'(t_hold_q[0][l_index(3, 0)].im) + neg_rnd(p31_10_q.im);
      t32_re_q <= t_hold_q[0][l_index(3, 2)].re;
      t32_im_q <= t_hold_q[0][l_index(3, 2)].im;
      m10_q[1] <= m10_q[0];
      m21_q[1] <= m21_q[0];
      m32_q[1] <= m32_q[0];
    end
  end

  // Multiply t32 by m20 and square the finished entries
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      p32_20_q.re <= P_W'(t32_re_q) * P_W'(m20_q.re) - P_W'(t32_im_q) * P_W'(m20_q.im);
      p32_20_q.im <= P_W'(t32_re_q) * P_W'(m20_q.im) + P_W'(t32_im_q) * P_W'(m20_q.re);
      square10_q <= square(m10_q[1]);
      square20_q <= square(m20_q);
      square21_q <= square(m21_q[1]);
      square31_q <= square(m31_q);
      square32_q <= square(m32_q[1]);
      partial30_q[1] <= partial30_q[0];
    end
  end

  // Finish row 3 and the norms of rows 1 and 2
  always_comb begin
    m30_sum.re = -(partial30_q[1].re + pos_rnd(p32_20_q.re));
    m30_sum.im = -(partial30_q[1].im + pos_rnd(p32_20_q.im));
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      m30_q.re <= sat_m(m30_sum.re);
      m30_q.im <= sat_m(m30_sum.im);
      norm1_q <= N_ONE + square10_q;
      norm2_q <= N_ONE + square20_q + square21_q;
      norm3_part_q <= N_ONE + square31_q + square32_q;
    end
  end

  // Compare pivots 0 to 2 with their bounds and square the last entry
  always_comb begin
    for (int unsigned j = 0; j < N_LAYER; j++) begin
      pivot_length[j] = K_W'(bit_length(64'(pivot_q[HOLD-1][j])));
    end
    bound_low[0] = (N_W'(pivot_q[HOLD-1][0]) << BOUND_SHIFT) < N_ONE;
    bound_low[1] = (N_W'(pivot_q[HOLD-1][1]) << BOUND_SHIFT) < norm1_q;
    bound_low[2] = (N_W'(pivot_q[HOLD-1][2]) << BOUND_SHIFT) < norm2_q;
    bound_low[3] = 1'b0;
    flagged = active_q[HOLD-1] & (clamped_q[HOLD-1] | bound_low);
    length_max = '0;
    for (int unsigned j = 0; j < N_LAYER - 1; j++) begin
      if (flagged[j] && (pivot_length[j] > length_max)) begin
        length_max = pivot_length[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      square30_q <= square(m30_q);
      margin3_q <= $signed(
          {1'b0, N_W'(pivot_q[HOLD-1][3]) << BOUND_SHIFT}
      ) - $signed(
          {1'b0, norm3_part_q}
      );
      flag012_q <= |flagged[N_LAYER-2:0];
      length012_q <= length_max;
      length0123_q <= (pivot_length[3] > length_max) ? pivot_length[3] : length_max;
      active3_q <= active_q[HOLD-1][3];
      clamped3_q <= clamped_q[HOLD-1][3];
    end
  end

  // Compare pivot 3 and combine the flags
  assign low3 = active3_q && (clamped3_q || (margin3_q < $signed({1'b0, square30_q})));

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      flag_q   <= flag012_q || low3;
      length_q <= low3 ? length0123_q : length012_q;
    end
  end

  assign out_valid  = valid_q[LAT-1];
  assign out_flag   = flag_q;
  assign out_length = length_q;

endmodule
