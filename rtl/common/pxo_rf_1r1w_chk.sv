// Register file checker

module pxo_rf_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH > 1 ? DEPTH : 2))
) (
    input logic              clk,
    input logic              rst_n,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr
);

  // Drive known controls
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({we, re}))
  else $error("we or re unknown");

  a_waddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> !$isunknown(waddr))
  else $error("waddr unknown while we is high");

  a_raddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> !$isunknown(raddr))
  else $error("raddr unknown while re is high");

  // Stay inside the array
  if (DEPTH != 2 ** ADDR_W) begin : g_range
    a_waddr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) we |-> waddr < ADDR_W'(DEPTH))
    else $error("write address %0d beyond depth %0d", waddr, DEPTH);

    a_raddr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) re |-> raddr < ADDR_W'(DEPTH))
    else $error("read address %0d beyond depth %0d", raddr, DEPTH);
  end

  // See a read of the word being written, which returns the old value
  c_read_during_write :
  cover property (@(posedge clk) disable iff (!rst_n) re && we && raddr == waddr);

endmodule
