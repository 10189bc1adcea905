// SSS correlation over the N_ID(1) hypotheses

module pxo_sss_corr
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,

    input logic       proc_corr_wait,
    input logic       proc_corr_pss_capture,
    input logic       proc_corr_coarse_capture,
    input logic       proc_corr_re_capture,
    input logic       proc_corr_product,
    input logic       proc_corr_sum,
    input logic       proc_corr_round,
    input logic       proc_corr_accumulate,
    input logic       proc_corr_select,
    input logic       proc_corr_square,
    input logic       proc_corr_square_sum,
    input logic       proc_corr_fetch,
    input logic       proc_corr_update,
    input logic [1:0] proc_corr_n_id2,

    input logic [SEQ_W-1:0] dmrs_corr_pss_idx,

    input logic     dmrs_srch_rd_valid,
    input ant_vec_t dmrs_srch_rd_data,

    output logic        [SSS_PASS_W-1:0] corr_proc_pass,
    output logic        [SSS_LANE_W-1:0] corr_proc_lane,
    output logic        [     SEQ_W-1:0] corr_proc_seq_m,
    output logic        [   N_ID1_W-1:0] corr_proc_lane_id,
    output sss_x_t                       corr_proc_lane_x,
    output logic        [       S_W-1:0] corr_proc_s_burst,
    output ant_vec_t                     corr_dmrs_re,
    output logic signed [       G_W-1:0] corr_dmrs_g_re,
    output logic signed [       G_W-1:0] corr_dmrs_g_im
);

  // SSS pass and subcarrier counters
  logic [SSS_PASS_W-1:0] pass_q;
  logic [     SEQ_W-1:0] seq_m_q;
  logic [     SEQ_W-1:0] pss_idx_q;
  logic [     SEQ_W-1:0] idx0_q    [SSS_LANES];
  logic [     SEQ_W-1:0] idx1_q    [SSS_LANES];
  logic [SSS_LANE_W-1:0] lane_q;

  function automatic logic [SEQ_W-1:0] seq_next(input logic [SEQ_W-1:0] index);
    return (index == SEQ_W'(SEQ_LEN - 1)) ? '0 : index + 1'b1;
  endfunction

  // Starting indices of each lane's sequences for N_ID(1) = 16 pass + lane
  logic [N_ID1_W-1:0] lane_n_id1[SSS_LANES];
  logic [SEQ_W-1:0] lane_m0[SSS_LANES];
  logic [SEQ_W-1:0] lane_m1[SSS_LANES];
  logic [SSS_PASS_W-1:0] pass_next;

  assign pass_next = proc_corr_update ? pass_q + 1'b1 : '0;

  always_comb begin
    for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
      lane_n_id1[lane] = N_ID1_W'(32'(pass_next) * SSS_LANES + lane);
      lane_m0[lane] = SEQ_W'(5 * 32'(proc_corr_n_id2));
      lane_m1[lane] = SEQ_W'(lane_n_id1[lane]);
      if (lane_n_id1[lane] >= 9'd224) begin
        lane_m0[lane] = SEQ_W'(30 + 5 * 32'(proc_corr_n_id2));
        lane_m1[lane] = SEQ_W'(lane_n_id1[lane] - 9'd224);
      end else if (lane_n_id1[lane] >= 9'd112) begin
        lane_m0[lane] = SEQ_W'(15 + 5 * 32'(proc_corr_n_id2));
        lane_m1[lane] = SEQ_W'(lane_n_id1[lane] - 9'd112);
      end
    end
  end

  // Channel of the PSS symbol and the SSS products
  ant_vec_t pss_re_q;
  ant_vec_t sss_re_q;
  logic signed [2*SAMPLE_W:0] g_prod_q[N_ANT][4];
  logic signed [G_SUM_W-1:0] g_sum_re_q;
  logic signed [G_SUM_W-1:0] g_sum_im_q;
  logic signed [G_W-1:0] g_re_q;
  logic signed [G_W-1:0] g_im_q;
  logic pss_sign_q;

  function automatic logic signed [G_W-1:0] g_round(input logic signed [G_SUM_W-1:0] value);
    logic signed [G_SUM_W-1:0] rounded;
    rounded = (value + G_SUM_W'(1 << (G_SHIFT - 1))) >>> G_SHIFT;
    if (rounded > G_SUM_W'((1 << (G_W - 1)) - 1)) begin
      return G_W'((1 << (G_W - 1)) - 1);
    end
    if (rounded < -G_SUM_W'((1 << (G_W - 1)) - 1)) begin
      return -G_W'((1 << (G_W - 1)) - 1);
    end
    return G_W'(rounded);
  endfunction

  // Correlation of the 16 lanes
  sss_x_t lane_x_q [SSS_LANES];
  logic   lane_sign[SSS_LANES];

  always_comb begin
    for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
      lane_sign[lane] = SSS_X0[idx0_q[lane]] ^ SSS_X1[idx1_q[lane]];
    end
  end

  // Square and round the selected lane
  sss_x_t                    lane_sel_q;
  logic signed [      X_W:0] sq_high_re_q;
  logic signed [      X_W:0] sq_high_im_q;
  sss_x_t                    sq_cross_q;
  sss_x_t                    sq_low_q;
  logic        [  2*X_W-1:0] sq_re_q;
  logic        [  2*X_W-1:0] sq_im_q;
  logic        [    S_W-1:0] s_burst_q;
  logic        [N_ID1_W-1:0] lane_id;

  assign lane_id           = N_ID1_W'(32'(pass_q) * SSS_LANES + 32'(lane_q));

  assign corr_proc_pass    = pass_q;
  assign corr_proc_lane    = lane_q;
  assign corr_proc_seq_m   = seq_m_q;
  assign corr_proc_lane_id = lane_id;
  assign corr_proc_lane_x  = lane_x_q[lane_q];
  assign corr_proc_s_burst = s_burst_q;

  // Keep every bit of the SSS power, saturated to the accumulator
  logic [2*X_W:0] s_full;

  assign s_full         = (2 * X_W + 1)'(sq_re_q) + (2 * X_W + 1)'(sq_im_q);
  assign corr_dmrs_re   = sss_re_q;
  assign corr_dmrs_g_re = g_re_q;
  assign corr_dmrs_g_im = g_im_q;

  // Walk the SSS subcarriers and lanes
  always_ff @(posedge clk) begin
    if (proc_corr_wait || proc_corr_update) begin
      pass_q    <= pass_next;
      seq_m_q   <= '0;
      lane_q    <= '0;
      pss_idx_q <= SEQ_W'(43 * 32'(proc_corr_n_id2));
      for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
        idx0_q[lane]   <= lane_m0[lane];
        idx1_q[lane]   <= lane_m1[lane];
        lane_x_q[lane] <= '0;
      end
      if (proc_corr_update) begin
        if (lane_q != SSS_LANE_W'(SSS_LANES - 1)) begin
          pass_q <= pass_q;
          lane_q <= lane_q + 1'b1;
          for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
            idx0_q[lane]   <= idx0_q[lane];
            idx1_q[lane]   <= idx1_q[lane];
            lane_x_q[lane] <= lane_x_q[lane];
          end
        end
      end
    end
    if (proc_corr_pss_capture && dmrs_srch_rd_valid) begin
      pss_re_q   <= dmrs_srch_rd_data;
      pss_sign_q <= PSS_X[pss_idx_q];
    end
    if (proc_corr_coarse_capture && dmrs_srch_rd_valid) begin
      pss_re_q   <= dmrs_srch_rd_data;
      pss_sign_q <= PSS_X[dmrs_corr_pss_idx];
    end
    if (proc_corr_re_capture && dmrs_srch_rd_valid) begin
      sss_re_q <= dmrs_srch_rd_data;
    end
    if (proc_corr_accumulate) begin
      seq_m_q   <= seq_m_q + 1'b1;
      pss_idx_q <= seq_next(pss_idx_q);
      for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
        idx0_q[lane] <= seq_next(idx0_q[lane]);
        idx1_q[lane] <= seq_next(idx1_q[lane]);
        if (lane_sign[lane]) begin
          lane_x_q[lane].re <= lane_x_q[lane].re - X_W'(g_re_q);
          lane_x_q[lane].im <= lane_x_q[lane].im - X_W'(g_im_q);
        end else begin
          lane_x_q[lane].re <= lane_x_q[lane].re + X_W'(g_re_q);
          lane_x_q[lane].im <= lane_x_q[lane].im + X_W'(g_im_q);
        end
      end
    end
  end

  // Form G, the SSS RE times the conjugate PSS channel, summed over antennas
  always_ff @(posedge clk) begin
    if (proc_corr_product) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        g_prod_q[a][0] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].re) * (2 * SAMPLE_W + 1)'(pss_re_q[a].re);
        g_prod_q[a][1] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].im) * (2 * SAMPLE_W + 1)'(pss_re_q[a].im);
        g_prod_q[a][2] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].im) * (2 * SAMPLE_W + 1)'(pss_re_q[a].re);
        g_prod_q[a][3] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].re) * (2 * SAMPLE_W + 1)'(pss_re_q[a].im);
      end
    end
    if (proc_corr_sum) begin
      g_sum_re_q <= G_SUM_W'(g_prod_q[0][0]) + G_SUM_W'(g_prod_q[0][1])
          + G_SUM_W'(g_prod_q[1][0]) + G_SUM_W'(g_prod_q[1][1])
          + G_SUM_W'(g_prod_q[2][0]) + G_SUM_W'(g_prod_q[2][1])
          + G_SUM_W'(g_prod_q[3][0]) + G_SUM_W'(g_prod_q[3][1]);
      g_sum_im_q <= G_SUM_W'(g_prod_q[0][2]) - G_SUM_W'(g_prod_q[0][3])
          + G_SUM_W'(g_prod_q[1][2]) - G_SUM_W'(g_prod_q[1][3])
          + G_SUM_W'(g_prod_q[2][2]) - G_SUM_W'(g_prod_q[2][3])
          + G_SUM_W'(g_prod_q[3][2]) - G_SUM_W'(g_prod_q[3][3]);
    end
    if (proc_corr_round) begin
      // The channel is H = Y d with d = 1 - 2x, so x = 1 negates the sum before rounding.
      if (pss_sign_q) begin
        g_re_q <= g_round(-g_sum_re_q);
        g_im_q <= g_round(-g_sum_im_q);
      end else begin
        g_re_q <= g_round(g_sum_re_q);
        g_im_q <= g_round(g_sum_im_q);
      end
    end
  end

  // Square a lane, round, and keep the running best
  always_ff @(posedge clk) begin
    if (proc_corr_select) begin
      lane_sel_q <= lane_x_q[lane_q];
    end
    // Square in two stages: x = 2^13 h + l with l unsigned gives
    // x^2 = 2^26 h^2 + 2^14 h l + l^2
    if (proc_corr_square) begin
      sq_high_re_q <= (X_W + 1)'($signed(
          lane_sel_q.re[X_W-1:13]
      ) * $signed(
          lane_sel_q.re[X_W-1:13]
      ));
      sq_high_im_q <= (X_W + 1)'($signed(
          lane_sel_q.im[X_W-1:13]
      ) * $signed(
          lane_sel_q.im[X_W-1:13]
      ));
      sq_cross_q.re <= X_W'($signed(
          lane_sel_q.re[X_W-1:13]
      ) * $signed(
          {1'b0, lane_sel_q.re[12:0]}
      ));
      sq_cross_q.im <= X_W'($signed(
          lane_sel_q.im[X_W-1:13]
      ) * $signed(
          {1'b0, lane_sel_q.im[12:0]}
      ));
      sq_low_q.re <= $signed(X_W'(lane_sel_q.re[12:0] * lane_sel_q.re[12:0]));
      sq_low_q.im <= $signed(X_W'(lane_sel_q.im[12:0] * lane_sel_q.im[12:0]));
    end
    if (proc_corr_square_sum) begin
      sq_re_q <= $unsigned(
          ((2 * X_W)'(sq_high_re_q) <<< 26) + ((2 * X_W)'(sq_cross_q.re) <<< 14)
          + (2 * X_W)'(sq_low_q.re)
      );
      sq_im_q <= $unsigned(
          ((2 * X_W)'(sq_high_im_q) <<< 26) + ((2 * X_W)'(sq_cross_q.im) <<< 14)
          + (2 * X_W)'(sq_low_q.im)
      );
    end
    if (proc_corr_fetch) begin
      s_burst_q <= (|s_full[2*X_W:S_W]) ? '1 : s_full[S_W-1:0];
    end
  end

endmodule
