// Second-order frequency loop

module pxo_trk_fll
  import pxo_pkg::*;
  import pxo_trk_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input fft_size_e fft_size,

    input logic [15:0] kp,
    input logic [15:0] ki,

    // Word in force before the loop runs
    input logic                  follow,
    input logic [          31:0] follow_word,
    input logic                  load_valid,
    input logic [FLL_WORD_W-1:0] load_word,
    input logic                  restart,

    input logic                      upd_valid,
    input logic signed [ANGLE_W-1:0] upd_angle,

    output logic        busy,
    output logic        out_valid,
    output logic [31:0] out_word
);

  localparam int unsigned PROD_W = 16 + FLL_ERR_W + 1;
  localparam int unsigned KP_TERM_W = PROD_W - 4;
  localparam int unsigned STEP_W = FLL_RATE_W + 1;
  localparam logic signed [STEP_W-1:0] RATE_MAX = {2'b00, {(FLL_RATE_W - 1) {1'b1}}};
  localparam logic signed [STEP_W-1:0] RATE_MIN = -RATE_MAX;

  logic        [FLL_WORD_W-1:0] word_q;
  logic signed [FLL_RATE_W-1:0] rate_q;

  // Stage 1: error in NCO units
  logic                         err_valid_q;
  logic signed [ FLL_ERR_W-1:0] err_q;
  logic        [           2:0] err_shift;

  assign err_shift = 3'd7 - 3'(fft_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else if (clear) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= upd_valid;
      if (upd_valid) begin
        err_q <= FLL_ERR_W'(upd_angle) <<< err_shift;
      end
    end
  end

  // Stage 2: gain products
  logic                     prod_valid_q;
  logic signed [PROD_W-1:0] prod_kp_q;
  logic signed [PROD_W-1:0] prod_ki_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      prod_kp_q    <= '0;
      prod_ki_q    <= '0;
    end else if (clear) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= err_valid_q;
      if (err_valid_q) begin
        prod_kp_q <= PROD_W'($signed({1'b0, kp})) * PROD_W'(err_q);
        prod_ki_q <= PROD_W'($signed({1'b0, ki})) * PROD_W'(err_q);
      end
    end
  end

  // Stage 3: rate
  logic signed [   STEP_W-1:0] rate_sum;
  logic signed [   STEP_W-1:0] rate_sat;
  logic signed [KP_TERM_W-1:0] kp_term;
  logic signed [KP_TERM_W-1:0] kp_term_q;
  logic                        rate_valid_q;

  assign rate_sum = STEP_W'(rate_q) + STEP_W'((prod_ki_q + PROD_W'(32768)) >>> 16);
  assign rate_sat = (rate_sum > RATE_MAX) ? RATE_MAX : (rate_sum < RATE_MIN) ? RATE_MIN : rate_sum;
  assign kp_term  = KP_TERM_W'((prod_kp_q + PROD_W'(8)) >>> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid_q <= 1'b0;
      kp_term_q    <= '0;
    end else if (clear) begin
      rate_valid_q <= 1'b0;
    end else begin
      rate_valid_q <= prod_valid_q;
      if (prod_valid_q) begin
        kp_term_q <= kp_term;
      end
    end
  end

  // Stage 4: step of the word
  logic                         step_valid_q;
  logic signed [FLL_WORD_W-1:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      step_q       <= '0;
    end else if (clear) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= rate_valid_q;
      if (rate_valid_q) begin
        step_q <= FLL_WORD_W'(kp_term_q) + FLL_WORD_W'(rate_q);
      end
    end
  end

  // Loop state, stage 3 writes the rate and stage 5 the word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      rate_q <= '0;
    end else if (clear) begin
      word_q <= '0;
      rate_q <= '0;
    end else if (load_valid) begin
      word_q <= load_word;
      rate_q <= '0;
    end else if (follow) begin
      word_q <= {follow_word, FLL_FRAC_W'(0)};
      rate_q <= '0;
    end else if (restart) begin
      word_q <= {word_q[FLL_WORD_W-1:FLL_FRAC_W], FLL_FRAC_W'(0)};
      rate_q <= '0;
    end else begin
      if (prod_valid_q) begin
        rate_q <= FLL_RATE_W'(rate_sat);
      end
      if (step_valid_q) begin
        word_q <= word_q + $unsigned(step_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= step_valid_q;
    end
  end

  logic unused_rate;

  assign unused_rate = rate_sat[STEP_W-1];

  assign busy = err_valid_q || prod_valid_q || rate_valid_q || step_valid_q;
  assign out_word = word_q[FLL_WORD_W-1:FLL_FRAC_W];

endmodule
