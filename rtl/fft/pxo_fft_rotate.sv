// FFT twiddle rotator

module pxo_fft_rotate
  import pxo_fft_pkg::*;
#(
    parameter int unsigned WIDTH = 19
) (
    input logic clk,
    input logic rst_n,

    input logic clear,

    input logic                    valid_mul,
    input logic signed [WIDTH-1:0] z_re,
    input logic signed [WIDTH-1:0] z_im,
    input logic signed [ TW_W-1:0] tw_re,
    input logic signed [ TW_W-1:0] tw_im,

    output logic signed [WIDTH-1:0] rot_re,
    output logic signed [WIDTH-1:0] rot_im
);

  localparam int unsigned PROD_W = WIDTH + TW_W;
  localparam int unsigned SUM_W = PROD_W + 1;

  logic signed [PROD_W-1:0] prod_rr_q;
  logic signed [PROD_W-1:0] prod_ii_q;
  logic signed [PROD_W-1:0] prod_ri_q;
  logic signed [PROD_W-1:0] prod_ir_q;
  logic signed [ SUM_W-1:0] sum_re;
  logic signed [ SUM_W-1:0] sum_im;
  logic                     valid_add;

  // Track the products in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_add <= 1'b0;
    end else if (clear) begin
      valid_add <= 1'b0;
    end else begin
      valid_add <= valid_mul;
    end
  end

  // Form the four products
  always_ff @(posedge clk) begin
    if (valid_mul) begin
      prod_rr_q <= PROD_W'(z_re) * PROD_W'(tw_re);
      prod_ii_q <= PROD_W'(z_im) * PROD_W'(tw_im);
      prod_ri_q <= PROD_W'(z_re) * PROD_W'(tw_im);
      prod_ir_q <= PROD_W'(z_im) * PROD_W'(tw_re);
    end
  end

  // Sum with the rounding bias, then drop the fraction
  assign sum_re = SUM_W'(prod_rr_q) - SUM_W'(prod_ii_q) + (SUM_W'(1) <<< (TW_FRAC - 1));
  assign sum_im = SUM_W'(prod_ri_q) + SUM_W'(prod_ir_q) + (SUM_W'(1) <<< (TW_FRAC - 1));

  always_ff @(posedge clk) begin
    if (valid_add) begin
      rot_re <= WIDTH'(sum_re >>> TW_FRAC);
      rot_im <= WIDTH'(sum_im >>> TW_FRAC);
    end
  end

endmodule
