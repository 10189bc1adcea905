// MMSE flop FIFO checker

module pxo_mmse_fifo_chk #(
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               push,
    input logic               pop,
    input logic [COUNT_W-1:0] count_q
);

  // Never push into a full FIFO or pop an empty one
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   push && !pop |-> count_q < COUNT_W'(DEPTH))
  else $error("push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pop |-> count_q != '0)
  else $error("pop from an empty FIFO");

endmodule
