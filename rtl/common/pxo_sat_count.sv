// Saturating event counter

module pxo_sat_count #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             increment,
    output logic [WIDTH-1:0] count
);

  localparam logic [WIDTH-1:0] COUNT_MAX = '1;

  logic [WIDTH-1:0] count_q;

  // Count up to all ones and hold there, a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else if (increment && count_q != COUNT_MAX) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count = count_q;

endmodule
