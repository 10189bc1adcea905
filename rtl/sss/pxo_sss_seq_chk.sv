// Search sequencer checker

module pxo_sss_seq_chk
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input srch_cfg_t          regs_seq_cfg,
    input srch_result_t       proc_seq_result,
    input logic               regs_seq_start,
    input logic         [4:0] decim_log2,
    input srch_state_e        state_q,
    input logic               running,
    input logic               step_run,
    input logic               round_return,
    input logic               reject,
    input logic               give_up,
    input logic               acq_take,
    input logic               acq_empty,
    input logic               close_seen,
    input vec_idx_t           close_at,
    input vec_idx_t           acq_deadline,
    input logic               acq_busy,
    input logic               window_det,
    input logic               det_valid_q,
    input pss_det_t           det_q,
    input logic               pss_srch_start_valid,
    input logic               bursts_pass,
    input logic               srch_pss_run,
    input logic               srch_pss_accept,
    input logic               srch_trk_acq_valid,
    input srch_acq_t          srch_trk_acq,
    input logic               srch_trk_regrid_valid,
    input grid_load_t         srch_trk_regrid,
    input logic               tick_valid_q,
    input logic               start_taken_q,
    input pss_tick_t          tick_q,
    input vec_idx_t           acq_load_ahead,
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
    proc_seq_result.cfo_frac,
    det_q.n_id2,
    det_q.cfo_hyp,
    det_q.metric,
    det_q.level,
    srch_trk_acq.n_id2,
    srch_trk_acq.cfo_hyp,
    srch_trk_regrid.sym,
    tick_q.metric,
    tick_q.n_id2,
    tick_q.cfo_hyp
  };

  // Track the accept of the round and the last detection of the detector run
  logic     accepted_q;
  logic     det_seen_q;
  vec_idx_t det_at_q;
  vec_idx_t det_spacing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
      det_seen_q <= 1'b0;
      det_at_q   <= '0;
    end else begin
      if (regs_seq_start || (step_run && round_return)) begin
        accepted_q <= 1'b0;
      end else if (srch_pss_accept) begin
        accepted_q <= 1'b1;
      end
      if (pss_srch_start_valid) begin
        det_seen_q <= 1'b0;
      end else if (det_valid_q) begin
        det_seen_q <= 1'b1;
        det_at_q   <= det_q.pss_at;
      end
    end
  end

  assign det_spacing = det_q.pss_at - det_at_q;

  logic close_before_deadline;

  assign close_before_deadline = (close_at - acq_deadline) >= 32'h8000_0000;

  // Follow the last grid restart of the search until a tick passes it
  logic     restart_open_q;
  vec_idx_t restart_at_q;
  vec_idx_t restart_distance;

  assign restart_distance = tick_q.at - restart_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_open_q <= 1'b0;
      restart_at_q   <= '0;
    end else if (regs_seq_start) begin
      restart_open_q <= 1'b0;
    end else begin
      if (tick_valid_q && !restart_distance[VEC_IDX_W-1] && (restart_distance != '0)) begin
        restart_open_q <= 1'b0;
      end
      if (srch_trk_acq_valid) begin
        restart_open_q <= 1'b1;
        restart_at_q   <= srch_trk_acq.pss_at + acq_load_ahead;
      end
      if (srch_trk_regrid_valid) begin
        restart_open_q <= 1'b1;
        restart_at_q   <= srch_trk_regrid.at;
      end
    end
  end

  // No restart is requested while another one of the search is open in the framer
  restart_one_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_trk_regrid_valid |-> !restart_open_q);

  // A search returns to acquisition at most MAX_RESTARTS times
  restarts_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> (seq_regs_restarts
      <= regs_seq_cfg.max_restarts));

  // A return ends the round without ending the search
  return_not_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && round_return) |-> !give_up);

  return_to_acquire_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && round_return) |=> (state_q
      == SRCH_ACQUIRE) && !srch_ctl_done);

  // The detector stops for at least one cycle at a return
  return_stops_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && round_return)
      |=> !srch_pss_run);

  // An empty window returns without a write of the exclusion list
  empty_no_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) (step_run && acq_empty) |-> !reject);

  // One accept per round, only at the closing tick of its window
  accept_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_pss_accept |-> !accepted_q);

  accept_at_close_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_pss_accept |-> $past(
      acq_take && close_seen && (state_q == SRCH_ACQUIRE) && !close_before_deadline
  ));

  acq_with_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_trk_acq_valid == srch_pss_accept);

  // Detections of one run are at least 127 decimated samples apart, which the compare of the
  // window relies on
  det_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) (det_valid_q && det_seen_q)
      |-> !det_spacing[VEC_IDX_W-1] && (det_spacing >= (vec_idx_t'(127) << decim_log2)));

  // The acquisition deadline is set a cycle after the start, so no tick may meet that cycle
  deadline_before_tick_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_taken_q |-> !tick_valid_q);

  window_compare_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) window_det |-> !acq_busy);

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
