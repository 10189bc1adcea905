// Search exclusion list checker

module pxo_sss_excl_chk (
    input logic clk,
    input logic rst_n,

    input logic       seq_excl_clear,
    input logic       seq_excl_running,
    input logic       seq_excl_write,
    input logic [3:0] excl_valid_q,
    input logic [3:0] excl_same_entry,
    input logic [1:0] excl_write
);

  // Entries never overlap, so a rejection matches at most one
  same_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_excl_write |-> $onehot0(
      excl_same_entry
  ));

  // A written entry is valid from the next cycle until the next start
  written_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_excl_write && seq_excl_running && !seq_excl_clear) |=> excl_valid_q[$past(
      excl_write
  )]);

  // Entries fill from the lowest free one
  fill_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(excl_valid_q + 4'd1));

endmodule
