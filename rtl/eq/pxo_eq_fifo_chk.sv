// Equalizer FIFO checker

module pxo_eq_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push,
    input logic             pop,
    input logic [CNT_W-1:0] count_q
);

  // Push only with room, pop only with data
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    push && !pop |-> (count_q < CNT_W'(DEPTH)));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pop |-> (count_q != '0));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CNT_W'(DEPTH));

  c_full :
  cover property (@(posedge clk) count_q == CNT_W'(DEPTH));

endmodule
