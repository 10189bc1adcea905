// FFT rotator checker

module pxo_fft_rotate_chk
  import pxo_fft_pkg::*;
#(
    parameter int unsigned WIDTH = 19,
    parameter int unsigned SUM_W = 36
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    valid_add,
    input logic signed [SUM_W-1:0] sum_re,
    input logic signed [SUM_W-1:0] sum_im
);

  localparam logic signed [SUM_W-1:0] LIMIT = SUM_W'(1) <<< (WIDTH - 1 + TW_FRAC);

  // The rounded product fits the stage width
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n || clear) valid_add |-> (sum_re < LIMIT) && (sum_re >= -LIMIT)
                             && (sum_im < LIMIT) && (sum_im >= -LIMIT);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

endmodule
