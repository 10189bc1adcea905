// DMRS occasion sequencer checker

module pxo_dmrs_occ_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       clear,
    input logic       desc_load,
    input slot_desc_t desc_q,
    input slot_desc_t desc
);

  // Load the slot registers from a copy that equals the table's entry
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear) desc_load |-> (desc_q == desc));

endmodule
