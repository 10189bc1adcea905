// One-port RAM checker

module pxo_ram_sp_chk #(
    parameter  int unsigned DEPTH  = 2048,
    localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH > 1 ? DEPTH : 2))
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // Drive known controls while selected
  a_controls_known :
  assert property (@(posedge clk) en |-> !$isunknown(we) && !$isunknown(addr))
  else $error("we or addr unknown while en is high");

  // Stay inside the array
  if (DEPTH != 2 ** ADDR_W) begin : g_range
    a_addr_in_range :
    assert property (@(posedge clk) en |-> addr < ADDR_W'(DEPTH))
    else $error("address %0d beyond depth %0d", addr, DEPTH);
  end

  // See reads and writes
  c_read :
  cover property (@(posedge clk) en && !we);

  c_write :
  cover property (@(posedge clk) en && we);

endmodule
