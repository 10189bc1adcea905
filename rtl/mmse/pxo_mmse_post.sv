// Bias removal, SINR and output scaling

module pxo_mmse_post
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic              in_valid,
    input solved_t           in_solved,
    input logic              in_flag,
    input logic    [K_W-1:0] in_flag_length,

    output logic                     out_valid,
    output wset_t                    out_wset,
    output inflight_idx_t            out_idx,
    output logic          [SC_W-1:0] out_sc,
    output logic                     out_half,
    output logic                     out_clamp
);

  localparam int unsigned MSE_P_W = NM_W + X_W;
  localparam int unsigned MSE_W = 64;
  localparam int unsigned WP_W = X_W + R_W + 1;
  localparam int unsigned SPLIT = X_W / 2;
  localparam int unsigned WLOW_W = SPLIT + R_W + 2;
  localparam int unsigned WHIGH_W = X_W - SPLIT + R_W + 1;
  localparam int unsigned ROW_LAT = 13;
  localparam int unsigned SINR_W = 16;
  localparam int unsigned MAN_W = U_W + 17;
  localparam int unsigned EXP_W_WIDE = SH_W + 1;
  localparam logic [MSE_W-1:0] MSE_ONE = MSE_W'(1) << E_FRAC;
  localparam logic [R_W-1:0] BETA_ONE = R_W'(1) << E_FRAC;
  localparam logic signed [WP_W-1:0] WP_ONE = WP_W'(1);
  localparam logic signed [MAN_W-1:0] MAN_ONE = MAN_W'(1);
  localparam logic signed [EXP_W_WIDE-1:0] EXP_MAX = EXP_W_WIDE'(127);
  localparam logic signed [EXP_W_WIDE-1:0] EXP_MIN = -EXP_W_WIDE'(128);
  localparam logic signed [EXP_W_WIDE-1:0] N_MAX = EXP_W_WIDE'(48);
  localparam logic signed [EXP_W_WIDE-1:0] N_MIN = -EXP_W_WIDE'(16);

  localparam logic signed [U_W-1:0] U_ZERO = '0;
  localparam exp_t EXP_ZERO = '0;

  typedef logic signed [EXP_W_WIDE-1:0] wide_exp_t;

  typedef struct packed {
    logic signed [U_W-1:0] im;
    logic signed [U_W-1:0] re;
  } cplx_u_t;

  typedef cplx_u_t [N_ANT-1:0] urow_t;

  typedef struct packed {
    logic signed [WP_W-1:0] im;
    logic signed [WP_W-1:0] re;
  } wprod_t;

  typedef struct packed {
    logic signed [WLOW_W-1:0]  low;
    logic signed [WHIGH_W-1:0] high;
  } wpartial_t;

  typedef struct packed {
    wpartial_t im;
    wpartial_t re;
  } wsplit_t;

  typedef struct packed {
    logic signed [SPLIT:0]       low;
    logic signed [X_W-SPLIT-1:0] high;
  } operand_t;

  typedef struct packed {
    operand_t im;
    operand_t re;
  } woperand_t;

  typedef struct packed {
    logic signed [MAN_W-1:0] im;
    logic signed [MAN_W-1:0] re;
  } man_t;

  // Row pipeline payload
  typedef struct packed {
    logic [LAYER_W-1:0]  layer;
    logic                active;
    cplx_x_t [N_ANT-1:0] w;
    inflight_idx_t       idx;
    logic [SC_W-1:0]     sc;
    logic                half;
    logic                clamp;
    shift_t              exp_base;
    logic [K_W-1:0]      k_min;
  } row_t;

  // Set held during output scaling
  typedef struct packed {
    inflight_idx_t                  idx;
    logic [SC_W-1:0]                sc;
    logic                           half;
    logic                           clamp;
    shift_t                         exp_base;
    logic [K_W-1:0]                 k_min;
    urow_t [N_LAYER-1:0]            u;
    logic [N_LAYER-1:0][SINR_W-1:0] sinr;
  } out_set_t;

  solved_t solved_q;
  logic flag_set_q;
  logic [K_W-1:0] flag_length_q;
  logic issue_q;
  logic [LAYER_W-1:0] issue_layer_q;

  logic [ROW_LAT-1:0] row_valid_q;
  row_t row_q[ROW_LAT];

  logic [MSE_P_W-1:0] mse_product_q;
  shift_t mse_shift_q;
  logic [MSE_W-1:0] mse_pre_q;
  logic mse_round_q;
  logic [R_W-1:0] mse_q;
  logic [X_W-1:0] flag_q_q;
  shift_t flag_shift_q;
  logic flag_on_q[2];
  logic [MSE_W-1:0] flag_pre_q;
  logic flag_round_q;
  logic [R_W-1:0] flag_mse_q;
  logic [R_W:0] report_sum;
  logic [R_W-1:0] report_mse;
  logic [R_W-1:0] mse_in_q;
  logic [R_W-1:0] beta_q;
  logic mse_zero_q;
  logic recip_e_zero;
  logic unused_recip_b_side;

  logic recip_e_valid;
  logic [R_W-1:0] recip_e_r;
  logic [K_W-1:0] recip_e_k;
  logic recip_b_valid;
  logic [R_W-1:0] recip_b_r;
  logic [K_W-1:0] recip_b_k;

  logic [R_W:0] sinr_pre_q;
  logic sinr_max_q;
  wsplit_t [N_ANT-1:0] wprod_q;
  woperand_t [N_ANT-1:0] woperand;
  wprod_t [N_ANT-1:0] wjoin;
  logic signed [R_W:0] recip_b_signed;
  logic [K_W-1:0] k_b_q;
  logic [SINR_W-1:0] sinr_q;
  wprod_t [N_ANT-1:0] wpre_q;
  wprod_t [N_ANT-1:0] wround;
  logic [SINR_W-1:0] sinr_row_q;
  urow_t urow_q;

  urow_t [N_LAYER-1:0] gather_u_q;
  logic [N_LAYER-1:0][SINR_W-1:0] gather_sinr_q;
  logic gather_done_q;
  out_set_t hold_q;

  logic [4:0] out_valid_q;
  logic [N_LAYER-1:0][U_W-1:0] row_mask_q;
  logic [U_W-1:0] set_mask_q;
  logic [6:0] set_length_q;
  wide_exp_t shift_q;
  exp_t w_exp_q;
  logic zero_q;
  man_t [N_LAYER-1:0][N_ANT-1:0] man_pre_q;
  wset_t wset_q;

  logic [X_W-1:0] q_positive;
  logic [MSE_W-1:0] mse_full;
  logic [MSE_W-1:0] flag_full;
  logic [R_W:0] sinr_full;
  logic [N_LAYER-1:0][2*N_ANT-1:0][U_W-1:0] magnitude;
  logic [N_LAYER-1:0][U_W-1:0] row_mask;
  logic [U_W-1:0] set_mask;
  wide_exp_t scale_t;
  wide_exp_t raw_exp;
  wide_exp_t clipped_exp;
  wide_exp_t man_shift;
  man_t [N_LAYER-1:0][N_ANT-1:0] man_round;

  // Hold the solved set and issue its layers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      solved_q <= in_solved;
      flag_set_q <= in_flag;
      flag_length_q <= in_flag_length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      issue_layer_q <= '0;
      row_valid_q <= '0;
    end else if (clear) begin
      issue_q <= 1'b0;
      issue_layer_q <= '0;
      row_valid_q <= '0;
    end else begin
      if (in_valid) begin
        issue_q <= 1'b1;
        issue_layer_q <= '0;
      end else if (issue_q) begin
        issue_q <= (issue_layer_q != LAYER_W'(N_LAYER - 1));
        issue_layer_q <= issue_layer_q + 1'b1;
      end
      row_valid_q <= {row_valid_q[ROW_LAT-2:0], issue_q};
    end
  end

  // Carry each row beside its arithmetic
  always_ff @(posedge clk) begin
    if (issue_q) begin
      row_q[0].layer <= issue_layer_q;
      row_q[0].active <= (32'(issue_layer_q) < 32'(solved_q.side.meta.layers));
      row_q[0].idx <= solved_q.side.meta.idx;
      row_q[0].sc <= solved_q.side.meta.sc;
      row_q[0].half <= solved_q.side.meta.half;
      row_q[0].clamp <= flag_set_q;
      row_q[0].exp_base <= solved_q.side.exp_base;
      row_q[0].k_min <= solved_q.k_min;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        row_q[0].w[a] <= solved_q.w[a][issue_layer_q];
      end
    end
    for (int unsigned n = 1; n < ROW_LAT; n++) begin
      if (row_valid_q[n-1]) begin
        row_q[n] <= row_q[n-1];
      end
    end
  end

  // Multiply the noise load by the diagonal of the inverse
  assign q_positive = solved_q.q[issue_layer_q][X_W-1] ? '0 : solved_q.q[issue_layer_q];

  always_ff @(posedge clk) begin
    if (issue_q) begin
      mse_product_q <= MSE_P_W'(solved_q.side.noise) * MSE_P_W'(q_positive);
      mse_shift_q   <= solved_q.side.e_shift + shift_t'(solved_q.k_min);
    end
  end

  // Scale the error to 23 fraction bits
  always_ff @(posedge clk) begin
    if (row_valid_q[0]) begin
      if (mse_shift_q > shift_t'(MSE_W)) begin
        mse_pre_q <= '0;
      end else if (mse_shift_q > 0) begin
        mse_pre_q <= MSE_W'(mse_product_q) >> (mse_shift_q - shift_t'(1));
      end else begin
        mse_pre_q <= MSE_W'(mse_product_q) << (-mse_shift_q);
      end
      mse_round_q <= (mse_shift_q > 0);
    end
  end

  assign mse_full = mse_round_q ? ((mse_pre_q + MSE_W'(1'b1)) >> 1) : mse_pre_q;

  // Take 2^b times the diagonal of the inverse for a flagged set
  always_ff @(posedge clk) begin
    if (issue_q) begin
      flag_q_q <= q_positive;
      flag_shift_q <= shift_t'(solved_q.k_min) - shift_t'(2) - shift_t'(flag_length_q);
      flag_on_q[0] <= (flag_length_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[0]) begin
      if (flag_shift_q > 0) begin
        flag_pre_q <= MSE_W'(flag_q_q) >> (flag_shift_q - shift_t'(1));
      end else begin
        flag_pre_q <= MSE_W'(flag_q_q) << (-flag_shift_q);
      end
      flag_round_q <= (flag_shift_q > 0);
      flag_on_q[1] <= flag_on_q[0];
    end
  end

  assign flag_full = flag_round_q ? ((flag_pre_q + MSE_W'(1'b1)) >> 1) : flag_pre_q;

  always_ff @(posedge clk) begin
    if (row_valid_q[1]) begin
      mse_q <= (mse_full > MSE_ONE) ? BETA_ONE : mse_full[R_W-1:0];
      if (!flag_on_q[1]) begin
        flag_mse_q <= '0;
      end else begin
        flag_mse_q <= (flag_full > MSE_ONE) ? BETA_ONE : flag_full[R_W-1:0];
      end
    end
  end

  // Add the flag term to the error that the SINR is taken from
  assign report_sum = (R_W + 1)'(mse_q) + (R_W + 1)'(flag_mse_q);
  assign report_mse = (report_sum > (R_W + 1)'(BETA_ONE)) ? BETA_ONE : report_sum[R_W-1:0];

  // Form the bias and start both reciprocals
  always_ff @(posedge clk) begin
    if (row_valid_q[2]) begin
      beta_q   <= ((BETA_ONE - mse_q) < R_W'(BETA_MIN)) ? R_W'(BETA_MIN) : BETA_ONE - mse_q;
      mse_in_q <= (report_mse == '0) ? R_W'(1) : report_mse;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[2]) begin
      mse_zero_q <= (report_mse == '0);
    end
  end

  pxo_mmse_recip #(
      .SIDE_W(1)
  ) u_recip_mse (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (row_valid_q[3]),
      .in_value (mse_in_q),
      .in_side  (mse_zero_q),
      .out_valid(recip_e_valid),
      .out_r    (recip_e_r),
      .out_k    (recip_e_k),
      .out_side (recip_e_zero)
  );

  // The bias needs no side band, so its flops are constant and removed in synthesis
  pxo_mmse_recip #(
      .SIDE_W(1)
  ) u_recip_beta (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (row_valid_q[3]),
      .in_value (beta_q),
      .in_side  (1'b0),
      .out_valid(recip_b_valid),
      .out_r    (recip_b_r),
      .out_k    (recip_b_k),
      .out_side (unused_recip_b_side)
  );

  // Scale the SINR and multiply the row by 1 / beta
  always_ff @(posedge clk) begin
    if (recip_e_valid) begin
      sinr_max_q <= recip_e_zero || (recip_e_k < K_W'(3'd4));
      sinr_pre_q <= {recip_e_r, 1'b0} >> (recip_e_k - K_W'(3'd4));
    end
  end

  // Split the row into halves
  assign recip_b_signed = $signed({1'b0, recip_b_r});

  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      woperand[a].re.low  = $signed({1'b0, row_q[9].w[a].re[SPLIT-1:0]});
      woperand[a].re.high = $signed(row_q[9].w[a].re[X_W-1:SPLIT]);
      woperand[a].im.low  = $signed({1'b0, row_q[9].w[a].im[SPLIT-1:0]});
      woperand[a].im.high = $signed(row_q[9].w[a].im[X_W-1:SPLIT]);
    end
  end

  // Multiply each half by 1 / beta
  // A full 32 x 25 product misses the clock, so the halves are joined before the shift.
  always_ff @(posedge clk) begin
    if (recip_b_valid) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        wprod_q[a].re.low  <= WLOW_W'(woperand[a].re.low) * WLOW_W'(recip_b_signed);
        wprod_q[a].re.high <= WHIGH_W'(woperand[a].re.high) * WHIGH_W'(recip_b_signed);
        wprod_q[a].im.low  <= WLOW_W'(woperand[a].im.low) * WLOW_W'(recip_b_signed);
        wprod_q[a].im.high <= WHIGH_W'(woperand[a].im.high) * WHIGH_W'(recip_b_signed);
      end
      k_b_q <= recip_b_k;
    end
  end

  // Join the halves
  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      wjoin[a].re = (WP_W'(wprod_q[a].re.high) <<< SPLIT) + WP_W'(wprod_q[a].re.low);
      wjoin[a].im = (WP_W'(wprod_q[a].im.high) <<< SPLIT) + WP_W'(wprod_q[a].im.low);
    end
  end

  assign sinr_full = ((sinr_pre_q + (R_W + 1)'(1'b1)) >> 1) - (R_W + 1)'(5'd16);

  always_ff @(posedge clk) begin
    if (row_valid_q[10]) begin
      if (!row_q[10].active) begin
        sinr_q <= '0;
      end else if (sinr_max_q) begin
        sinr_q <= '1;
      end else if (((sinr_pre_q + (R_W + 1)'(1'b1)) >> 1) < (R_W + 1)'(5'd16)) begin
        sinr_q <= '0;
      end else if (sinr_full > (R_W + 1)'(16'hFFFF)) begin
        sinr_q <= '1;
      end else begin
        sinr_q <= sinr_full[SINR_W-1:0];
      end
      for (int unsigned a = 0; a < N_ANT; a++) begin
        wpre_q[a].re <= wjoin[a].re >>> (k_b_q - K_W'(1'b1));
        wpre_q[a].im <= wjoin[a].im >>> (k_b_q - K_W'(1'b1));
      end
    end
  end

  // Round the unbiased row
  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      wround[a].re = (wpre_q[a].re + WP_ONE) >>> 1;
      wround[a].im = (wpre_q[a].im + WP_ONE) >>> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[11]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        urow_q[a].re <= row_q[11].active ? U_W'(wround[a].re) : U_ZERO;
        urow_q[a].im <= row_q[11].active ? U_W'(wround[a].im) : U_ZERO;
      end
      sinr_row_q <= sinr_q;
    end
  end

  // Gather the rows of the set
  always_ff @(posedge clk) begin
    if (row_valid_q[12]) begin
      gather_u_q[row_q[12].layer] <= urow_q;
      gather_sinr_q[row_q[12].layer] <= sinr_row_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_done_q <= 1'b0;
      out_valid_q   <= '0;
    end else if (clear) begin
      gather_done_q <= 1'b0;
      out_valid_q   <= '0;
    end else begin
      gather_done_q <= row_valid_q[12] && (row_q[12].layer == LAYER_W'(N_LAYER - 1));
      out_valid_q   <= {out_valid_q[3:0], gather_done_q};
    end
  end

  always_ff @(posedge clk) begin
    if (gather_done_q) begin
      hold_q.idx <= row_q[ROW_LAT-1].idx;
      hold_q.sc <= row_q[ROW_LAT-1].sc;
      hold_q.half <= row_q[ROW_LAT-1].half;
      hold_q.clamp <= row_q[ROW_LAT-1].clamp;
      hold_q.exp_base <= row_q[ROW_LAT-1].exp_base;
      hold_q.k_min <= row_q[ROW_LAT-1].k_min;
      hold_q.u <= gather_u_q;
      hold_q.sinr <= gather_sinr_q;
    end
  end

  // Gather the magnitude bits of each row. Their OR has the bit length of the largest
  // magnitude, which is all the exponent needs, without a chain of compares.
  always_comb begin
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        magnitude[v][2*a] =
            $unsigned(hold_q.u[v][a].re[U_W-1] ? -hold_q.u[v][a].re : hold_q.u[v][a].re);
        magnitude[v][2*a+1] =
            $unsigned(hold_q.u[v][a].im[U_W-1] ? -hold_q.u[v][a].im : hold_q.u[v][a].im);
      end
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      row_mask[v] = '0;
      for (int unsigned n = 0; n < 2 * N_ANT; n++) begin
        row_mask[v] = row_mask[v] | magnitude[v][n];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q[0]) begin
      row_mask_q <= row_mask;
    end
  end

  // Find the bit length of the largest magnitude of the set
  always_comb begin
    set_mask = '0;
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      set_mask = set_mask | row_mask_q[v];
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q[1]) begin
      set_mask_q   <= set_mask;
      set_length_q <= bit_length(64'(set_mask));
    end
  end

  // Choose the exponent and the mantissa shift
  always_comb begin
    scale_t = wide_exp_t'(set_length_q) - wide_exp_t'(SAMPLE_W - 1);
    raw_exp = scale_t + wide_exp_t'(hold_q.exp_base) - wide_exp_t'(hold_q.k_min);
    if (raw_exp > EXP_MAX) begin
      clipped_exp = EXP_MAX;
    end else if (raw_exp < EXP_MIN) begin
      clipped_exp = EXP_MIN;
    end else begin
      clipped_exp = raw_exp;
    end
    man_shift = scale_t + clipped_exp - raw_exp;
    if (man_shift > N_MAX) begin
      man_shift = N_MAX;
    end else if (man_shift < N_MIN) begin
      man_shift = N_MIN;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q[2]) begin
      shift_q <= man_shift;
      w_exp_q <= EXP_W'(clipped_exp);
      zero_q  <= (set_mask_q == '0);
    end
  end

  // Shift the mantissas to one bit above the result
  always_ff @(posedge clk) begin
    if (out_valid_q[3]) begin
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          if (shift_q > 0) begin
            man_pre_q[v][a].re <= MAN_W'(hold_q.u[v][a].re) >>> (shift_q - wide_exp_t'(1));
            man_pre_q[v][a].im <= MAN_W'(hold_q.u[v][a].im) >>> (shift_q - wide_exp_t'(1));
          end else begin
            man_pre_q[v][a].re <= MAN_W'(hold_q.u[v][a].re) <<< (-shift_q);
            man_pre_q[v][a].im <= MAN_W'(hold_q.u[v][a].im) <<< (-shift_q);
          end
        end
      end
    end
  end

  // Round, saturate and pack the weight set
  always_comb begin
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        man_round[v][a].re = (shift_q > 0) ? ((man_pre_q[v][a].re + MAN_ONE) >>> 1) : man_pre_q[v][a].re;
        man_round[v][a].im = (shift_q > 0) ? ((man_pre_q[v][a].im + MAN_ONE) >>> 1) : man_pre_q[v][a].im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q[4]) begin
      wset_q.w_exp <= zero_q ? EXP_ZERO : w_exp_q;
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          wset_q.w[v][a].re <= SAMPLE_W'(pxo_sat(64'(man_round[v][a].re), SAMPLE_W));
          wset_q.w[v][a].im <= SAMPLE_W'(pxo_sat(64'(man_round[v][a].im), SAMPLE_W));
        end
      end
      wset_q.sinr <= hold_q.sinr;
    end
  end

  logic write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else if (clear) begin
      write_q <= 1'b0;
    end else begin
      write_q <= out_valid_q[4];
    end
  end

  assign out_valid = write_q;
  assign out_wset = wset_q;
  assign out_idx = hold_q.idx;
  assign out_sc = hold_q.sc;
  assign out_half = hold_q.half;
  assign out_clamp = hold_q.clamp;

endmodule
