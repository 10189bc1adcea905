// Search sequencer checker

module pxo_sss_seq_chk
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input srch_cfg_t          regs_seq_cfg,
    input srch_result_t       proc_seq_result,
    input srch_state_e        state_q,
    input logic               running,
    input logic               step_run,
    input logic               reject,
    input logic               excl_restart,
    input logic               give_up,
    input logic               det_excluded,
    input logic               acq_take,
    input logic               bursts_pass,
    input logic               srch_pss_run,
    input logic               srch_trk_acq_valid,
    input logic               srch_ctl_done,
    input logic         [3:0] seq_regs_restarts
);

  logic unused_fields;

  assign unused_fields = ^{
    regs_seq_cfg.bursts,
    regs_seq_cfg.period,
    regs_seq_cfg.n_id2_sel,
    regs_seq_cfg.lmax4,
    regs_seq_cfg.thr,
    proc_seq_result.n_id1,
    proc_seq_result.ssb_idx,
    proc_seq_result.sss_metric,
    proc_seq_result.pbch_metric,
    proc_seq_result.cfo_frac
  };

  // A search returns to acquisition at most MAX_RESTARTS times
  restarts_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> (seq_regs_restarts
      <= regs_seq_cfg.max_restarts));

  // A return ends the round without ending the search
  reject_not_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && reject) |-> !give_up);

  reject_to_acquire_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && reject) |=> (state_q
      == SRCH_ACQUIRE) && !srch_ctl_done);

  // The detector stops for at least one cycle at a return or an excluded detection
  restart_stops_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && (reject || excl_restart))
      |=> !srch_pss_run);

  // An excluded detection is never an acquisition
  excluded_not_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) acq_take |-> !det_excluded);

  acq_from_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_trk_acq_valid |-> $past(acq_take));

  // A round ends FOUND only when both shares pass
  found_checks_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && bursts_pass)
      |-> proc_seq_result.sss_pass && proc_seq_result.pbch_pass);

  found_after_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == SRCH_FOUND) && $past(
      state_q != SRCH_FOUND
  ) |-> $past(
      running
  ));

endmodule
