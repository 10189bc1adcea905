// MMSE solver checker

module pxo_mmse_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    input logic       chest_mmse_valid,
    input logic       chest_mmse_ready,
    input chest_set_t chest_mmse_set,

    input wbuf_stamp_t [1:0] mmse_eq_stamp,
    input logic              eq_mmse_release,
    input logic              eq_mmse_release_half,

    input logic            eq_mmse_rd_valid,
    input logic            eq_mmse_rd_half,
    input logic [SC_W-1:0] eq_mmse_rd_sc,
    input logic            mmse_eq_rd_ready,
    input logic            mmse_eq_rd_valid,

    input logic          mmse_ctl_clamp,
    input inflight_idx_t mmse_ctl_clamp_idx
);

  // Hold the channel set until accepted
  property p_chest_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      chest_mmse_valid && !chest_mmse_ready |=> chest_mmse_valid && $stable(
        chest_mmse_set
    );
  endproperty
  a_chest_hold :
  assume property (p_chest_hold);

endmodule
