// Reset synchronizer checker

module pxo_rst_sync_chk #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  logic        [STAGES-1:0] history_q;
  int unsigned              edges_q;

  // Record the reset input at each edge
  always_ff @(posedge clk) begin
    history_q <= {history_q[STAGES-2:0], rst_n};
    if (edges_q <= STAGES) begin
      edges_q <= edges_q + 1;
    end
  end

  // Follow the input low at once
  a_assert_follows :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("synchronized reset high while the input is low");

  // Release only after STAGES edges with the input high
  a_release_delayed :
  assert property (@(posedge clk) edges_q > STAGES && $rose(rst_sync_n) |-> &history_q)
  else $error("synchronized reset released early");

  c_release :
  cover property (@(posedge clk) $rose(rst_sync_n));

endmodule
