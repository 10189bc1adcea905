// Search unit checker

module pxo_sss_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input carrier_cfg_t ctl_carrier_cfg,
    input fram_cfg_t    ctl_fram_cfg,

    input logic                srch_ctl_busy,
    input logic                srch_ctl_done,
    input logic                srch_ctl_slot_valid,
    input logic                srch_pss_run,
    input logic                srch_trk_acq_valid,
    input logic                srch_trk_regrid_valid,
    input logic                srch_dmrs_rd_valid,
    input reb_pos_t            srch_dmrs_rd_pos,
    input logic     [SC_W-1:0] srch_dmrs_rd_sc,
    input logic                dmrs_srch_rd_ready
);

  // The PSS detector runs only while the search does
  run_with_search_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_pss_run |-> srch_ctl_busy);

  // The end of a search is one pulse after a running cycle
  done_after_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_ctl_done |-> $past(
      srch_ctl_busy
  ) && !srch_ctl_busy);

  done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_ctl_done |=> !srch_ctl_done);

  // Loads of the tracking unit come only from a running search, slot loads only after it
  acq_while_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_trk_acq_valid |-> $past(srch_ctl_busy));

  regrid_while_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_trk_regrid_valid |-> $past(
      srch_ctl_busy
  ));

  slot_after_search_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_ctl_slot_valid |-> !srch_ctl_busy);

  // REB reads only while the search owns the port, held until accepted
  read_while_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_dmrs_rd_valid |-> srch_ctl_busy);

  read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (srch_dmrs_rd_valid && !dmrs_srch_rd_ready && srch_ctl_busy)
      |=> !srch_ctl_busy || (srch_dmrs_rd_valid && $stable(
      srch_dmrs_rd_pos
  ) && $stable(
      srch_dmrs_rd_sc
  )));

  logic unused_config;

  assign unused_config = ^{ctl_carrier_cfg, ctl_fram_cfg.grid_offset};

  // The PBCH DMRS rotation takes the back-off once per burst, so it must hold for the search
  backoff_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) (srch_ctl_busy && $past(
      srch_ctl_busy
  ) && ctl_dp_enable && $past(
      ctl_dp_enable
  )) |-> ($stable(
      ctl_fram_cfg.backoff
  ) && $stable(
      ctl_carrier_cfg.fft_size
  )));

endmodule
