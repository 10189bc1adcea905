// FFT control delay checker

module pxo_fft_run_delay_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic pend_q
);

  logic live_q;

  // Arm the property from the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // One antenna start waits at a time
  property p_single_pending;
    @(posedge clk) disable iff (!live_q || clear) start |-> !pend_q;
  endproperty
  a_single_pending :
  assert property (p_single_pending);

endmodule
