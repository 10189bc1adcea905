// DMRS extraction checker

module pxo_dmrs_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    input logic             dmrs_reb_rd_valid,
    input logic [SYM_W-1:0] dmrs_reb_rd_sym,
    input logic [ SC_W-1:0] dmrs_reb_rd_sc,
    input logic             reb_dmrs_rd_ready,

    input logic             dmrs_chest_valid,
    input logic             dmrs_chest_ready,
    input dmrs_chest_beat_t dmrs_chest_beat
);

  // Hold a read request until accepted
  property p_rd_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      dmrs_reb_rd_valid && !reb_dmrs_rd_ready |=>
        dmrs_reb_rd_valid && $stable(dmrs_reb_rd_sym) && $stable(dmrs_reb_rd_sc);
  endproperty
  a_rd_hold :
  assert property (p_rd_hold);

  // Hold a beat until accepted
  property p_beat_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      dmrs_chest_valid && !dmrs_chest_ready |=> dmrs_chest_valid && $stable(dmrs_chest_beat);
  endproperty
  a_beat_hold :
  assert property (p_beat_hold);

endmodule
