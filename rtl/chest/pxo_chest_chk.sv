// Channel estimation checker

module pxo_chest_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    input logic             dmrs_chest_valid,
    input logic             dmrs_chest_ready,
    input dmrs_chest_beat_t dmrs_chest_beat,

    input logic       chest_mmse_valid,
    input logic       chest_mmse_ready,
    input chest_set_t chest_mmse_set
);

  // Hold a channel set until accepted
  property p_set_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      chest_mmse_valid && !chest_mmse_ready |=> chest_mmse_valid && $stable(chest_mmse_set);
  endproperty
  a_set_hold :
  assert property (p_set_hold);

endmodule
