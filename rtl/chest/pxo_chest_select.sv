// Automatic coefficient set choice

module pxo_chest_select
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     clear,
    input sel_cfg_t sel_cfg,

    // A slot's first occasion opens, and its noise walk ends
    input logic                                     occ0_open,
    input logic                                     meas_valid,
    input logic        [    OCC_W-1:0]              meas_occ,
    input logic        [    N_ANT-1:0][POWER_W-1:0] meas_power,
    input logic signed [   CORR_W-1:0]              meas_corr_re,
    input logic signed [   CORR_W-1:0]              meas_corr_im,
    input logic        [DMRS_RE_W-1:0]              meas_count,
    input exp_t                                     meas_exp,
    input logic                                     meas_type2,
    input abs_slot_t                                meas_slot,
    input logic        [    N_ANT-1:0][       15:0] meas_nv,
    input exp_t                                     meas_nv_exp,

    // Choice for the next slot
    output logic [2:0] auto_set,
    output logic       auto_pending,

    output logic        status_valid,
    output sel_status_t status
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned SUM_P_W = POWER_W + 2;
  localparam int unsigned SUM_NV_W = 18;
  localparam int unsigned Q_W = 32;
  localparam int unsigned LHS_W = Q_W + 16;

  typedef logic signed [11:0] figure_t;

  logic [STAGES-1:0] valid_q;
  logic [2:0] pending_q;
  logic [2:0] set_q;

  // Stage 1, sums
  logic [SUM_P_W-1:0] s1_power_q;
  logic [SUM_NV_W-1:0] s1_nv_q;
  logic signed [CORR_W-1:0] s1_corr_re_q;
  logic signed [CORR_W-1:0] s1_corr_im_q;
  logic [DMRS_RE_W-1:0] s1_count_q;
  exp_t s1_exp_q;
  exp_t s1_nv_exp_q;
  logic s1_type2_q;
  abs_slot_t s1_slot_q;

  // Stage 2, bit lengths
  logic [5:0] s2_shift_q;
  figure_t [3:0] s2_log_q;
  figure_t s2_snr;
  logic s2_snr_low_q;
  logic s2_snr_high_q;

  // Stage 3, normalized figures
  logic [SEL_P_W-1:0] s3_p_q;
  logic signed [15:0] s3_c_re_q;
  logic signed [15:0] s3_c_im_q;
  logic signed [7:0] s3_snr_q;

  // Stages 4 to 6, squares and the comparison
  logic [Q_W-1:0] s4_corr_re_sq_q;
  logic [Q_W-1:0] s4_corr_im_sq_q;
  logic [Q_W-1:0] s4_power_sq_q;
  logic [15:0] s4_threshold_q;
  logic [Q_W-1:0] s5_corr_sq_q;
  logic [LHS_W-1:0] s5_rhs_q;
  logic s6_narrow_q;
  logic [1:0] s6_index_q;

  // Figures carried to the status
  sel_status_t [STAGES-1:1] carry_q;

  // Bits needed to write a value
  function automatic logic [5:0] bit_length(input logic [63:0] value);
    logic [5:0] length;
    length = '0;
    for (int unsigned b = 0; b < 64; b++) begin
      if (value[b]) begin
        length = 6'(b + 1);
      end
    end
    return length;
  endfunction

  // Twice log2 of a positive value, rounded down to a half
  function automatic figure_t log_half(input logic [63:0] value);
    logic [5:0] length;
    logic below;
    length = bit_length(value);
    below  = (length >= 6'd2) ? value[length-6'd2] : 1'b0;
    return figure_t'({length - 6'd1, 1'b0}) + figure_t'(below);
  endfunction

  // Saturate a shifted correlation to 16 bits
  function automatic logic signed [15:0] sat16(input logic signed [CORR_W-1:0] value);
    if (value > CORR_W'(32767)) begin
      return 16'sd32767;
    end
    if (value < -CORR_W'(32767)) begin
      return -16'sd32767;
    end
    return 16'(value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], meas_valid && (meas_occ == '0)};
    end
  end

  // Sum power and noise over the antennas. Only occasion 0 is taken, because the later stages
  // read these registers up to four cycles on and another occasion's figures may follow closely.
  always_ff @(posedge clk) begin
    if (meas_valid && (meas_occ == '0)) begin
      s1_power_q <= SUM_P_W'(meas_power[0]) + SUM_P_W'(meas_power[1]) +
          SUM_P_W'(meas_power[2]) + SUM_P_W'(meas_power[3]);
      s1_nv_q <= SUM_NV_W'(meas_nv[0]) + SUM_NV_W'(meas_nv[1]) + SUM_NV_W'(meas_nv[2]) +
          SUM_NV_W'(meas_nv[3]);
      s1_corr_re_q <= meas_corr_re;
      s1_corr_im_q <= meas_corr_im;
      s1_count_q <= meas_count;
      s1_exp_q <= meas_exp;
      s1_nv_exp_q <= meas_nv_exp;
      s1_type2_q <= meas_type2;
      s1_slot_q <= meas_slot;
    end
  end

  // Find the shift and the logarithms
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      logic [5:0] length;
      length = bit_length(64'(s1_power_q));
      s2_shift_q <= (length > 6'(SEL_P_W)) ? (length - 6'(SEL_P_W)) : '0;
      s2_snr_low_q <= (s1_power_q == '0) || (s1_count_q == '0);
      s2_snr_high_q <= (s1_nv_q == '0);
      s2_log_q[0] <= log_half(64'(s1_power_q));
      s2_log_q[1] <= log_half(64'(s1_count_q));
      s2_log_q[2] <= log_half(64'(s1_nv_q));
      s2_log_q[3] <= figure_t'(20) + (figure_t'(s1_exp_q) <<< 2) - (figure_t'(s1_nv_exp_q) <<< 1);
      carry_q[1] <= '0;
      carry_q[1].abs_slot <= s1_slot_q;
    end
  end

  assign s2_snr = s2_log_q[0] - s2_log_q[1] - s2_log_q[2] + s2_log_q[3];

  // Normalize power and correlation, and limit the SNR figure
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_p_q <= SEL_P_W'(s1_power_q >> s2_shift_q);
      s3_c_re_q <= sat16(s1_corr_re_q >>> s2_shift_q);
      s3_c_im_q <= sat16(s1_corr_im_q >>> s2_shift_q);
      if (s2_snr_low_q) begin
        s3_snr_q <= -8'sd128;
      end else if (s2_snr_high_q || (s2_snr > figure_t'(127))) begin
        s3_snr_q <= 8'sd127;
      end else if (s2_snr < -figure_t'(128)) begin
        s3_snr_q <= -8'sd128;
      end else begin
        s3_snr_q <= 8'(s2_snr);
      end
      carry_q[2] <= carry_q[1];
      carry_q[2].shift <= SEL_SH_W'(s2_shift_q);
    end
  end

  // Square
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_corr_re_sq_q <= unsigned'(32'(s3_c_re_q) * 32'(s3_c_re_q));
      s4_corr_im_sq_q <= unsigned'(32'(s3_c_im_q) * 32'(s3_c_im_q));
      s4_power_sq_q <= Q_W'(s3_p_q) * Q_W'(s3_p_q);
      s4_threshold_q <= sel_cfg.ds_thr[s1_type2_q];
      carry_q[3] <= carry_q[2];
      carry_q[3].power <= s3_p_q;
      carry_q[3].corr_re <= s3_c_re_q;
      carry_q[3].corr_im <= s3_c_im_q;
      carry_q[3].snr <= s3_snr_q;
    end
  end

  // Scale the power by the threshold of the DMRS type, taken a stage early because the
  // threshold comes from the register block of another unit
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s5_corr_sq_q <= s4_corr_re_sq_q + s4_corr_im_sq_q;
      s5_rhs_q <= LHS_W'(s4_power_sq_q) * LHS_W'(s4_threshold_q);
      carry_q[4] <= carry_q[3];
    end
  end

  // Compare and pick the set
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      logic signed [7:0] snr;
      snr = carry_q[4].snr;
      s6_narrow_q <= (carry_q[4].power != '0) && ({s5_corr_sq_q, 16'b0} >= s5_rhs_q);
      if (snr >= signed'(sel_cfg.snr_thr[0])) begin
        s6_index_q <= 2'd0;
      end else if (snr >= signed'(sel_cfg.snr_thr[1])) begin
        s6_index_q <= 2'd1;
      end else if (snr >= signed'(sel_cfg.snr_thr[2])) begin
        s6_index_q <= 2'd2;
      end else begin
        s6_index_q <= 2'd3;
      end
      carry_q[5] <= carry_q[4];
    end
  end

  // Keep the choice and count the slots whose choice is still open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q <= '0;
      pending_q <= '0;
    end else if (clear) begin
      set_q <= '0;
      pending_q <= '0;
    end else begin
      if (valid_q[5]) begin
        set_q <= {s6_narrow_q, s6_index_q};
      end
      pending_q <= pending_q + 3'(occ0_open) - 3'(valid_q[5]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      carry_q[6] <= carry_q[5];
      carry_q[6].set <= {s6_narrow_q, s6_index_q};
      carry_q[6].narrow <= s6_narrow_q;
    end
  end

  assign auto_set = set_q;
  assign auto_pending = (pending_q != '0);
  assign status_valid = valid_q[6];
  assign status = carry_q[6];

endmodule
