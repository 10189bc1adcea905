// RAM read and write collision checker

module pxo_ram_collision_chk (
    input logic clk,
    input logic rst_n,
    input logic rd_req,
    input logic wr_req
);

  // Keep one owner per cycle on a one-port bank
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_req && wr_req))
  else $error("read and write meet on a one-port RAM");

  // See both requesters
  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) rd_req);

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) wr_req);

  c_write_after_read :
  cover property (@(posedge clk) disable iff (!rst_n) rd_req ##1 wr_req);

endmodule
