// PSS polyphase decimation filter

module pxo_pss_fir
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      pss_clear,
    input fft_size_e ctl_fft_size,

    input logic     mix_fir_valid,
    input logic     mix_fir_first,
    input ant_vec_t mix_fir_vec,

    output logic     fir_corr_valid,
    output ant_vec_t fir_corr_vec
);

  typedef struct packed {
    logic signed [FIR_ACC_W-1:0] im;
    logic signed [FIR_ACC_W-1:0] re;
  } fir_acc_t;

  typedef struct packed {
    logic signed [FIR_PROD_W-1:0] im;
    logic signed [FIR_PROD_W-1:0] re;
  } fir_prod_t;

  // Count the vector inside its decimation period
  logic [FIR_PHASE_W-1:0] decim_last;
  logic [FIR_PHASE_W-1:0] count_q;
  logic [            2:0] block_q;
  logic [FIR_PHASE_W-1:0] count_now;
  logic [            2:0] block_now;
  logic [FIR_PHASE_W-1:0] phase_now;
  logic [            2:0] slot_now;

  assign decim_last = FIR_PHASE_W'((32'd1 << pss_decim_log2(ctl_fft_size)) - 32'd1);
  assign count_now  = mix_fir_first ? '0 : count_q;
  assign block_now  = mix_fir_first ? '0 : block_q;
  assign phase_now  = (count_now == '0) ? '0 : decim_last + 1'b1 - count_now;
  assign slot_now   = block_now + {2'd0, (count_now != '0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      block_q <= '0;
    end else if (pss_clear) begin
      count_q <= '0;
      block_q <= '0;
    end else if (mix_fir_valid) begin
      if (count_now == decim_last) begin
        count_q <= '0;
        block_q <= block_now + 1'b1;
      end else begin
        count_q <= count_now + 1'b1;
        block_q <= block_now;
      end
    end
  end

  // Read the coefficients of this phase
  fir_coef_vec_t rom_coef;

  pxo_pss_fir_rom u_rom (
      .clk        (clk),
      .rd_en      (mix_fir_valid),
      .rd_fft_size(ctl_fft_size),
      .rd_phase   (phase_now),
      .rd_coef    (rom_coef)
  );

  logic           s1_valid_q;
  logic           s1_final_q;
  logic     [2:0] s1_slot_q;
  ant_vec_t       s1_vec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= mix_fir_valid && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (mix_fir_valid) begin
      s1_final_q <= (count_now == '0);
      s1_slot_q  <= slot_now;
      s1_vec_q   <= mix_fir_vec;
    end
  end

  // Multiply each accumulator's coefficient
  fir_coef_t [FIR_PHASES-1:0] slot_coef;

  always_comb begin
    for (int unsigned s = 0; s < FIR_PHASES; s++) begin
      slot_coef[s] = rom_coef[3'(s)-s1_slot_q];
    end
  end

  logic            s2_valid_q;
  logic            s2_final_q;
  logic      [2:0] s2_slot_q;
  fir_prod_t       s2_prod_q  [N_ANT][FIR_PHASES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_final_q <= s1_final_q;
      s2_slot_q  <= s1_slot_q;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned s = 0; s < FIR_PHASES; s++) begin
          s2_prod_q[a][s].re <= s1_vec_q[a].re * slot_coef[s];
          s2_prod_q[a][s].im <= s1_vec_q[a].im * slot_coef[s];
        end
      end
    end
  end

  // Decode the restart of each accumulator one cycle ahead
  logic [FIR_PHASES-1:0] restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '1;
    end else begin
      for (int unsigned s = 0; s < FIR_PHASES; s++) begin
        restart_q[s] <= pss_clear || (s1_valid_q && s1_final_q && (3'(s) == s1_slot_q));
      end
    end
  end

  // Accumulate, and take out the finished output
  fir_acc_t acc_q  [N_ANT][FIR_PHASES];
  fir_acc_t acc_sum[N_ANT][FIR_PHASES];

  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      for (int unsigned s = 0; s < FIR_PHASES; s++) begin
        acc_sum[a][s].re = acc_q[a][s].re + FIR_ACC_W'(s2_prod_q[a][s].re);
        acc_sum[a][s].im = acc_q[a][s].im + FIR_ACC_W'(s2_prod_q[a][s].im);
      end
    end
  end

  // An accumulator holds over an empty cycle. A clear restarts every accumulator one cycle late,
  // which drops the same products as an immediate clear because the valid chain is cut too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned s = 0; s < FIR_PHASES; s++) begin
          acc_q[a][s] <= '0;
        end
      end
    end else begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned s = 0; s < FIR_PHASES; s++) begin
          if (restart_q[s]) begin
            acc_q[a][s] <= '0;
          end else if (s2_valid_q) begin
            acc_q[a][s] <= acc_sum[a][s];
          end
        end
      end
    end
  end

  logic     s3_valid_q;
  fir_acc_t s3_out_q   [N_ANT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && s2_final_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_final_q) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        s3_out_q[a] <= acc_sum[a][s2_slot_q];
      end
    end
  end

  // Round by G - 1 and saturate
  logic [4:0] out_shift;

  assign out_shift = 5'd15 + 5'(ctl_fft_size);

  function automatic logic signed [SAMPLE_W-1:0] round_sat(input logic signed [FIR_ACC_W-1:0] value,
                                                           input logic [4:0] shift);
    logic signed [FIR_ACC_W-1:0] biased;
    logic signed [FIR_ACC_W-1:0] rounded;
    biased  = value + (FIR_ACC_W'(1) << (shift - 5'd1));
    rounded = biased >>> shift;
    if (rounded > FIR_ACC_W'(32767)) begin
      return SAMPLE_W'(32767);
    end
    if (rounded < -FIR_ACC_W'(32767)) begin
      return -SAMPLE_W'(32767);
    end
    return SAMPLE_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_corr_valid <= 1'b0;
    end else begin
      fir_corr_valid <= s3_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        fir_corr_vec[a].re <= round_sat(s3_out_q[a].re, out_shift);
        fir_corr_vec[a].im <= round_sat(s3_out_q[a].im, out_shift);
      end
    end
  end

endmodule
