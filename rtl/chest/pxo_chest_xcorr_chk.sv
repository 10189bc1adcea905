// Occasion correlation checker

module pxo_chest_xcorr_chk
  import pxo_chest_pkg::*;
#(
    parameter int unsigned SUM_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic corr_start,

    // Rows and the banks kept of them
    input logic              row_valid,
    input logic              row_prev,
    input logic [  BANK_W:0] row_count,
    input logic [BANK_W-1:0] row_low,
    input logic [N_BANK-1:0] keep_lanes_q,

    // Only the last stage's valid steps the accumulators
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [       2:0]            valid_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [       1:0][SUM_W-1:0] sum_q,
    input logic signed [CORR_W-1:0]            acc_re_q,
    input logic signed [CORR_W-1:0]            acc_im_q
);

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Step the accumulators as the walk defines them
  corr_t step_re;
  corr_t step_im;
  corr_t expect_re;
  corr_t expect_im;

  assign step_re   = corr_t'(sum_t'(sum_q[0]));
  assign step_im   = corr_t'(sum_t'(sum_q[1]));
  assign expect_re = corr_start ? corr_t'(0) : (valid_q[2] ? acc_re_q + step_re : acc_re_q);
  assign expect_im = corr_start ? corr_t'(0) : (valid_q[2] ? acc_im_q + step_im : acc_im_q);

  assert property (@(posedge clk) disable iff (!rst_n || clear) 1'b1 |=> (acc_re_q == $past(
      expect_re
  )) && (acc_im_q == $past(
      expect_im
  )));

  // Keep the count banks from the base's bank on, wrapping past bank 15
  logic [N_BANK-1:0] expect_keep;

  always_comb begin
    expect_keep = '0;
    for (int unsigned i = 0; i < N_BANK; i++) begin
      if ((BANK_W + 1)'(i) < row_count) begin
        expect_keep[row_low+BANK_W'(i)] = 1'b1;
      end
    end
  end

  a_keep_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    row_valid && row_prev |=> (keep_lanes_q == $past(
      expect_keep
  )));

endmodule
