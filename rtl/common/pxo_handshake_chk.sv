// Valid/ready handshake checker

module pxo_handshake_chk #(
    parameter int unsigned WIDTH = 32,
    parameter bit VALID_LOW_IN_RESET = 1'b0,
    parameter bit READY_LOW_IN_RESET = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Keep valid high and data stable until the transfer
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("data changed while valid waited for ready");

  // Drive known values
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("valid is unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("ready is unknown");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
  else $error("data is unknown while valid");

  // Offer and accept nothing in reset where the bound side promises it
  if (VALID_LOW_IN_RESET || READY_LOW_IN_RESET) begin : g_reset
    bit reset_edge_seen;

    pxo_reset_edge_chk u_reset_edge (
        .clk            (clk),
        .rst_n          (rst_n),
        .reset_edge_seen(reset_edge_seen)
    );

    if (VALID_LOW_IN_RESET) begin : g_valid_reset
      a_valid_low_in_reset :
      assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !valid)
      else $error("valid is high in reset");
    end

    if (READY_LOW_IN_RESET) begin : g_ready_reset
      a_ready_low_in_reset :
      assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !ready)
      else $error("ready is high in reset");
    end
  end

  // See transfers and stalls
  c_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) valid && ready);

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready);

endmodule
