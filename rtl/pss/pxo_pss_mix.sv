// PSS SSB shift to DC

module pxo_pss_mix
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 pss_clear,
    input fft_size_e            ctl_fft_size,
    input logic      [RB_W-1:0] ctl_n_rb,
    input logic      [SC_W-1:0] ctl_ssb_center,

    input logic     top_mix_valid,
    input logic     top_mix_first,
    input ant_vec_t top_mix_vec,

    output logic     mix_fir_valid,
    output logic     mix_fir_first,
    output ant_vec_t mix_fir_vec
);

  // Phase step of the SSB offset
  logic signed [SC_W:0] offset_sc;
  logic [MIX_PHASE_W-1:0] phase_step;

  assign offset_sc = $signed(
      {1'b0, ctl_ssb_center}
  ) - $signed(
      (SC_W + 1)'(1)
  ) - $signed(
      (SC_W + 1)'(6 * 32'(ctl_n_rb))
  );
  assign phase_step = MIX_PHASE_W'($unsigned(offset_sc) << (2'd3 - 2'(ctl_fft_size)));

  // Advance the phase per vector
  logic [MIX_PHASE_W-1:0] phase_next_q;
  logic [MIX_PHASE_W-1:0] phase_now;

  assign phase_now = top_mix_first ? '0 : phase_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_next_q <= '0;
    end else if (pss_clear) begin
      phase_next_q <= '0;
    end else if (top_mix_valid) begin
      phase_next_q <= phase_now + phase_step;
    end
  end

  // Read the table
  logic signed [15:0] table_cos;
  logic signed [15:0] table_sin;

  pxo_sincos_rom u_sincos (
      .clk    (clk),
      .rd_en  (top_mix_valid),
      .rd_addr(phase_now[9:0]),
      .rd_cos (table_cos),
      .rd_sin (table_sin)
  );

  logic           s1_valid_q;
  logic           s1_first_q;
  logic     [1:0] s1_quadrant_q;
  ant_vec_t       s1_vec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= top_mix_valid && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (top_mix_valid) begin
      s1_first_q    <= top_mix_first;
      s1_quadrant_q <= phase_now[11:10];
      s1_vec_q      <= top_mix_vec;
    end
  end

  // Map the quadrant
  logic signed [15:0] quad_cos;
  logic signed [15:0] quad_sin;

  always_comb begin
    case (s1_quadrant_q)
      2'd0: begin
        quad_cos = table_cos;
        quad_sin = table_sin;
      end
      2'd1: begin
        quad_cos = -table_sin;
        quad_sin = table_cos;
      end
      2'd2: begin
        quad_cos = -table_cos;
        quad_sin = -table_sin;
      end
      default: begin
        quad_cos = table_sin;
        quad_sin = -table_cos;
      end
    endcase
  end

  logic               s2_valid_q;
  logic               s2_first_q;
  logic signed [15:0] s2_cos_q;
  logic signed [15:0] s2_sin_q;
  ant_vec_t           s2_vec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_first_q <= s1_first_q;
      s2_cos_q   <= quad_cos;
      s2_sin_q   <= quad_sin;
      s2_vec_q   <= s1_vec_q;
    end
  end

  // Multiply
  logic s3_valid_q;
  logic s3_first_q;
  logic signed [MIX_PROD_W-1:0] s3_re_cos_q[N_ANT];
  logic signed [MIX_PROD_W-1:0] s3_im_sin_q[N_ANT];
  logic signed [MIX_PROD_W-1:0] s3_im_cos_q[N_ANT];
  logic signed [MIX_PROD_W-1:0] s3_re_sin_q[N_ANT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_first_q <= s2_first_q;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        s3_re_cos_q[a] <= s2_vec_q[a].re * s2_cos_q;
        s3_im_sin_q[a] <= s2_vec_q[a].im * s2_sin_q;
        s3_im_cos_q[a] <= s2_vec_q[a].im * s2_cos_q;
        s3_re_sin_q[a] <= s2_vec_q[a].re * s2_sin_q;
      end
    end
  end

  // Sum, round and saturate
  localparam int unsigned SUM_W = MIX_PROD_W + 1;
  localparam int unsigned ROUND_W = SUM_W - 15;

  function automatic logic signed [SAMPLE_W-1:0] round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [  SUM_W-1:0] biased;
    logic signed [ROUND_W-1:0] rounded;
    biased  = value + SUM_W'(1 << 14);
    rounded = ROUND_W'(biased >>> 15);
    if (rounded > ROUND_W'(32767)) begin
      return SAMPLE_W'(32767);
    end
    if (rounded < -ROUND_W'(32767)) begin
      return -SAMPLE_W'(32767);
    end
    return SAMPLE_W'(rounded);
  endfunction

  ant_vec_t mixed;

  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      mixed[a].re = round_sat(SUM_W'(s3_re_cos_q[a]) + SUM_W'(s3_im_sin_q[a]));
      mixed[a].im = round_sat(SUM_W'(s3_im_cos_q[a]) - SUM_W'(s3_re_sin_q[a]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_fir_valid <= 1'b0;
    end else begin
      mix_fir_valid <= s3_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      mix_fir_first <= s3_first_q;
      mix_fir_vec   <= mixed;
    end
  end

endmodule
