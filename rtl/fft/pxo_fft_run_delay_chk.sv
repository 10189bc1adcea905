// FFT control delay checker

module pxo_fft_run_delay_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic pend_q
);

  // One antenna start waits at a time
  property p_single_pending;
    @(posedge clk) disable iff (!rst_n || clear) start |-> !pend_q;
  endproperty
  a_single_pending :
  assert property (p_single_pending);

endmodule
