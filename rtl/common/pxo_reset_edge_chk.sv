// First reset edge for checkers

module pxo_reset_edge_chk (
    input  logic clk,
    input  logic rst_n,
    output bit   reset_edge_seen
);

  // A simulator that starts every flop at a random value, with the reset already low, gives the
  // flops no reset edge, so they keep their random values until the first clock edge. Checkers
  // therefore apply their reset rules from the second edge in reset on.
  initial begin
    reset_edge_seen = 1'b0;
  end

  // Note the first rising edge in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edge_seen <= 1'b1;
    end
  end

endmodule
