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
    input logic     res_complex,
    input logic     res_window_end,
    input acc_vec_t res_even,
    input acc_vec_t res_odd,
    input ls_vec_t  res_self,
    input logic     res_has_self,

    // Result of the walk
    output logic [N_ANT-1:0][15:0] nv,
    output exp_t                   nv_exp
);

  // The end delay must cover the store read, the filter and these stages. The last
  // sum now lands six cycles before the shift is picked.
  localparam int unsigned END_DELAY = 20;
  localparam int unsigned STAGES = 7;
  localparam int unsigned R_W = 26;
  localparam int unsigned SQ_W = 2 * R_W;
  localparam int unsigned Q_W = 52;
  localparam int unsigned RESID_SHIFT = 12;
  localparam int unsigned NV_W = 16;
  localparam int unsigned WEIGHT_W = SQ_W + NW_W + 1;
  localparam int unsigned HALF_W = SQ_W / 2;
  localparam int unsigned PART_W = HALF_W + NW_W;
  localparam int unsigned UPPER_W = WEIGHT_W - HALF_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [R_W-1:0] res_t;
  typedef logic signed [SQ_W-1:0] sq_t;

  localparam logic [WEIGHT_W-1:0] WEIGHT_HALF = WEIGHT_W'(2048);
  localparam acc_t RESID_HALF = acc_t'(1) <<< (RESID_SHIFT - 1);

  logic                                                  last_part;
  acc_vec_t                                              part_sum_q;
  ls_vec_t                                               part_self_q;
  logic     [   STAGES-1:0]                              valid_q;
  logic     [   STAGES-1:0]                              window_end_q;
  acc_vec_t                                              pred_q;
  acc_vec_t                                              self_q;
  res_t     [    N_ANT-1:0][            1:0]             resid_q;
  logic     [    N_ANT-1:0][            1:0][  SQ_W-1:0] part_square_q;
  logic     [    N_ANT-1:0][       SQ_W-1:0]             square_q;
  logic     [    N_ANT-1:0][            1:0][PART_W-1:0] part_product_q;
  logic     [    N_ANT-1:0][   WEIGHT_W-1:0]             product_q;
  logic     [    N_ANT-1:0][        Q_W-1:0]             weighted_q;
  logic     [    N_ANT-1:0][NOISE_SUM_W-1:0]             sum_q;
  logic     [    N_ANT-1:0][NOISE_SUM_W-1:0]             latch_q;
  logic     [          9:0]                              windows_q;
  logic     [          9:0]                              latch_windows_q;
  logic     [END_DELAY+1:0]                              end_q;
  logic     [          5:0]                              shift_q;
  logic     [          4:0]                              count_log_q;
  logic     [    N_ANT-1:0][       NV_W-1:0]             nv_q;
  exp_t                                                  nv_exp_q;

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

  // Sum the prediction and align the predicted RE
  assign last_part = res_valid && res_noise && res_last_part;

  always_ff @(posedge clk) begin
    if (last_part) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        ls_t self_re;
        ls_t self_im;
        self_re = res_has_self ? res_self[a].re : part_self_q[a].re;
        self_im = res_has_self ? res_self[a].im : part_self_q[a].im;
        if (res_part && res_complex) begin
          // Second part of a complex row: add j times the sums of the imaginary coefficients
          pred_q[a].re <= part_sum_q[a].re - res_even[a].im - res_odd[a].im;
          pred_q[a].im <= part_sum_q[a].im + res_even[a].re + res_odd[a].re;
        end else begin
          pred_q[a].re <= res_even[a].re + res_odd[a].re +
              (res_part ? part_sum_q[a].re : acc_t'(0));
          pred_q[a].im <= res_even[a].im + res_odd[a].im +
              (res_part ? part_sum_q[a].im : acc_t'(0));
        end
        self_q[a].re <= acc_t'(self_re) <<< COEF_FRAC;
        self_q[a].im <= acc_t'(self_im) <<< COEF_FRAC;
      end
    end
  end

  // Form the residual z - prediction, rounded to one fraction bit
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        resid_q[a][0] <= R_W'((self_q[a].re - pred_q[a].re + RESID_HALF) >>> RESID_SHIFT);
        resid_q[a][1] <= R_W'((self_q[a].im - pred_q[a].im + RESID_HALF) >>> RESID_SHIFT);
      end
    end
  end

  // Square and add
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          part_square_q[a][c] <= unsigned'(sq_t'(resid_q[a][c]) * sq_t'(resid_q[a][c]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        square_q[a] <= part_square_q[a][0] + part_square_q[a][1];
      end
    end
  end

  // Weight in two halves, join and round
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          part_product_q[a][h] <= PART_W'(square_q[a][h*HALF_W+:HALF_W]) * PART_W'(noise_weight);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        product_q[a] <= {
          UPPER_W'(part_product_q[a][1]) + UPPER_W'(part_product_q[a][0][PART_W-1:HALF_W]),
          part_product_q[a][0][HALF_W-1:0]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        weighted_q[a] <= Q_W'((product_q[a] + WEIGHT_HALF) >> 12);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      end_q   <= '0;
    end else if (clear) begin
      valid_q <= '0;
      end_q   <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], last_part};
      end_q   <= {end_q[END_DELAY:0], noise_end};
    end
  end

  always_ff @(posedge clk) begin
    if (last_part) begin
      window_end_q[0] <= res_window_end;
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        window_end_q[stage] <= window_end_q[stage-1];
      end
    end
  end

  // Keep the sum at every power-of-two count of windows
  always_ff @(posedge clk) begin
    if (noise_start) begin
      sum_q <= '0;
      latch_q <= '0;
      windows_q <= '0;
      latch_windows_q <= '0;
    end else if (valid_q[STAGES-1]) begin
      logic [N_ANT-1:0][NOISE_SUM_W-1:0] sum_next;
      logic [9:0] count_next;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        sum_next[a] = sum_q[a] + NOISE_SUM_W'(weighted_q[a]);
      end
      sum_q <= sum_next;
      count_next = windows_q + 1'b1;
      if (window_end_q[STAGES-1]) begin
        windows_q <= count_next;
        if ((count_next & (count_next - 1'b1)) == '0) begin
          latch_q <= sum_next;
          latch_windows_q <= count_next;
        end
      end
    end
  end

  // Pick one shift for the four sums
  always_ff @(posedge clk) begin
    if (end_q[END_DELAY-1]) begin
      logic [NOISE_SUM_W-1:0] largest;
      largest = '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        largest = largest | latch_q[a];
      end
      shift_q <= (bit_length(largest) > 6'(NV_W)) ? (bit_length(largest) - 6'(NV_W)) : '0;
      count_log_q <= '0;
      for (int unsigned b = 0; b < 10; b++) begin
        if (latch_windows_q[b]) begin
          count_log_q <= 5'(b + 1);
        end
      end
    end
  end

  // Scale the latched sums to 16 bits with that exponent
  always_ff @(posedge clk) begin
    if (end_q[END_DELAY]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        logic [NOISE_SUM_W-1:0] kept;
        if (shift_q == '0) begin
          nv_q[a] <= (latch_q[a] > NOISE_SUM_W'(16'hFFFF)) ? 16'hFFFF : NV_W'(latch_q[a]);
        end else begin
          // Round half up as (x >> (s - 1) + 1) >> 1, which equals (x + 2^(s-1)) >> s and
          // leaves only a 16-bit increment after the shift.
          kept = latch_q[a] >> (shift_q - 6'd1);
          nv_q[a] <= (kept >= NOISE_SUM_W'(17'h1FFFF)) ? 16'hFFFF : kept[NV_W:1] + NV_W'(kept[0]);
        end
      end
      if (latch_windows_q == '0) begin
        nv_exp_q <= '0;
      end else begin
        nv_exp_q <= exp_t'(shift_q) - 8'sd2 - exp_t'(count_log_q) + (store_exp <<< 1) - 8'sd1 -
            (double_symbol ? 8'sd1 : 8'sd0);
      end
    end
  end

  assign noise_done = end_q[END_DELAY+1];
  assign nv = nv_q;
  assign nv_exp = nv_exp_q;

endmodule
