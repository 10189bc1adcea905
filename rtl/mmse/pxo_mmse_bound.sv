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
  localparam int unsigned P_W = T_W + BOUND_M_W;
  localparam int unsigned SUM_W = P_W + 2;
  localparam int unsigned SQ_W = 2 * BOUND_M_W;
  localparam int unsigned N_W = SQ_W + 4;
  localparam int unsigned LAT = 9;
  localparam logic signed [SUM_W-1:0] P_HALF = SUM_W'(1) <<< (BOUND_FRAC - 1);
  localparam logic signed [L_W:0] T_HALF = (L_W + 1)'(1) <<< (BOUND_FRAC - 1);
  localparam logic [N_W-1:0] N_ONE = N_W'(1) << (2 * BOUND_FRAC);

  typedef struct packed {
    logic signed [T_W-1:0] im;
    logic signed [T_W-1:0] re;
  } cplx_t_t;

  typedef struct packed {
    logic signed [BOUND_M_W-1:0] im;
    logic signed [BOUND_M_W-1:0] re;
  } cplx_m_t;

  // Four real products of one complex product
  typedef struct packed {
    logic signed [P_W-1:0] rr;
    logic signed [P_W-1:0] ii;
    logic signed [P_W-1:0] ri;
    logic signed [P_W-1:0] ir;
  } products_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } cplx_sum_t;

  typedef struct packed {
    logic [SQ_W-1:0] im;
    logic [SQ_W-1:0] re;
  } squares_t;

  logic [LAT-1:0] valid_q;

  cplx_t_t [N_L-1:0] t_q[4];
  logic [N_LAYER-1:0][R_W-1:0] pivot_q[7];
  logic [N_LAYER-1:0] clamped_q[7];
  logic [N_LAYER-1:0] active_q[7];

  products_t p21_10_q;
  products_t p31_10_q;
  products_t p32_21_q;
  cplx_m_t m10_q;
  cplx_m_t m21_q[3];
  cplx_m_t m32_q[3];
  cplx_sum_t x20_q;
  cplx_sum_t x31_q;
  cplx_sum_t x30_q;
  squares_t square10_q;
  cplx_m_t m20_q;
  cplx_m_t m31_q;
  cplx_sum_t partial30_q[2];
  logic [N_W-1:0] norm1_q[3];
  products_t p32_20_q;
  squares_t square20_q;
  squares_t square21_q;
  squares_t square31_q;
  squares_t square32_q;
  cplx_sum_t x32_q;
  logic [N_W-1:0] norm2_q;
  logic [N_W-1:0] norm3_part_q[2];
  cplx_m_t m30_q;
  logic [N_LAYER-2:0] low012_q;
  squares_t square30_q;
  logic signed [N_W+1:0] margin3_q;
  logic flag012_q;
  logic [K_W-1:0] length012_q;
  logic [K_W-1:0] length0123_q;
  logic low3_candidate_q;
  logic flag_q;
  logic [K_W-1:0] length_q;

  logic [N_LAYER-1:0][R_W-1:0] pivot_used;
  logic [N_LAYER-1:0] clamped;
  cplx_t_t [N_L-1:0] t_round;
  cplx_sum_t m20_sum;
  cplx_sum_t m31_sum;
  cplx_sum_t m30_sum;
  logic [N_LAYER-1:0] flagged;
  logic [N_LAYER-1:0][K_W-1:0] pivot_length;
  logic [K_W-1:0] length_max;
  logic signed [N_W+1:0] margin3_left;
  logic low3;
  logic unused_state;

  // Products of one complex multiply, each registered alone
  function automatic products_t complex_products(
      input logic signed [T_W-1:0] a_re, input logic signed [T_W-1:0] a_im,
      input logic signed [BOUND_M_W-1:0] b_re, input logic signed [BOUND_M_W-1:0] b_im);
    products_t out;
    out.rr = P_W'(a_re) * P_W'(b_re);
    out.ii = P_W'(a_im) * P_W'(b_im);
    out.ri = P_W'(a_re) * P_W'(b_im);
    out.ir = P_W'(a_im) * P_W'(b_re);
    return out;
  endfunction

  // Round a complex product to the bound's fraction bits, negated if asked
  function automatic cplx_sum_t round_product(input products_t product, input logic negate);
    cplx_sum_t sum;
    cplx_sum_t out;
    if (negate) begin
      sum.re = SUM_W'(product.ii) - SUM_W'(product.rr) + P_HALF;
      sum.im = P_HALF - SUM_W'(product.ri) - SUM_W'(product.ir);
    end else begin
      sum.re = SUM_W'(product.rr) - SUM_W'(product.ii) + P_HALF;
      sum.im = SUM_W'(product.ri) + SUM_W'(product.ir) + P_HALF;
    end
    out.re = sum.re >>> BOUND_FRAC;
    out.im = sum.im >>> BOUND_FRAC;
    return out;
  endfunction

  function automatic logic signed [BOUND_M_W-1:0] sat_m(input logic signed [SUM_W-1:0] value);
    return BOUND_M_W'(pxo_sat(64'(value), BOUND_M_W));
  endfunction

  function automatic squares_t squares(input cplx_m_t value);
    squares_t out;
    out.re = $unsigned(SQ_W'(value.re) * SQ_W'(value.re));
    out.im = $unsigned(SQ_W'(value.im) * SQ_W'(value.im));
    return out;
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
      t_q[0] <= t_round;
      pivot_q[0] <= pivot_used;
      clamped_q[0] <= clamped;
      active_q[0] <= in_state.active;
    end
    for (int unsigned n = 1; n < 7; n++) begin
      if (valid_q[n-1]) begin
        pivot_q[n]   <= pivot_q[n-1];
        clamped_q[n] <= clamped_q[n-1];
        active_q[n]  <= active_q[n-1];
      end
    end
    for (int unsigned n = 1; n < 4; n++) begin
      if (valid_q[n-1]) begin
        t_q[n] <= t_q[n-1];
      end
    end
  end

  // Multiply the multipliers of rows 2 and 3 by those of rows 1 and 2. The
  // products are taken with t10 and t21, and negated when rounded, because
  // m10 and m21 are their negatives.
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      p21_10_q <= complex_products(
          t_q[0][l_index(
              2, 1
          )].re,
          t_q[0][l_index(
              2, 1
          )].im,
          BOUND_M_W'(t_q[0][l_index(
              1, 0
          )].re),
          BOUND_M_W'(t_q[0][l_index(
              1, 0)].im)
      );
      p31_10_q <= complex_products(
          t_q[0][l_index(
              3, 1
          )].re,
          t_q[0][l_index(
              3, 1
          )].im,
          BOUND_M_W'(t_q[0][l_index(
              1, 0
          )].re),
          BOUND_M_W'(t_q[0][l_index(
              1, 0)].im)
      );
      p32_21_q <= complex_products(
          t_q[0][l_index(
              3, 2
          )].re,
          t_q[0][l_index(
              3, 2
          )].im,
          BOUND_M_W'(t_q[0][l_index(
              2, 1
          )].re),
          BOUND_M_W'(t_q[0][l_index(
              2, 1)].im)
      );
      m10_q.re <= -BOUND_M_W'(t_q[0][l_index(1, 0)].re);
      m10_q.im <= -BOUND_M_W'(t_q[0][l_index(1, 0)].im);
      m21_q[0].re <= -BOUND_M_W'(t_q[0][l_index(2, 1)].re);
      m21_q[0].im <= -BOUND_M_W'(t_q[0][l_index(2, 1)].im);
      m32_q[0].re <= -BOUND_M_W'(t_q[0][l_index(3, 2)].re);
      m32_q[0].im <= -BOUND_M_W'(t_q[0][l_index(3, 2)].im);
    end
  end

  // Round the products and square the entries next to the diagonal
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      x20_q <= round_product(p21_10_q, 1'b1);
      x30_q <= round_product(p31_10_q, 1'b1);
      x31_q <= round_product(p32_21_q, 1'b1);
      square10_q <= squares(m10_q);
      m21_q[1] <= m21_q[0];
      m32_q[1] <= m32_q[0];
    end
  end

  // Finish m20 and m31, and the norm of row 1
  always_comb begin
    m20_sum.re = -SUM_W'(t_q[2][l_index(2, 0)].re) - x20_q.re;
    m20_sum.im = -SUM_W'(t_q[2][l_index(2, 0)].im) - x20_q.im;
    m31_sum.re = -SUM_W'(t_q[2][l_index(3, 1)].re) - x31_q.re;
    m31_sum.im = -SUM_W'(t_q[2][l_index(3, 1)].im) - x31_q.im;
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      m20_q.re <= sat_m(m20_sum.re);
      m20_q.im <= sat_m(m20_sum.im);
      m31_q.re <= sat_m(m31_sum.re);
      m31_q.im <= sat_m(m31_sum.im);
      partial30_q[0].re <= SUM_W'(t_q[2][l_index(3, 0)].re) + x30_q.re;
      partial30_q[0].im <= SUM_W'(t_q[2][l_index(3, 0)].im) + x30_q.im;
      norm1_q[0] <= N_ONE + N_W'(square10_q.re) + N_W'(square10_q.im);
      m21_q[2] <= m21_q[1];
      m32_q[2] <= m32_q[1];
    end
  end

  // Multiply t32 by m20 and square the finished entries of rows 2 and 3
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      p32_20_q <= complex_products(
          t_q[3][l_index(3, 2)].re, t_q[3][l_index(3, 2)].im, m20_q.re, m20_q.im
      );
      square20_q <= squares(m20_q);
      square21_q <= squares(m21_q[2]);
      square31_q <= squares(m31_q);
      square32_q <= squares(m32_q[2]);
      partial30_q[1] <= partial30_q[0];
      norm1_q[1] <= norm1_q[0];
    end
  end

  // Round that product and add up the norms of rows 2 and 3 so far
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      x32_q <= round_product(p32_20_q, 1'b0);
      norm2_q <= N_ONE + N_W'(square20_q.re) + N_W'(square20_q.im) + N_W'(square21_q.re)
          + N_W'(square21_q.im);
      norm3_part_q[0] <= N_ONE + N_W'(square31_q.re) + N_W'(square31_q.im)
          + N_W'(square32_q.re) + N_W'(square32_q.im);
      norm1_q[2] <= norm1_q[1];
    end
  end

  // Finish m30 and compare pivots 0 to 2 with their bounds
  always_comb begin
    m30_sum.re = -partial30_q[1].re - x32_q.re;
    m30_sum.im = -partial30_q[1].im - x32_q.im;
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      m30_q.re <= sat_m(m30_sum.re);
      m30_q.im <= sat_m(m30_sum.im);
      low012_q[0] <= (N_W'(pivot_q[5][0]) << BOUND_SHIFT) < N_ONE;
      low012_q[1] <= (N_W'(pivot_q[5][1]) << BOUND_SHIFT) < norm1_q[2];
      low012_q[2] <= (N_W'(pivot_q[5][2]) << BOUND_SHIFT) < norm2_q;
      norm3_part_q[1] <= norm3_part_q[0];
    end
  end

  // Square m30 and collect the flags of pivots 0 to 2
  always_comb begin
    for (int unsigned j = 0; j < N_LAYER; j++) begin
      pivot_length[j] = K_W'(bit_length(64'(pivot_q[6][j])));
    end
    flagged[N_LAYER-2:0] = active_q[6][N_LAYER-2:0] & (clamped_q[6][N_LAYER-2:0] | low012_q);
    flagged[N_LAYER-1] = 1'b0;
    length_max = '0;
    for (int unsigned j = 0; j < N_LAYER - 1; j++) begin
      if (flagged[j] && (pivot_length[j] > length_max)) begin
        length_max = pivot_length[j];
      end
    end
    margin3_left = $signed({2'b00, N_W'(pivot_q[6][N_LAYER-1]) << BOUND_SHIFT}) -
        $signed({2'b00, norm3_part_q[1]});
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      square30_q <= squares(m30_q);
      margin3_q <= margin3_left;
      flag012_q <= |flagged;
      length012_q <= length_max;
      length0123_q <= (pivot_length[N_LAYER-1] > length_max) ? pivot_length[N_LAYER-1] : length_max;
      low3_candidate_q <= active_q[6][N_LAYER-1];
    end
  end

  // Compare pivot 3 with its bound and combine the flags
  logic clamped3_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      clamped3_q <= clamped_q[6][N_LAYER-1];
    end
  end

  assign low3 = low3_candidate_q && (clamped3_q || (margin3_q - $signed(
      {2'b00, N_W'(square30_q.re)}
  ) - $signed(
      {2'b00, N_W'(square30_q.im)}
  ) < 0));

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      flag_q   <= flag012_q || low3;
      length_q <= low3 ? length0123_q : length012_q;
    end
  end

  assign out_valid  = valid_q[LAT-1];
  assign out_flag   = flag_q;
  assign out_length = length_q;

endmodule
