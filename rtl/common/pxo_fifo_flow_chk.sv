// FIFO flow checker

module pxo_fifo_flow_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready
);

  // Bind this where the user neither holds a refused push nor waits for an
  // entry. There a refusal or a pop from an empty FIFO would lose data
  // without a trace.

  // Push only with room
  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_valid |-> in_ready)
  else $error("push refused");

  // Pop only with an entry at the output
  a_pop_offered :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_ready |-> out_valid)
  else $error("pop with no entry at the output");

endmodule
