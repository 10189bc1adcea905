// Noise variance from leave-one-out residuals

module pxo_chest_noise
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic clear,
    input  exp_t store_exp,
    input  logic double_symbol,
    input  logic noise_start,
    input  logic noise_end,
    output logic noise_done,

    // Noise weight of the walk's predictor row, registered by the ROM
    input logic [NW_W-1:0] noise_weight,

    // Filter sums of noise operations
    input logic     res_valid,
    input logic     res_noise,
    input logic     res_part,
    input logic     res_last_part,
    input logic     res_window_end,
    input acc_vec_t res_even,
    input acc_vec_t res_odd,
    input ls_vec_t  res_self,
    input logic     res_has_self,

    // Result of the walk
    output logic [N_ANT-1:0][15:0] nv,
    output exp_t                   nv_exp
);

  localparam int unsigned END_DELAY = 16;
  localparam int unsigned R_W = 24;
  localparam int unsigned SQ_W = 2 * R_W;
  localparam int unsigned Q_W = 48;
  localparam int unsigned NV_W = 16;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [R_W-1:0] res_t;
  typedef logic signed [SQ_W-1:0] sq_t;

  localparam int unsigned WEIGHT_W = 64;
  localparam logic [WEIGHT_W-1:0] WEIGHT_HALF = 64'd2048;

  acc_vec_t                                  part_sum_q;
  ls_vec_t                                   part_self_q;
  logic                                      n1_valid_q;
  logic                                      n1_window_end_q;
  res_t     [    N_ANT-1:0][            1:0] resid_q;
  logic                                      n2_valid_q;
  logic                                      n2_window_end_q;
  logic     [    N_ANT-1:0][       SQ_W-1:0] square_q;
  logic                                      n3_valid_q;
  logic                                      n3_window_end_q;
  logic     [    N_ANT-1:0][        Q_W-1:0] weighted_q;
  logic     [    N_ANT-1:0][NOISE_SUM_W-1:0] sum_q;
  logic     [    N_ANT-1:0][NOISE_SUM_W-1:0] latch_q;
  logic     [          9:0]                  windows_q;
  logic     [          9:0]                  latch_windows_q;
  logic     [END_DELAY-1:0]                  end_q;
  logic                                      done_q;
  logic     [    N_ANT-1:0][       NV_W-1:0] nv_q;
  exp_t                                      nv_exp_q;

  // Bits needed to write a sum
  function automatic logic [5:0] bit_length(input logic [NOISE_SUM_W-1:0] value);
    logic [5:0] length;
    length = '0;
    for (int unsigned b = 0; b < NOISE_SUM_W; b++) begin
      if (value[b]) begin
        length = 6'(b + 1);
      end
    end
    return length;
  endfunction

  // Hold the first part of a two-part window
  always_ff @(posedge clk) begin
    if (res_valid && res_noise && !res_last_part) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        part_sum_q[a].re <= res_even[a].re + res_odd[a].re;
        part_sum_q[a].im <= res_even[a].im + res_odd[a].im;
      end
      if (res_has_self) begin
        part_self_q <= res_self;
      end
    end
  end

  // Form the residual z - prediction, rounded to two fraction bits
  always_ff @(posedge clk) begin
    if (res_valid && res_noise && res_last_part) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        acc_t pred_re;
        acc_t pred_im;
        acc_t self_re;
        acc_t self_im;
        ls_t  self_part_re;
        ls_t  self_part_im;
        self_part_re = res_has_self ? res_self[a].re : part_self_q[a].re;
        self_part_im = res_has_self ? res_self[a].im : part_self_q[a].im;
        pred_re = res_even[a].re + res_odd[a].re + (res_part ? part_sum_q[a].re : acc_t'(0));
        pred_im = res_even[a].im + res_odd[a].im + (res_part ? part_sum_q[a].im : acc_t'(0));
        self_re = acc_t'(self_part_re) <<< COEF_FRAC;
        self_im = acc_t'(self_part_im) <<< COEF_FRAC;
        resid_q[a][0] <= R_W'((self_re - pred_re + acc_t'(1 << 10)) >>> 11);
        resid_q[a][1] <= R_W'((self_im - pred_im + acc_t'(1 << 10)) >>> 11);
      end
    end
  end

  // Square, weight and accumulate
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      square_q[a] <= unsigned'(sq_t'(resid_q[a][0]) * sq_t'(resid_q[a][0])) +
          unsigned'(sq_t'(resid_q[a][1]) * sq_t'(resid_q[a][1]));
      weighted_q[a] <= Q_W'((WEIGHT_W'(square_q[a]) * WEIGHT_W'(noise_weight) + WEIGHT_HALF) >> 12);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n1_valid_q <= 1'b0;
      n2_valid_q <= 1'b0;
      n3_valid_q <= 1'b0;
      end_q <= '0;
      done_q <= 1'b0;
    end else if (clear) begin
      n1_valid_q <= 1'b0;
      n2_valid_q <= 1'b0;
      n3_valid_q <= 1'b0;
      end_q <= '0;
      done_q <= 1'b0;
    end else begin
      n1_valid_q <= res_valid && res_noise && res_last_part;
      n2_valid_q <= n1_valid_q;
      n3_valid_q <= n2_valid_q;
      end_q <= {end_q[END_DELAY-2:0], noise_end};
      done_q <= end_q[END_DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    n1_window_end_q <= res_window_end;
    n2_window_end_q <= n1_window_end_q;
    n3_window_end_q <= n2_window_end_q;
  end

  // Keep the sum at every power-of-two count of windows
  always_ff @(posedge clk) begin
    if (noise_start) begin
      sum_q <= '0;
      latch_q <= '0;
      windows_q <= '0;
      latch_windows_q <= '0;
    end else if (n3_valid_q) begin
      logic [N_ANT-1:0][NOISE_SUM_W-1:0] sum_next;
      logic [9:0] count_next;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        sum_next[a] = sum_q[a] + NOISE_SUM_W'(weighted_q[a]);
      end
      sum_q <= sum_next;
      count_next = windows_q + 1'b1;
      if (n3_window_end_q) begin
        windows_q <= count_next;
        if ((count_next & (count_next - 1'b1)) == '0) begin
          latch_q <= sum_next;
          latch_windows_q <= count_next;
        end
      end
    end
  end

  // Scale the latched sums to 16 bits with one exponent
  always_ff @(posedge clk) begin
    if (end_q[END_DELAY-1]) begin
      logic [NOISE_SUM_W-1:0] largest;
      logic [5:0] shift;
      logic [4:0] count_log;
      largest = '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        largest = largest | latch_q[a];
      end
      shift = (bit_length(largest) > 6'(NV_W)) ? (bit_length(largest) - 6'(NV_W)) : '0;
      count_log = '0;
      for (int unsigned b = 0; b < 10; b++) begin
        if (latch_windows_q[b]) begin
          count_log = 5'(b + 1);
        end
      end
      for (int unsigned a = 0; a < N_ANT; a++) begin
        logic [NOISE_SUM_W:0] rounded;
        rounded = {1'b0, latch_q[a]};
        if (shift != '0) begin
          logic [NOISE_SUM_W:0] bias;
          bias = '0;
          bias[shift-1'b1] = 1'b1;
          rounded = (rounded + bias) >> shift;
        end
        nv_q[a] <= (rounded > (NOISE_SUM_W + 1)'(16'hFFFF)) ? 16'hFFFF : NV_W'(rounded);
      end
      if (latch_windows_q == '0) begin
        nv_exp_q <= '0;
      end else begin
        nv_exp_q <= exp_t'(shift) - 8'sd4 - exp_t'(count_log) + (store_exp <<< 1) - 8'sd1 -
            (double_symbol ? 8'sd1 : 8'sd0);
      end
    end
  end

  assign noise_done = done_q;
  assign nv = nv_q;
  assign nv_exp = nv_exp_q;

endmodule
